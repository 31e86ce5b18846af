// Unit testbench for scv_chest
interface ch_if
  import scv_pkg::*;
(
    input logic clk
);
  logic                              rst_n;
  scv_cfg_t                          cfg;
  logic                              in_valid;
  logic                              in_ready;
  scv_cell_t                         in_cell;
  logic                              out_valid;
  logic                              out_ready;
  scv_chcell_t                       out_cell;
  logic                              flush;
  logic              [SYM_CNT_W-1:0] frame_count;
  logic              [    RSI_W-1:0] plateau_lead;
  logic              [    RSI_W-1:0] plateau_trail;
  logic                              cir_start_valid;
  logic                              cir_start_ready;
  scv_cir_start_t                    cir_start;
  logic                              aux_req_valid;
  logic                              aux_req_ready;
  scv_aux_req_t                      aux_req;
  logic                              aux_rsp_valid;
  scv_aux_rsp_t                      aux_rsp;
  logic                              cir_done;
  logic              [    EXP_W-1:0] cir_exponent;
  scv_chest_result_t                 result;
  logic              [          1:0] busy_modes;
endinterface

package tb_chest_pkg;
  import scv_pkg::*;

  localparam int unsigned H_TOL = 3;
  localparam int unsigned MAX_VARIANTS = 32;

  class Lfsr;
    logic [31:0] state;
    function new(logic [31:0] seed);
      state = (seed == 0) ? 32'h1 : seed;
    endfunction
    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      return state;
    endfunction
    function bit chance(int unsigned percent);
      return (next() % 100) < percent;
    endfunction
  endclass

  class Scoreboard;
    int errors;
    int checks;
    function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        if (errors <= 20) $display("MISMATCH %s", what);
      end
    endfunction
  endclass

  // Drives the cells of every symbol, flushing where the plan says
  class CellDriver;
    bit abort;
    int cells_sent;
    int stop_after = -1;
    bit deliver_all;
    bit no_restart;
    int count_shift;
    // The framer starts each window as its first cell is sent, unless the
    // window was started before the last flush
    bit frame_on_send = 1;
    virtual ch_if vif;
    Scoreboard sb;
    Lfsr rng;
    string dir;
    int num_symbols;
    int carriers;
    int current_count;
    int symbols_sent;
    int outputs_seen;
    int outputs_before_flush;
    int mode;
    int guard;

    function new(virtual ch_if vif, Scoreboard sb, string dir);
      this.vif = vif;
      this.sb = sb;
      this.dir = dir;
      rng = new(32'hace0_0001);
      current_count = -1;
    endfunction

    task run(ref int received);
      int fd;
      fd = $fopen({dir, "/cells_in.txt"}, "r");
      if (fd == 0) $fatal(1, "cannot open cells_in.txt");
      void'($fscanf(
          fd, "%d %d %d %d %d", num_symbols, carriers, mode, guard, outputs_before_flush
      ));
      vif.in_valid = 1'b0;
      vif.flush = 1'b0;
      for (int s = 0; s < num_symbols; s++) begin
        int count, sp_phase, restart, transient, flush, fi_auto, fi_set, win_offset;
        void'($fscanf(
            fd,
            "%d %d %d %d %d %d %d %d",
            count,
            sp_phase,
            restart,
            transient,
            flush,
            fi_auto,
            fi_set,
            win_offset
        ));
        count += count_shift;
        if (flush != 0) begin
          // Let every expected output of the earlier symbols leave, then flush
          while (received < outputs_before_flush) @(posedge vif.clk);
          repeat (20) @(posedge vif.clk);
          @(negedge vif.clk);
          vif.flush = 1'b1;
          @(negedge vif.clk);
          vif.flush = 1'b0;
          repeat (12) @(negedge vif.clk);
        end
        for (int k = 0; k < carriers; k++) begin
          int carrier, kind, ref_bit, grid, first, last, y0r, y0i, y1r, y1i;
          void'($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d",
              carrier,
              kind,
              ref_bit,
              grid,
              first,
              last,
              y0r,
              y0i,
              y1r,
              y1i
          ));
          @(negedge vif.clk);
          while (!rng.chance(
              85
          )) begin
            vif.in_valid = 1'b0;
            @(negedge vif.clk);
          end
          vif.in_valid = 1'b1;
          if (first != 0 && frame_on_send) vif.frame_count = SYM_CNT_W'(count);
          vif.in_cell = '0;
          vif.in_cell.hdr.tag.count = SYM_CNT_W'(count);
          vif.in_cell.hdr.tag.sp_phase = 2'(sp_phase);
          vif.in_cell.hdr.tag.cfg.mode = scv_mode_e'(mode);
          vif.in_cell.hdr.tag.cfg.guard = scv_guard_e'(guard);
          vif.in_cell.hdr.tag.cfg.fi_auto = fi_auto[0];
          vif.in_cell.hdr.tag.cfg.fi_set = 2'(fi_set);
          vif.in_cell.hdr.tag.win_offset = WIN_OFS_W'(win_offset);
          vif.in_cell.hdr.tag.flags.restart = restart[0] && !no_restart;
          vif.in_cell.hdr.tag.flags.deliver = deliver_all;
          vif.in_cell.hdr.tag.flags.transient = transient[0];
          vif.in_cell.hdr.carrier = CARRIER_W'(carrier);
          vif.in_cell.hdr.kind = scv_cell_type_e'(kind);
          vif.in_cell.hdr.ref_bit = ref_bit[0];
          vif.in_cell.hdr.grid = grid[0];
          vif.in_cell.hdr.first = first[0];
          vif.in_cell.hdr.last = last[0];
          vif.in_cell.y[0].re = CELL_W'(y0r);
          vif.in_cell.y[0].im = CELL_W'(y0i);
          vif.in_cell.y[1].re = CELL_W'(y1r);
          vif.in_cell.y[1].im = CELL_W'(y1i);
          @(posedge vif.clk);
          while (!vif.in_ready && !abort) @(posedge vif.clk);
          if (abort) return;
          if (first != 0) current_count = count;
          cells_sent++;
        end
        @(negedge vif.clk);
        vif.in_valid = 1'b0;
        symbols_sent++;
        if (symbols_sent == stop_after) return;
      end
      $fclose(fd);
    endtask
  endclass

  class OutputMonitor;
    virtual ch_if vif;
    Scoreboard sb;
    Lfsr rng;
    string dir;
    int expected;
    int received;
    int max_error;
    int centred_symbols;
    int left_during_queue[$];

    function new(virtual ch_if vif, Scoreboard sb, string dir);
      this.vif = vif;
      this.sb = sb;
      this.dir = dir;
      rng = new(32'h0c0f_fee5);
    endfunction

    function int distance(int a, int b);
      return (a > b) ? a - b : b - a;
    endfunction

    task run(CellDriver driver);
      int fd;
      bit plain_ok;
      bit centred_ok;
      int plain_error;
      int centred_error;
      int variants;
      int variant_error[MAX_VARIANTS];
      int last_data_flags;
      bit data_after_flag;
      fd = $fopen({dir, "/exp_out.txt"}, "r");
      if (fd == 0) $fatal(1, "cannot open exp_out.txt");
      void'($fscanf(fd, "%d %d", expected, variants));
      if (variants < 1 || variants > MAX_VARIANTS) $fatal(1, "exp_out.txt: %0d centres", variants);
      vif.out_ready = 1'b0;
      while (received < expected) begin
        @(negedge vif.clk);
        vif.out_ready = rng.chance(70);
        @(posedge vif.clk);
        if (vif.out_valid && vif.out_ready) begin
          int count, during, carrier, kind, first, last;
          int y[4];
          int h[4];
          int hc[MAX_VARIANTS][4];
          int got_y[4];
          int got_h[4];
          void'($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              count,
              during,
              carrier,
              kind,
              first,
              last,
              y[0],
              y[1],
              y[2],
              y[3],
              h[0],
              h[1],
              h[2],
              h[3]
          ));
          for (int v = 0; v < variants; v++) begin
            void'($fscanf(fd, "%d %d %d %d", hc[v][0], hc[v][1], hc[v][2], hc[v][3]));
          end
          got_y = '{
              int'(vif.out_cell.y[0].re),
              int'(vif.out_cell.y[0].im),
              int'(vif.out_cell.y[1].re),
              int'(vif.out_cell.y[1].im)
          };
          got_h = '{
              int'(vif.out_cell.h[0].re),
              int'(vif.out_cell.h[0].im),
              int'(vif.out_cell.h[1].re),
              int'(vif.out_cell.h[1].im)
          };
          sb.check(
              int'(vif.out_cell.hdr.tag.count) == count && int'(vif.out_cell.hdr.carrier) == carrier
                   && int'(vif.out_cell.hdr.kind) == kind && int'(vif.out_cell.hdr.first) == first
                   && int'(vif.out_cell.hdr.last) == last && got_y == y,
              $sformatf(
              "cell of symbol %0d carrier %0d: got symbol %0d carrier %0d",
              count,
              carrier,
              vif.out_cell.hdr.tag.count,
              vif.out_cell.hdr.carrier
              ));
          // Symbol m-3 leaves the delay while symbol m comes in. The cell may
          // still wait in the output FIFO when m+1 starts, so the symbol
          // entering is taken when the cell joined that FIFO.
          begin
            int left_during;
            left_during = (left_during_queue.size() > 0) ? left_during_queue.pop_front() : -1;
            sb.check(left_during == during, $sformatf(
                     "symbol %0d left while symbol %0d was entering, expected %0d",
                     count,
                     left_during,
                     during
                     ));
          end
          // Exactly one last-data flag per symbol, on its last data cell
          if (first != 0) begin
            last_data_flags = 0;
            data_after_flag = 0;
          end
          if (vif.out_cell.hdr.last_data) begin
            sb.check(vif.out_cell.hdr.kind == CELL_DATA, $sformatf(
                     "last-data flag on a cell of kind %0d, symbol %0d carrier %0d",
                     vif.out_cell.hdr.kind,
                     count,
                     carrier
                     ));
            last_data_flags++;
          end else if (vif.out_cell.hdr.kind == CELL_DATA && last_data_flags != 0) begin
            data_after_flag = 1;
          end
          if (last != 0) begin
            sb.check(last_data_flags == 1 && !data_after_flag, $sformatf(
                     "symbol %0d: %0d last-data flags, data cell after the flag %0d",
                     count,
                     last_data_flags,
                     data_after_flag
                     ));
          end

          // The whole symbol must match one variant, plain or with one of
          // the centres that the model offers
          if (first != 0) begin
            plain_error   = 0;
            variant_error = '{default: 0};
          end
          for (int i = 0; i < 4; i++) begin
            if (distance(got_h[i], h[i]) > plain_error) plain_error = distance(got_h[i], h[i]);
            for (int v = 0; v < variants; v++) begin
              if (distance(got_h[i], hc[v][i]) > variant_error[v])
                variant_error[v] = distance(got_h[i], hc[v][i]);
            end
          end
          centred_error = variant_error[0];
          for (int v = 1; v < variants; v++) begin
            if (variant_error[v] < centred_error) centred_error = variant_error[v];
          end
          plain_ok   = (plain_error <= H_TOL);
          centred_ok = (centred_error <= H_TOL);
          if (last != 0) begin
            sb.check(plain_ok || centred_ok, $sformatf(
                     "h of symbol %0d: largest error %0d plain, %0d centred",
                     count,
                     plain_error,
                     centred_error
                     ));
            if (centred_ok && !plain_ok) centred_symbols++;
            if (centred_ok) begin
              if (centred_error > max_error) max_error = centred_error;
            end else if (plain_error > max_error) begin
              max_error = plain_error;
            end
            $display("symbol %0d out: largest h error %0d plain, %0d centred", count, plain_error,
                     centred_error);
          end
          received++;
        end
      end
      @(negedge vif.clk);
      vif.out_ready = 1'b1;
      $fclose(fd);
    endtask
  endclass

  // Aux buffer and inverse transform of scv_fft, block-scaled to 18 bits
  class AuxModel;
    virtual ch_if vif;
    Lfsr rng;
    real mem_re[4096];
    real mem_im[4096];
    int pending_addr[$];
    int pending_time[$];
    longint cycle;
    int transforms;
    int latency = 2;
    int grid_count;
    int grid_symbols;
    int grids_matched;
    int grid_re[16][4096];
    int grid_im[16][4096];
    Scoreboard sb;

    function new(virtual ch_if vif, Scoreboard sb);
      this.vif = vif;
      this.sb = sb;
      rng = new(32'h0a0b_0c0d);
    endfunction

    // The transform input must be the temporal grid of one output symbol
    task load_grids(string dir);
      int fd, symbols, count;
      fd = $fopen({dir, "/exp_grid.txt"}, "r");
      if (fd == 0) $fatal(1, "cannot open exp_grid.txt");
      void'($fscanf(fd, "%d %d", symbols, grid_count));
      for (int s = 0; s < symbols; s++) begin
        void'($fscanf(fd, "%d", count));
        for (int g = 0; g < grid_count; g++) begin
          int re, im;
          void'($fscanf(fd, "%d %d", re, im));
          grid_re[s][g] = re;
          grid_im[s][g] = im;
        end
      end
      grid_symbols = symbols;
      $fclose(fd);
    endtask

    task check_grid();
      bit matched = 0;
      for (int s = 0; s < grid_symbols; s++) begin
        bit same = 1;
        for (int g = 0; g < grid_count; g++) begin
          if (int'(mem_re[g]) != grid_re[s][g] || int'(mem_im[g]) != grid_im[s][g]) same = 0;
        end
        if (same) matched = 1;
      end
      if (matched) grids_matched++;
      sb.check(matched, "impulse-response input is the temporal grid of an output symbol");
    endtask

    task transform(int log2_size);
      int size = 1 << log2_size;
      real out_re[4096];
      real out_im[4096];
      real peak = 0.0;
      int exponent = 0;
      for (int n = 0; n < size; n++) begin
        real acc_re = 0.0;
        real acc_im = 0.0;
        for (int k = 0; k < size; k++) begin
          real angle = 2.0 * 3.14159265358979 * real'((k * n) % size) / real'(size);
          acc_re += mem_re[k] * $cos(angle) - mem_im[k] * $sin(angle);
          acc_im += mem_re[k] * $sin(angle) + mem_im[k] * $cos(angle);
        end
        out_re[n] = acc_re;
        out_im[n] = acc_im;
        if ((acc_re > 0 ? acc_re : -acc_re) > peak) peak = (acc_re > 0 ? acc_re : -acc_re);
        if ((acc_im > 0 ? acc_im : -acc_im) > peak) peak = (acc_im > 0 ? acc_im : -acc_im);
      end
      while (peak / (2.0 ** exponent) >= 65536.0) exponent++;
      for (int n = 0; n < size; n++) begin
        mem_re[n] = $floor(out_re[n] / (2.0 ** exponent) + 0.5);
        mem_im[n] = $floor(out_im[n] / (2.0 ** exponent) + 0.5);
      end
      vif.cir_exponent = EXP_W'(exponent);
    endtask

    task run();
      vif.aux_req_ready = 1'b0;
      vif.aux_rsp_valid = 1'b0;
      vif.cir_start_ready = 1'b0;
      vif.cir_done = 1'b0;
      forever begin
        @(negedge vif.clk);
        cycle++;
        vif.aux_rsp_valid = 1'b0;
        vif.cir_done = 1'b0;
        if (pending_time.size() > 0 && pending_time[0] <= cycle) begin
          int addr = pending_addr.pop_front();
          void'(pending_time.pop_front());
          vif.aux_rsp_valid   = 1'b1;
          vif.aux_rsp.data.re = FFT_W'(int'(mem_re[addr]));
          vif.aux_rsp.data.im = FFT_W'(int'(mem_im[addr]));
        end
        vif.aux_req_ready   = rng.chance(80);
        vif.cir_start_ready = rng.chance(50);
        @(posedge vif.clk);
        if (vif.aux_req_valid && vif.aux_req_ready) begin
          if (vif.aux_req.write) begin
            mem_re[vif.aux_req.addr] = real'(int'(vif.aux_req.data.re));
            mem_im[vif.aux_req.addr] = real'(int'(vif.aux_req.data.im));
          end else begin
            pending_addr.push_back(int'(vif.aux_req.addr));
            pending_time.push_back(int'(cycle) + latency);
          end
        end
        if (vif.cir_start_valid && vif.cir_start_ready) begin
          check_grid();
          transform(int'(vif.cir_start.log2_size));
          transforms++;
          repeat (100) @(posedge vif.clk);
          @(negedge vif.clk);
          vif.cir_done = 1'b1;
        end
      end
    endtask
  endclass

endpackage

module tb_chest;
  import scv_pkg::*;
  import tb_chest_pkg::*;

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  scv_tb_harness #(
      .RESET_CYCLES    (5),
      .WATCHDOG_DEFAULT(1_500_000)
  ) u_harness (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  ch_if vif (.clk(clk));

  assign vif.rst_n = rst_n;

  scv_chest #(
      .cell_t   (scv_cell_t),
      .chcell_t (scv_chcell_t),
      .aux_req_t(scv_aux_req_t),
      .aux_rsp_t(scv_aux_rsp_t)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (vif.cfg),
      .in_valid       (vif.in_valid),
      .in_ready       (vif.in_ready),
      .in_cell        (vif.in_cell),
      .out_valid      (vif.out_valid),
      .out_ready      (vif.out_ready),
      .out_cell       (vif.out_cell),
      .flush          (vif.flush),
      .frame_count    (vif.frame_count),
      .plateau_lead   (vif.plateau_lead),
      .plateau_trail  (vif.plateau_trail),
      .cir_start_valid(vif.cir_start_valid),
      .cir_start_ready(vif.cir_start_ready),
      .cir_start      (vif.cir_start),
      .aux_req_valid  (vif.aux_req_valid),
      .aux_req_ready  (vif.aux_req_ready),
      .aux_req        (vif.aux_req),
      .aux_rsp_valid  (vif.aux_rsp_valid),
      .aux_rsp        (vif.aux_rsp),
      .cir_done       (vif.cir_done),
      .cir_exponent   (vif.cir_exponent),
      .result         (vif.result),
      .busy_modes     (vif.busy_modes)
  );

  logic late_phase = 1'b0;

  // Every symbol of a run has one mode, whose busy bit must cover the whole run
  a_busy :
  assert property (@(posedge clk) disable iff (!vif.rst_n || late_phase)
    (vif.out_valid || (vif.in_valid && !vif.in_cell.hdr.first))
    |-> vif.busy_modes[vif.in_cell.hdr.tag.cfg.mode]);

  // Cells that leave in the flush phase
  logic late_watch = 1'b0;
  int   late_cells;
  int   late_lasts;

  always @(posedge clk) begin
    if (late_watch && vif.out_valid && vif.out_ready) begin
      late_cells <= late_cells + 1;
      if (vif.out_cell.hdr.last) late_lasts <= late_lasts + 1;
    end
  end

  // Symbol entering when each estimated cell joins the output FIFO
  int entering_count;
  bit track_leaving = 1'b0;

  always @(posedge clk) begin
    if (rst_n && vif.in_valid && vif.in_ready && !vif.flush && vif.in_cell.hdr.first) begin
      entering_count <= int'(vif.in_cell.hdr.tag.count);
    end
    if (rst_n && track_leaving && u_dut.cell_push) begin
      monitor.left_during_queue.push_back(entering_count);
    end
  end

  Scoreboard    sb;
  CellDriver    driver;
  CellDriver    warmup;
  CellDriver    late;
  CellDriver    stale;
  CellDriver    search;
  CellDriver    fresh;
  int           stale_outputs;
  int           late_outputs;
  int           late_results;
  int           late_result_ok;
  int           warmup_outputs;
  OutputMonitor monitor;
  AuxModel      aux;
  string        dir;
  int           results;
  int           result_ok;
  int           exp_spread;
  int           exp_target;
  int           exp_set;
  int           target_tol;
  int           expect_centred;

  always @(posedge clk) begin
    if (vif.rst_n && vif.result.valid) begin
      logic signed [WIN_OFS_W-1:0] target;
      target = vif.result.target;
      results <= results + 1;
      $display("CIR result: spread %0d target %0d set %0d (expected about %0d, %0d, set %0d)",
               vif.result.spread, target, vif.result.fi_set, exp_spread, exp_target, exp_set);
      if ((exp_spread < 0 || ((int'(vif.result.spread) - exp_spread <= 3)
                               && (exp_spread - int'(vif.result.spread) <= 3)))
          && (int'(target) - exp_target <= target_tol) && (exp_target - int'(target) <= target_tol)
          && (exp_set < 0 || int'(vif.result.fi_set) == exp_set)) begin
        result_ok <= result_ok + 1;
      end
    end
  end

  initial begin
    int fd;
    if (!$value$plusargs("data=%s", dir)) dir = "data";
    fd = $fopen({dir, "/exp_cir.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open exp_cir.txt");
    void'($fscanf(
        fd, "%d %d %d %d %d", exp_spread, exp_target, target_tol, exp_set, expect_centred
    ));
    $fclose(fd);
    sb = new();
    driver = new(vif, sb, dir);
    monitor = new(vif, sb, dir);
    aux = new(vif, sb);
    if ($value$plusargs("aux_latency=%d", aux.latency))
      $display("aux read latency %0d", aux.latency);
    aux.load_grids(dir);
    results = 0;
    result_ok = 0;
    vif.cfg = '0;
    vif.cfg.spread_thr0 = SPREAD_W'(80);
    vif.cfg.spread_thr1 = SPREAD_W'(400);
    vif.cfg.spread_thr2 = SPREAD_W'(1600);
    vif.in_valid = 1'b0;
    vif.in_cell = '0;
    vif.out_ready = 1'b0;
    vif.flush = 1'b0;
    vif.frame_count = '0;
    // The tags carry window start 0, so a plateau there marks the paths
    vif.plateau_lead = '0;
    vif.plateau_trail = '0;
    vif.aux_req_ready = 1'b0;
    vif.aux_rsp_valid = 1'b0;
    vif.aux_rsp = '0;
    vif.cir_start_ready = 1'b0;
    vif.cir_done = 1'b0;
    vif.cir_exponent = '0;
    // Four symbols leave before the flush (200 to 203)
    // Reset is high for a moment at time zero, so wait for its release later
    wait ($time > 0 && rst_n === 1'b1);

    fork
      aux.run();
    join_none

    // Reset while symbol 3 enters and symbol 0 leaves, then send a cell in
    // the first cycle after the reset ends
    warmup = new(vif, sb, dir);
    fork
      warmup.run(warmup_outputs);
      begin
        while (warmup.current_count < 203) begin
          @(negedge clk);
          vif.out_ready = (cycle % 4) != 0;
        end
        while (warmup_outputs < warmup.carriers / 8) begin
          @(negedge clk);
          vif.out_ready = (cycle % 4) != 0;
          @(posedge clk);
          if (vif.out_valid && vif.out_ready) warmup_outputs++;
        end
        warmup.abort = 1;
      end
    join
    fork
      u_harness.apply_reset(6);
      begin
        wait (rst_n === 1'b0);
        vif.in_valid  = 1'b0;
        vif.out_ready = 1'b0;
        repeat (4) @(posedge clk);
        sb.check(!vif.out_valid && vif.busy_modes == '0, "outputs idle in reset");
      end
    join

    track_leaving = 1'b1;
    fork
      driver.run(monitor.received);
      monitor.run(driver);
    join
    track_leaving = 1'b0;
    repeat (50) @(posedge clk);

    // Flush in the middle of an input symbol: the rest of it is skipped, the
    // symbol already leaving finishes whole, and then nothing stays held
    late = new(vif, sb, dir);
    late_phase = 1'b1;
    late.stop_after = 4;
    late_results = results;
    late_result_ok = result_ok;
    vif.out_ready = 1'b1;
    late_cells = 0;
    late_lasts = 0;
    late_watch = 1'b1;
    fork
      late.run(late_outputs);
      begin
        while (late.cells_sent < 3 * late.carriers + late.carriers / 2) @(posedge clk);
        @(negedge clk);
        vif.flush = 1'b1;
        @(negedge clk);
        vif.flush = 1'b0;
      end
    join
    begin
      int idle_wait;
      idle_wait = 0;
      while ((vif.out_valid || vif.busy_modes != '0) && idle_wait < 8 * late.carriers) begin
        @(posedge clk);
        idle_wait++;
      end
    end
    repeat (40) @(posedge clk);
    late_watch = 1'b0;
    sb.check(!vif.out_valid && vif.busy_modes == '0, $sformatf(
             "chest idle after a flush in mid-symbol: out_valid %0d busy %b",
             vif.out_valid,
             vif.busy_modes
             ));
    sb.check(late_lasts == 1 && late_cells == late.carriers, $sformatf(
             "symbol leaving at the flush: %0d cells and %0d last flags, expected %0d and 1",
             late_cells,
             late_lasts,
             late.carriers
             ));
    // Results of the symbols around the flush are not judged
    results = late_results;
    result_ok = late_result_ok;

    // Deliverable symbols that the framer started before the flush arrive
    // after it, and none of them is stored or leaves
    stale = new(vif, sb, dir);
    stale.stop_after = 4;
    stale.deliver_all = 1;
    stale.no_restart = 1;
    stale.frame_on_send = 0;
    late_cells = 0;
    late_watch = 1'b1;
    stale.run(stale_outputs);
    repeat (200) @(posedge clk);
    late_watch = 1'b0;
    sb.check(late_cells == 0 && !vif.out_valid && vif.busy_modes == '0, $sformatf(
             "stale symbols after a flush: %0d cells left, busy %b", late_cells, vif.busy_modes));

    // An integer-search window that the framer started before the flush and
    // that arrives only then, with nothing after it, must not stay held
    search = new(vif, sb, dir);
    search.stop_after = 1;
    search.no_restart = 1;
    search.frame_on_send = 0;
    late_cells = 0;
    late_watch = 1'b1;
    search.run(stale_outputs);
    repeat (200) @(posedge clk);
    late_watch = 1'b0;
    sb.check(late_cells == 0 && !vif.out_valid && vif.busy_modes == '0, $sformatf(
             "search window started before the flush: %0d cells left, busy %b",
             late_cells,
             vif.busy_modes
             ));

    // A search window started after the flush is kept for the windows behind
    // it, and the next flush discards it
    fresh = new(vif, sb, dir);
    fresh.stop_after = 1;
    fresh.no_restart = 1;
    fresh.count_shift = 8;
    late_cells = 0;
    late_watch = 1'b1;
    fresh.run(stale_outputs);
    repeat (200) @(posedge clk);
    sb.check(
        late_cells == 0 && vif.busy_modes == (2'b01 << fresh.mode), $sformatf(
        "search window started after the flush: %0d cells left, busy %b", late_cells, vif.busy_modes
        ));
    @(negedge clk);
    vif.flush = 1'b1;
    @(negedge clk);
    vif.flush = 1'b0;
    repeat (40) @(posedge clk);
    late_watch = 1'b0;
    sb.check(late_cells == 0 && !vif.out_valid && vif.busy_modes == '0, $sformatf(
             "held search window after the next flush: %0d cells left, busy %b",
             late_cells,
             vif.busy_modes
             ));

    sb.check(expect_centred == 0 || monitor.centred_symbols > 0,
             "no symbol was estimated with the centred channel");
    sb.check(results > 0 && result_ok == results, $sformatf(
             "CIR results %0d, %0d within tolerance", results, result_ok));
    $display(
        "chest: %0d symbols in, %0d cells out, largest h error %0d LSB, %0d CIR transforms (%0d inputs matching the model), %0d cycles",
        driver.symbols_sent, monitor.received, monitor.max_error, aux.transforms,
        aux.grids_matched, cycle);
    if (sb.errors != 0) begin
      $fatal(1, "chest: FAIL, %0d of %0d checks failed", sb.errors, sb.checks);
    end
    $display("chest: PASS, %0d checks", sb.checks);
    $finish;
  end

endmodule
