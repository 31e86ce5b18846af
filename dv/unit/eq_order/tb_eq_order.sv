// Chest and eq under random symbols, flushes and backpressure, checked by the order assertions
interface eq_order_if (
    input logic clk
);
  import scv_pkg::*;
  logic                        rst_n;
  logic                        in_valid;
  logic                        in_ready;
  scv_cell_t                   in_cell;
  logic                        flush;
  logic        [SYM_CNT_W-1:0] frame_count;
  logic                        out_valid;
  logic                        out_ready;
  scv_eqcell_t                 out_cell;
  logic                        mon_ready;
endinterface

package tb_eq_order_pkg;
  import scv_pkg::*;

  localparam int unsigned GRID_MAX = (CARRIERS_8K + 2) / 3;

  // Seeded generator of our own, so the stimulus does not depend on randomize()
  class rng;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h1234_5678 : seed;
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      return next() % limit;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  typedef struct {
    scv_tag_t  tag;
    scv_cell_t cells[$];
  } symbol_t;

  // Symbols of consecutive carriers from 0, as chest expects them, with at most
  // GRID_MAX grid cells and one tag each
  class symbol_plan;
    symbol_t symbols[];

    function void build(rng gen, int unsigned count, int restart_at);
      symbols = new[count];
      for (int unsigned s = 0; s < count; s++) begin
        int unsigned grid = 0;
        int unsigned length = 1 + gen.below(CARRIERS_8K);
        scv_tag_t tag;
        for (int w = 0; w < $bits(scv_tag_t); w += 32) begin
          tag = (tag << 32) | scv_tag_t'(gen.next());
        end
        tag.count = SYM_CNT_W'(16'h0100 + s);
        tag.flags.restart = (s == 0) || (int'(s) == restart_at);
        symbols[s].tag = tag;
        symbols[s].cells.delete();
        for (int unsigned k = 0; k < CARRIERS_8K; k++) begin
          if (k < length) begin
            scv_cell_t beat;
            beat = '0;
            beat.hdr.tag = tag;
            beat.hdr.carrier = CARRIER_W'(k);
            beat.hdr.kind = scv_cell_type_e'(gen.below(4));
            beat.hdr.ref_bit = gen.chance(50);
            beat.hdr.grid = (grid < GRID_MAX) && gen.chance(40);
            grid += int'(beat.hdr.grid);
            for (int b = 0; b < NUM_BRANCHES; b++) begin
              beat.y[b].re = CELL_W'(gen.next());
              beat.y[b].im = CELL_W'(gen.next());
            end
            symbols[s].cells.push_back(beat);
          end
        end
        symbols[s].cells[0].hdr.first = 1'b1;
        symbols[s].cells[symbols[s].cells.size()-1].hdr.last = 1'b1;
      end
    endfunction
  endclass

  // Presents the planned cells with random gaps, holding each until taken
  class cell_driver;
    virtual eq_order_if vif;
    rng gen;
    int unsigned gap_percent;

    function new(virtual eq_order_if bus, rng g, int unsigned gaps);
      vif = bus;
      gen = g;
      gap_percent = gaps;
    endfunction

    task run(symbol_plan plan);
      foreach (plan.symbols[s]) begin
        foreach (plan.symbols[s].cells[c]) begin
          while (gen.chance(gap_percent)) @(posedge vif.clk);
          // The framer stand-in starts each window as its first cell is offered
          if (c == 0) vif.frame_count <= plan.symbols[s].tag.count;
          vif.in_valid <= 1'b1;
          vif.in_cell  <= plan.symbols[s].cells[c];
          // in_ready settles by the falling edge, ahead of the edge that takes the beat
          @(negedge vif.clk);
          while (!vif.in_ready) @(negedge vif.clk);
          @(posedge vif.clk);
          vif.in_valid <= 1'b0;
        end
      end
    endtask
  endclass

  // Random backpressure on the cell and monitor outputs, in bursts of changing duty
  class sink;
    virtual eq_order_if vif;
    rng gen;

    function new(virtual eq_order_if bus, rng g);
      vif = bus;
      gen = g;
    endfunction

    task run();
      int unsigned duty = 50;
      forever begin
        if (gen.chance(2)) duty = 10 + gen.below(91);
        vif.out_ready <= gen.chance(duty);
        vif.mon_ready <= gen.chance(50);
        @(posedge vif.clk);
      end
    endtask
  endclass

  // One-cycle flush pulses now and then
  class flusher;
    virtual eq_order_if vif;
    rng gen;
    int unsigned rate;
    int unsigned pulses;

    function new(virtual eq_order_if bus, rng g, int unsigned pulse_rate);
      vif = bus;
      gen = g;
      rate = pulse_rate;
      pulses = 0;
    endfunction

    task run();
      forever begin
        vif.flush <= (gen.below(4000) < rate);
        @(posedge vif.clk);
        if (vif.flush) pulses++;
      end
    endtask
  endclass

endpackage

module tb_eq_order;
  import scv_pkg::*;
  import tb_eq_order_pkg::*;

  localparam int unsigned NUM_SYMBOLS = 80;
  localparam int unsigned WATCHDOG = 200_000;

  logic clk = 1'b0;
  always #1 clk = !clk;

  eq_order_if bus (.clk(clk));

  // Units under test
  logic                                    link_valid;
  logic                                    link_ready;
  scv_chcell_t                             link_cell;
  logic                                    cir_start_valid;
  scv_cir_start_t                          cir_start;
  logic                                    aux_req_valid;
  scv_aux_req_t                            aux_req;
  scv_chest_result_t                       chest_result;
  logic              [                1:0] chest_busy;
  logic                                    mon_valid;
  logic              [     AXIS_MON_W-1:0] mon_data;
  logic              [AXIS_MON_USER_W-1:0] mon_user;
  logic                                    mon_last;
  logic                                    mon_drop;
  logic              [                1:0] eq_busy;
  scv_cfg_t                                cfg;

  scv_chest #(
      .cell_t   (scv_cell_t),
      .chcell_t (scv_chcell_t),
      .aux_req_t(scv_aux_req_t),
      .aux_rsp_t(scv_aux_rsp_t)
  ) u_chest (
      .clk            (clk),
      .rst_n          (bus.rst_n),
      .cfg            (cfg),
      .in_valid       (bus.in_valid),
      .in_ready       (bus.in_ready),
      .in_cell        (bus.in_cell),
      .out_valid      (link_valid),
      .out_ready      (link_ready),
      .out_cell       (link_cell),
      .flush          (bus.flush),
      .frame_count    (bus.frame_count),
      .plateau_lead   ('0),
      .plateau_trail  ('0),
      .cir_start_valid(cir_start_valid),
      .cir_start_ready(1'b1),
      .cir_start      (cir_start),
      .aux_req_valid  (aux_req_valid),
      .aux_req_ready  (1'b1),
      .aux_req        (aux_req),
      .aux_rsp_valid  (1'b0),
      .aux_rsp        ('0),
      .cir_done       (1'b0),
      .cir_exponent   ('0),
      .result         (chest_result),
      .busy_modes     (chest_busy)
  );

  scv_eq #(
      .chcell_t(scv_chcell_t),
      .eqcell_t(scv_eqcell_t)
  ) u_eq (
      .clk              (clk),
      .rst_n            (bus.rst_n),
      .in_valid         (link_valid),
      .in_ready         (link_ready),
      .in_cell          (link_cell),
      .out_valid        (bus.out_valid),
      .out_ready        (bus.out_ready),
      .out_cell         (bus.out_cell),
      .m_axis_mon_tvalid(mon_valid),
      .m_axis_mon_tready(bus.mon_ready),
      .m_axis_mon_tdata (mon_data),
      .m_axis_mon_tuser (mon_user),
      .m_axis_mon_tlast (mon_last),
      .mon_drop         (mon_drop),
      .busy_modes       (eq_busy),
      .cfg              (scv_cfg_t'(0))
  );

  // Order checkers, one per watched symbol
  scv_tag_t                   tags     [NUM_SYMBOLS+1];
  logic                       in_fire;
  logic                       out_fire;
  logic     [NUM_SYMBOLS-1:0] complete;
  logic     [NUM_SYMBOLS-1:0] flushed;

  assign in_fire  = bus.rst_n && bus.in_valid && bus.in_ready;
  assign out_fire = bus.rst_n && bus.out_valid && bus.out_ready;

  for (genvar s = 0; s < NUM_SYMBOLS; s++) begin : g_symbol
    scv_eq_order_sva u_check (
        .clk           (clk),
        .rst_n         (bus.rst_n),
        .watch_tag     (tags[s]),
        .next_tag      (tags[s+1]),
        .in_fire       (in_fire),
        .in_hdr        (bus.in_cell.hdr),
        .flush         (bus.flush || (in_fire && bus.in_cell.hdr.first
                                      && bus.in_cell.hdr.tag.flags.restart
                                      && bus.in_cell.hdr.tag != tags[s])),
        .out_fire      (out_fire),
        .out_hdr       (bus.out_cell.hdr),
        .watch_complete(complete[s]),
        .watch_flushed (flushed[s])
    );
  end

  // Count what left, for the summary
  int unsigned cells_out;
  int unsigned cycles;

  always_ff @(posedge clk) begin
    if (!bus.rst_n) begin
      cycles    <= 0;
      cells_out <= 0;
    end else begin
      cycles <= cycles + 1;
      if (out_fire) cells_out <= cells_out + 1;
    end
  end

  initial begin
    symbol_plan  plan;
    cell_driver  driver;
    sink         output_sink;
    flusher      flush_source;
    rng          gen;
    int unsigned seed;
    int          restart_at;
    int unsigned flush_rate;
    int unsigned whole;
    int unsigned cut;
    int unsigned failures;
    string       test;

    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    restart_at = -1;
    flush_rate = 1;
    // A restart flag on a symbol while earlier ones are still held in the delay
    if (test == "restart") begin
      restart_at = 1;
      flush_rate = 0;
    end

    gen  = new(seed);
    plan = new();
    plan.build(gen, NUM_SYMBOLS + 1, restart_at);
    foreach (tags[s]) tags[s] = plan.symbols[s].tag;

    cfg             = '0;
    bus.rst_n       = 1'b0;
    bus.in_valid    = 1'b0;
    bus.in_cell     = '0;
    bus.flush       = 1'b0;
    bus.frame_count = '0;
    bus.out_ready   = 1'b0;
    bus.mon_ready   = 1'b0;
    repeat (5) @(posedge clk);
    bus.rst_n <= 1'b1;
    @(posedge clk);

    driver       = new(bus, gen, 30);
    output_sink  = new(bus, gen);
    flush_source = new(bus, gen, flush_rate);

    fork
      output_sink.run();
      flush_source.run();
    join_none

    // The last planned symbol is only the successor of the last watched one
    // The inner fork keeps the disable away from the sink and the flusher
    fork
      begin
        fork
          driver.run(plan);
          begin
            repeat (WATCHDOG) @(posedge clk);
            $fatal(1, "watchdog: input stalled after %0d cells out", cells_out);
          end
        join_any
        disable fork;
      end
    join
    // Room for the last symbols to leave, eq holding each first cell until
    // the previous symbol's noise states are written
    repeat (1000) @(posedge clk);

    // Every watched symbol that three later symbols pushed out must be whole or flushed
    whole = 0;
    cut = 0;
    failures = 0;
    for (int s = 0; s < int'(NUM_SYMBOLS) - 3; s++) begin
      if (flushed[s]) begin
        cut++;
      end else if (complete[s]) begin
        whole++;
      end else begin
        failures++;
        $error("symbol %0d neither left whole nor was flushed", s);
      end
    end
    $display(
        "eq_order: test %s seed %0d, %0d cycles, %0d cells out, %0d symbols whole, %0d flushed, %0d flush pulses",
        test, seed, cycles, cells_out, whole, cut, flush_source.pulses);
    if (failures != 0 || whole < 10) begin
      $fatal(1, "eq_order: FAIL");
    end
    $display("test: eq_order %s PASS", test);
    $finish;
  end

endmodule
