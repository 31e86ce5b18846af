// Unit testbench for scv_deint
interface deint_if (
    input logic clk
);
  import scv_pkg::*;
  logic                                 in_valid;
  logic                                 in_ready;
  scv_softcell_t                        in_cell;
  logic          [    NUM_VERDICTS-1:0] deliver_ok;
  logic                                 hp_valid;
  logic                                 hp_ready;
  logic          [     AXIS_SOFT_W-1:0] hp_data;
  logic          [AXIS_SOFT_USER_W-1:0] hp_user;
  logic                                 hp_last;
  logic                                 lp_valid;
  logic                                 lp_ready;
  logic          [     AXIS_SOFT_W-1:0] lp_data;
  logic          [AXIS_SOFT_USER_W-1:0] lp_user;
  logic                                 lp_last;
  logic                                 tbl_req_valid;
  logic                                 tbl_req_ready;
  scv_tbl_req_t                         tbl_req;
  logic                                 tbl_rsp_valid;
  scv_tbl_rsp_t                         tbl_rsp;
  logic                                 outbuf_drop;
  logic                                 cell_count_err;
  logic                                 sym_delivered;
  logic          [                 1:0] busy_modes;
endinterface

package tb_deint_pkg;
  import scv_pkg::*;

  localparam int PHASE_FREE = 0;
  localparam int PHASE_STALL = 1;
  localparam int PHASE_HOLD = 3;
  localparam int PHASE_RELEASE = 4;

  typedef struct {
    scv_tag_t                             tag;
    int                                   sent;
    bit                                   send_last;
    int                                   phase;
    bit                                   skip;
    int                                   refused;
    logic [BITS_PER_CELL-1:0][SOFT_W-1:0] values[$];
  } symbol_t;

  class deint_env;
    virtual deint_if vif;
    int              h_table      [2] [$];
    int              bit_table    [$];
    symbol_t         symbols      [$];
    int              phase;
    int              cycle;
    bit              flush;
    int              table_errors;
    int              outbuf_drops;
    int              count_errors;
    int              delivered;
    int              fd_hp;
    int              fd_lp;
    bit              recording;
    bit              traffic_done;
    int              table_reads;
    scv_mode_e       mode_of[int];

    function new(virtual deint_if bus);
      vif = bus;
    endfunction

    function void load(string prefix);
      int fd;
      int n;
      int v[14];
      int value;
      fd = $fopen({prefix, "tables.txt"}, "r");
      if (fd == 0) $fatal(1, "cannot open tables");
      for (int m = 0; m < 2; m++) begin
        int size;
        size = (m == 0) ? SYM_PERM_2K : SYM_PERM_8K;
        for (int i = 0; i < size; i++) begin
          void'($fscanf(fd, "%d", value));
          h_table[m].push_back(value);
        end
      end
      for (int i = 0; i < BITS_PER_CELL * BIT_PERM_LEN; i++) begin
        void'($fscanf(fd, "%d", value));
        bit_table.push_back(value);
      end
      $fclose(fd);
      fd = $fopen({prefix, "symbols.txt"}, "r");
      if (fd == 0) $fatal(1, "cannot open symbols");
      void'($fscanf(fd, "%d", n));
      for (int k = 0; k < n; k++) begin
        symbol_t s;
        for (int i = 0; i < 14; i++) void'($fscanf(fd, "%d", v[i]));
        s.tag = '0;
        s.tag.count = SYM_CNT_W'(v[0]);
        s.tag.cfg.mode = scv_mode_e'(v[1][0]);
        s.tag.cfg.constel = scv_const_e'(v[2]);
        s.tag.cfg.alpha = scv_alpha_e'(v[3]);
        s.tag.cfg.odd = v[4][0];
        s.tag.flags.deliver = v[5][0];
        s.tag.flags.overrun = v[6][0];
        s.tag.flags.gap = v[7][0];
        s.tag.cfg.data_cells = CARRIER_W'(v[8]);
        s.sent = v[9];
        s.send_last = v[10][0];
        s.phase = v[11];
        s.skip = v[12][0];
        s.refused = v[13];
        for (int i = 0; i < s.sent; i++) begin
          logic [BITS_PER_CELL-1:0][SOFT_W-1:0] word;
          for (int e = 0; e < int'(BITS_PER_CELL); e++) begin
            void'($fscanf(fd, "%d", value));
            word[e] = SOFT_W'(value);
          end
          s.values.push_back(word);
        end
        mode_of[v[0]] = s.tag.cfg.mode;
        symbols.push_back(s);
      end
      $fclose(fd);
    endfunction

    // Firmware writes and read-back through the table port
    task table_access(scv_tbl_sel_e sel, scv_mode_e region, int addr, bit write, int wdata,
                      output int rdata);
      vif.tbl_req_valid = 1'b1;
      vif.tbl_req.write = write;
      vif.tbl_req.sel = sel;
      vif.tbl_req.region = region;
      vif.tbl_req.addr = TBL_ADDR_W'(addr);
      vif.tbl_req.wdata = TBL_DATA_W'(wdata);
      // Ready depends on the request, so let the design settle before sampling it
      #0.1;
      while (!vif.tbl_req_ready) begin
        @(negedge vif.clk);
        #0.1;
      end
      @(negedge vif.clk);
      vif.tbl_req_valid = 1'b0;
      rdata = 0;
      if (!write) begin
        // Responses come exactly two cycles after acceptance
        if (vif.tbl_rsp_valid) $fatal(1, "table response one cycle early");
        @(negedge vif.clk);
        if (!vif.tbl_rsp_valid) $fatal(1, "table response missing: sel %0d addr %0d", sel, addr);
        rdata = int'(vif.tbl_rsp.rdata);
      end
    endtask

    task load_tables();
      int rdata;
      for (int m = 0; m < 2; m++) begin
        foreach (h_table[m][i])
        table_access(TBL_SYMPERM, scv_mode_e'(m), i, 1'b1, h_table[m][i], rdata);
      end
      foreach (bit_table[i]) table_access(TBL_BITPERM, MODE_2K, i, 1'b1, bit_table[i], rdata);
      check_tables(200);
      // Outside the regions reads return zero
      table_access(TBL_SYMPERM, MODE_2K, SYM_PERM_2K, 1'b0, 0, rdata);
      if (rdata != 0) table_errors++;
    endtask

    task check_tables(int reads);
      int rdata;
      repeat (reads) begin
        int m;
        int i;
        m = $urandom_range(0, 1);
        i = $urandom_range(0, h_table[m].size() - 1);
        table_access(TBL_SYMPERM, scv_mode_e'(m), i, 1'b0, 0, rdata);
        if (rdata != h_table[m][i]) table_errors++;
        i = $urandom_range(0, bit_table.size() - 1);
        table_access(TBL_BITPERM, MODE_8K, i, 1'b0, 0, rdata);
        if (rdata != bit_table[i]) table_errors++;
      end
    endtask

    // Firmware reads while the datapath uses the permutation RAM
    task read_during_traffic();
      while (!traffic_done) begin
        repeat ($urandom_range(0, 60)) @(negedge vif.clk);
        check_tables(1);
        table_reads++;
      end
    endtask

    // Send every symbol, or stop after stop_after cells
    task drive(int stop_after = -1);
      int total;
      total = 0;
      vif.in_valid = 1'b0;
      foreach (symbols[k]) begin
        int start;
        phase = symbols[k].phase;
        start = cycle;
        // A refused symbol finds its verdict cleared, from the first cell or
        // from the middle on
        vif.deliver_ok = '1;
        for (int i = 0; i < symbols[k].sent; i++) begin
          int gap;
          if ((symbols[k].refused == 1 && i == 0)
              || (symbols[k].refused == 2 && i == symbols[k].sent / 2)) begin
            vif.deliver_ok[symbols[k].tag.count[VERDICT_W-1:0]] = 1'b0;
          end
          if (total == stop_after) return;
          total++;
          gap = (phase == PHASE_FREE) ? 3 : $urandom_range(0, 6);
          repeat (gap) @(negedge vif.clk);
          vif.in_valid = 1'b1;
          vif.in_cell = '0;
          vif.in_cell.tag = symbols[k].tag;
          // A skipping symbol numbers its cells past one that never came
          vif.in_cell.index = CARRIER_W'(i + int'(symbols[k].skip && i >= symbols[k].sent / 2));
          vif.in_cell.soft_bits = symbols[k].values[i];
          vif.in_cell.first = (i == 0);
          vif.in_cell.last = symbols[k].send_last && (i == symbols[k].sent - 1);
          #0.1;
          while (!vif.in_ready) begin
            @(negedge vif.clk);
            #0.1;
          end
          @(negedge vif.clk);
          vif.in_valid = 1'b0;
        end
        // Free-running symbols keep a period about eight times shorter than
        // the shortest real one (2K, guard 1/32, 97152 cycles)
        if (phase == PHASE_FREE) begin
          while (cycle - start < ((symbols[k].tag.cfg.mode == MODE_8K) ? 48000 : 12000)) begin
            @(negedge vif.clk);
          end
        end
      end
    endtask

    task count_cycles();
      forever begin
        @(negedge vif.clk);
        cycle++;
      end
    endtask

    // FEC model with a ready policy per phase, one process per port
    task sink(bit low_priority);
      int stall;
      stall = 0;
      forever begin
        logic ready;
        @(negedge vif.clk);
        if (flush || phase == PHASE_FREE || phase == PHASE_RELEASE) begin
          ready = 1'b1;
        end else if (phase == PHASE_HOLD) begin
          ready = 1'b0;
        end else if (stall > 0) begin
          stall--;
          ready = 1'b0;
        end else if (phase == PHASE_STALL && $urandom_range(0, 999) == 0) begin
          stall = $urandom_range(15000, 30000);
          ready = 1'b0;
        end else if ($urandom_range(0, 1999) == 0) begin
          stall = $urandom_range(500, 6000);
          ready = 1'b0;
        end else begin
          ready = ($urandom_range(0, 9) < 7);
        end
        if (low_priority) begin
          vif.lp_ready = ready;
          if (vif.lp_valid && vif.lp_ready && recording) begin
            $fdisplay(fd_lp, "%0d %0d %0d", vif.lp_data, vif.lp_user, vif.lp_last);
          end
        end else begin
          vif.hp_ready = ready;
          if (vif.hp_valid && vif.hp_ready && recording) begin
            $fdisplay(fd_hp, "%0d %0d %0d", vif.hp_data, vif.hp_user, vif.hp_last);
          end
        end
      end
    endtask

    // Events, and the mode of every presented symbol must be marked busy
    task watch();
      forever begin
        @(negedge vif.clk);
        if (vif.outbuf_drop && recording) outbuf_drops++;
        if (vif.cell_count_err && recording) count_errors++;
        if (vif.sym_delivered && recording) delivered++;
        if (vif.hp_valid && !vif.busy_modes[mode_of[int'(vif.hp_user[15:0])]]) begin
          $fatal(1, "symbol %0d on HP while its mode is not busy", vif.hp_user[15:0]);
        end
        if (vif.lp_valid && !vif.busy_modes[mode_of[int'(vif.lp_user[15:0])]]) begin
          $fatal(1, "symbol %0d on LP while its mode is not busy", vif.lp_user[15:0]);
        end
      end
    endtask
  endclass
endpackage

module tb_deint;
  import scv_pkg::*;
  import tb_deint_pkg::*;

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  scv_tb_harness #(
      .WATCHDOG_DEFAULT(3_200_000)
  ) u_harness (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  deint_if vif (.clk(clk));

  scv_deint u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (vif.in_valid),
      .in_ready        (vif.in_ready),
      .in_cell         (vif.in_cell),
      .deliver_ok      (vif.deliver_ok),
      .m_axis_hp_tvalid(vif.hp_valid),
      .m_axis_hp_tready(vif.hp_ready),
      .m_axis_hp_tdata (vif.hp_data),
      .m_axis_hp_tuser (vif.hp_user),
      .m_axis_hp_tlast (vif.hp_last),
      .m_axis_lp_tvalid(vif.lp_valid),
      .m_axis_lp_tready(vif.lp_ready),
      .m_axis_lp_tdata (vif.lp_data),
      .m_axis_lp_tuser (vif.lp_user),
      .m_axis_lp_tlast (vif.lp_last),
      .tbl_req_valid   (vif.tbl_req_valid),
      .tbl_req_ready   (vif.tbl_req_ready),
      .tbl_req         (vif.tbl_req),
      .tbl_rsp_valid   (vif.tbl_rsp_valid),
      .tbl_rsp         (vif.tbl_rsp),
      .outbuf_drop     (vif.outbuf_drop),
      .cell_count_err  (vif.cell_count_err),
      .sym_delivered   (vif.sym_delivered),
      .busy_modes      (vif.busy_modes)
  );

  // Checked from the first edge on, which clears the random start state
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (cycle == 0) !rst_n |-> !vif.hp_valid && !vif.lp_valid && !vif.in_ready
                   && !vif.tbl_req_ready);

  // Read time of each symbol, from its last cell to its slot being ready
  int commit_cycle;
  int read_cycles_max[2];
  scv_mode_e commit_mode;
  int now;

`ifndef SCV_GATE_LEVEL
  initial begin
    now = 0;
    read_cycles_max = '{0, 0};
    forever begin
      @(posedge clk);
      now++;
      if (u_dut.commit) begin
        commit_cycle = now;
        commit_mode  = u_dut.cell_mode;
      end
      if (u_dut.read_done && now - commit_cycle > read_cycles_max[commit_mode]) begin
        read_cycles_max[commit_mode] = now - commit_cycle;
      end
    end
  end
`else
  initial read_cycles_max = '{0, 0};
`endif

  initial begin
    deint_env env;
    string    prefix;
    int       idle;
    int       fd;
    int       reset_at;

    if (!$value$plusargs("prefix=%s", prefix)) $fatal(1, "missing +prefix");
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    env = new(vif);
    env.load(prefix);
    env.fd_hp = $fopen({prefix, "hp.txt"}, "w");
    env.fd_lp = $fopen({prefix, "lp.txt"}, "w");

    vif.in_valid = 1'b0;
    vif.hp_ready = 1'b0;
    vif.lp_ready = 1'b0;
    vif.in_cell = '0;
    vif.deliver_ok = '1;
    vif.tbl_req_valid = 1'b0;
    vif.tbl_req = '0;
    @(posedge rst_n);

    fork
      env.count_cycles();
    join_none
    env.load_tables();
    fork
      env.sink(1'b0);
      env.sink(1'b1);
      env.watch();
    join_none

    // A reset in mid-traffic discards everything before it, and the full run
    // starts in the first cycle after the reset ends. The tables are loaded
    // only once, so they must survive it.
    if (reset_at > 0) begin
      env.drive(reset_at);
      repeat ($urandom_range(0, 20)) @(negedge clk);
      vif.in_valid = 1'b0;
      fork
        u_harness.apply_reset(5);
        begin
          @(negedge rst_n);
          repeat (4) @(negedge clk);
          if (vif.busy_modes != 2'b00) $fatal(1, "busy_modes %b in reset", vif.busy_modes);
        end
      join
    end
    env.recording = 1'b1;

    fork
      begin
        env.drive();
        env.traffic_done = 1'b1;
      end
      env.read_during_traffic();
    join

    env.flush = 1'b1;
    idle = 0;
    while (idle < 200) begin
      @(negedge clk);
      idle = (vif.busy_modes == 2'b00 && !vif.hp_valid && !vif.lp_valid) ? idle + 1 : 0;
    end
    $fclose(env.fd_hp);
    $fclose(env.fd_lp);
    fd = $fopen({prefix, "events.txt"}, "w");
    $fdisplay(fd, "%0d %0d %0d %0d", env.outbuf_drops, env.count_errors, env.delivered,
              env.table_errors);
    $fclose(fd);
    $display("tb_deint: %0d output-buffer drops, %0d count errors, %0d delivered, %0d table reads",
             env.outbuf_drops, env.count_errors, env.delivered, env.table_reads);
`ifndef SCV_GATE_LEVEL
    $display("tb_deint: longest read %0d cycles for 2K, %0d cycles for 8K", read_cycles_max[0],
             read_cycles_max[1]);
`else
    $display("tb_deint: read times are probed inside the RTL and not measured on a netlist");
`endif
    $finish;
  end

endmodule
