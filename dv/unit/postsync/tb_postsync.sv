// Unit testbench for scv_postsync
interface ps_if
  import scv_pkg::*;
(
    input logic clk
);
  logic                                 rst_n;
  logic                                 sym_valid;
  logic                                 sym_ready;
  scv_sym_ready_t                       sym_info;
  logic                                 buf_req_valid;
  logic                                 buf_req_ready;
  scv_buf_req_t                         buf_req;
  logic                                 buf_rsp_valid;
  scv_buf_rsp_t                         buf_rsp;
  logic                                 sym_release;
  logic signed          [  PHASE_W-1:0] timing_drift;
  logic                                 int_search;
  logic                                 int_wide;
  logic                                 flush;
  logic                 [SYM_CNT_W-1:0] frame_count;
  logic                                 out_valid;
  logic                                 out_ready;
  scv_cell_t                            out_cell;
  scv_postsync_result_t                 result;
  scv_tps_cell_t                        tps_cell;
  logic                                 tbl_req_valid;
  logic                                 tbl_req_ready;
  scv_tbl_req_t                         tbl_req;
  logic                                 tbl_rsp_valid;
  scv_tbl_rsp_t                         tbl_rsp;
  logic                 [          1:0] busy_modes;
endinterface

package tb_postsync_pkg;
  import scv_pkg::*;

  localparam int unsigned CELL_TOL = 2;
  // CPE error in 2^-16 turn; the small maps carry two to four pilots only
`ifdef SCV_SMALL
  localparam int unsigned CPE_TOL = 96;
`else
  localparam int unsigned CPE_TOL = 16;
`endif
  localparam int unsigned SLOPE_TOL = 64;
  // Slope magnitude from which ctrl preloads the sampling rate
  localparam int unsigned SLOPE_PRELOAD = 512;
  // Band-centre CPE against the phase the model applied, for slopes within
  // the linear range of the centroid rule
  localparam int unsigned TRUTH_TOL = 160;
  localparam int unsigned NOISE_CPE_TOL = 64;

  // Seeded generator, so stimulus timing does not depend on the simulator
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

  // Behavioural model of the FFT buffer side: one symbol at a time, fixed
  // read latency, random request backpressure
  class FftModel;
    bit abort;
    int latency = 3;
    virtual ps_if vif;
    Scoreboard sb;
    Lfsr rng;
    string dir;
    int num_symbols;
    int symbols_done;
    int fd;
    int fft_size;
    int signed words[2][2][];
    int signed pending_bin[$];
    int pending_time[$];
    longint cycle;
    longint start_cycle;

    function new(virtual ps_if vif, Scoreboard sb, string dir);
      this.vif = vif;
      this.sb = sb;
      this.dir = dir;
      rng = new(32'h1234_5678);
      for (int b = 0; b < 2; b++) begin
        words[b][0] = new[MAX_FFT_SIZE];
        words[b][1] = new[MAX_FFT_SIZE];
      end
    endfunction

    // Flush of the symbol being handed over: 1 just before the handover, 2 as
    // its first cell leaves
    int flush_mode;

    task run();
      int count, mode, sp_phase, win, tag_offset, restart, search, wide, drift, exp0, exp1;
      int flush, fence;
      fd = $fopen({dir, "/stim.txt"}, "r");
      if (fd == 0) $fatal(1, "cannot open stim.txt");
      void'($fscanf(fd, "%d", num_symbols));
      vif.sym_valid = 1'b0;
      vif.buf_req_ready = 1'b0;
      vif.buf_rsp_valid = 1'b0;
      for (int s = 0; s < num_symbols; s++) begin
        void'($fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d %d %d",
            count,
            mode,
            sp_phase,
            win,
            tag_offset,
            restart,
            search,
            wide,
            drift,
            exp0,
            exp1,
            flush,
            fence
        ));
        fft_size = 1 << fft_log2(scv_mode_e'(mode));
        for (int i = 0; i < fft_size; i++) begin
          int re0, im0, re1, im1;
          void'($fscanf(fd, "%d %d %d %d", re0, im0, re1, im1));
          words[0][0][i] = re0;
          words[0][1][i] = im0;
          words[1][0][i] = re1;
          words[1][1][i] = im1;
        end
        @(negedge vif.clk);
        vif.frame_count = SYM_CNT_W'(fence);
        if (flush == 1) begin
          vif.flush = 1'b1;
          @(negedge vif.clk);
          vif.flush = 1'b0;
        end
        flush_mode = flush;
        vif.sym_valid = 1'b1;
        vif.sym_info = '0;
        vif.sym_info.tag.count = SYM_CNT_W'(count);
        vif.sym_info.tag.cfg.mode = scv_mode_e'(mode);
        vif.sym_info.tag.sp_phase = 2'(sp_phase);
        vif.sym_info.tag.win_offset = WIN_OFS_W'(win);
        vif.sym_info.tag.int_offset = INT_OFS_W'(tag_offset);
        vif.sym_info.tag.flags.restart = restart[0];
        vif.sym_info.exponent[0] = EXP_W'(exp0);
        vif.sym_info.exponent[1] = EXP_W'(exp1);
        vif.int_search = search[0];
        vif.int_wide = wide[0];
        vif.timing_drift = PHASE_W'(drift);
        do @(posedge vif.clk); while (!vif.sym_ready && !abort);
        start_cycle = cycle;
        @(negedge vif.clk);
        vif.sym_valid = 1'b0;
        serve();
        if (abort) return;
        symbols_done++;
        $display("symbol %0d: %0d cycles from handover to release (search %0d)", count,
                 cycle - start_cycle, search);
      end
    endtask

    // Answer buffer reads until the symbol is released
    task serve();
      bit released = 0;
      while (!released && !abort) begin
        @(negedge vif.clk);
        cycle++;
        vif.flush = 1'b0;
        if (flush_mode == 2 && vif.out_valid) begin
          vif.flush  = 1'b1;
          flush_mode = 0;
        end
        vif.buf_rsp_valid = 1'b0;
        if (pending_time.size() > 0 && pending_time[0] <= cycle) begin
          int bin = pending_bin.pop_front();
          void'(pending_time.pop_front());
          vif.buf_rsp_valid = 1'b1;
          for (int b = 0; b < 2; b++) begin
            vif.buf_rsp.branch[b].re = FFT_W'(words[b][0][bin]);
            vif.buf_rsp.branch[b].im = FFT_W'(words[b][1][bin]);
          end
        end
        vif.buf_req_ready = rng.chance(80);
        @(posedge vif.clk);
        if (vif.buf_req_valid && vif.buf_req_ready) begin
          pending_bin.push_back(int'(vif.buf_req.bin));
          pending_time.push_back(int'(cycle) + latency);
        end
        if (vif.sym_release) begin
          released = 1;
          sb.check(pending_bin.size() == 0, "symbol released with reads outstanding");
        end
      end
      @(negedge vif.clk);
      vif.flush = 1'b0;
      vif.buf_rsp_valid = 1'b0;
      vif.buf_req_ready = 1'b0;
    endtask
  endclass

  // Loads the tables, reads some back, then keeps reading during traffic
  class TableDriver;
    virtual ps_if vif;
    Scoreboard sb;
    Lfsr rng;
    string dir;
    int sel_list[$];
    int region_list[$];
    int addr_list[$];
    int word_list[$];
    bit stop;
    int max_wait;

    function new(virtual ps_if vif, Scoreboard sb, string dir);
      this.vif = vif;
      this.sb = sb;
      this.dir = dir;
      rng = new(32'h0bad_cafe);
    endfunction

    task access (bit write, int sel, int region, int addr, int word, output int rdata);
      int waited = 0;
      @(negedge vif.clk);
      vif.tbl_req_valid = 1'b1;
      vif.tbl_req.write = write;
      vif.tbl_req.sel = scv_tbl_sel_e'(sel);
      vif.tbl_req.region = scv_mode_e'(region);
      vif.tbl_req.addr = TBL_ADDR_W'(addr);
      vif.tbl_req.wdata = TBL_DATA_W'(word);
      @(posedge vif.clk);
      while (!vif.tbl_req_ready) begin
        waited++;
        @(posedge vif.clk);
      end
      if (waited > max_wait) max_wait = waited;
      sb.check(waited <= TBL_WAIT_MAX, $sformatf("table access waited %0d cycles", waited));
      @(negedge vif.clk);
      vif.tbl_req_valid = 1'b0;
      rdata = 0;
      if (!write) begin
        int latency = 1;
        @(posedge vif.clk);
        while (!vif.tbl_rsp_valid && latency < 8) begin
          latency++;
          @(posedge vif.clk);
        end
        sb.check(vif.tbl_rsp_valid, "table read answered");
        rdata = int'(vif.tbl_rsp.rdata);
      end
    endtask

    task load();
      int fd, n, sel, region, addr, word, rdata;
      fd = $fopen({dir, "/tables.txt"}, "r");
      if (fd == 0) $fatal(1, "cannot open tables.txt");
      void'($fscanf(fd, "%d", n));
      vif.tbl_req_valid = 1'b0;
      for (int i = 0; i < n; i++) begin
        void'($fscanf(fd, "%d %d %d %d", sel, region, addr, word));
        sel_list.push_back(sel);
        region_list.push_back(region);
        addr_list.push_back(addr);
        word_list.push_back(word);
        access (1'b1, sel, region, addr, word, rdata);
      end
      $fclose(fd);
    endtask

    task readback();
      int rdata;
      while (!stop) begin
        int i = int'(rng.next() % sel_list.size());
        access (1'b0, sel_list[i], region_list[i], addr_list[i], 0, rdata);
        sb.check(rdata == word_list[i], $sformatf(
                 "table %0d entry %0d read %h expected %h",
                 sel_list[i],
                 addr_list[i],
                 rdata,
                 word_list[i]
                 ));
        repeat (int'(rng.next() % 40)) @(posedge vif.clk);
      end
    endtask
  endclass

  class CellMonitor;
    virtual ps_if vif;
    Scoreboard sb;
    Lfsr rng;
    string dir;
    int expected;
    int received;
    int max_error;
    // Branch that carries noise alone, or -1. Its CPE is the angle of a noise
    // sum that the model cannot match to the LSB, so its cells turn by a few
    // units more than the model's.
    int noise_branch = -1;
    int fd;

    function new(virtual ps_if vif, Scoreboard sb, string dir);
      this.vif = vif;
      this.sb = sb;
      this.dir = dir;
      rng = new(32'h5eed_0001);
    endfunction

    function int distance(int a, int b);
      return (a > b) ? a - b : b - a;
    endfunction

    task run();
      fd = $fopen({dir, "/exp_cells.txt"}, "r");
      if (fd == 0) $fatal(1, "cannot open exp_cells.txt");
      void'($fscanf(fd, "%d", expected));
      vif.out_ready = 1'b0;
      while (received < expected) begin
        @(negedge vif.clk);
        vif.out_ready = rng.chance(75);
        @(posedge vif.clk);
        if (vif.out_valid && vif.out_ready) begin
          int count, carrier, kind, ref_bit, grid, first, last, jumped;
          int y  [4];
          int got[4];
          void'($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %d %d",
              count,
              carrier,
              kind,
              ref_bit,
              grid,
              first,
              last,
              y[0],
              y[1],
              y[2],
              y[3],
              jumped
          ));
          // The stimulus never sets transient, so the flag is the jump alone
          sb.check(jumped < 0 || int'(vif.out_cell.hdr.tag.flags.transient) == jumped, $sformatf(
                   "symbol %0d carrier %0d transient %0d expected %0d",
                   count,
                   carrier,
                   vif.out_cell.hdr.tag.flags.transient,
                   jumped
                   ));
          got[0] = int'(vif.out_cell.y[0].re);
          got[1] = int'(vif.out_cell.y[0].im);
          got[2] = int'(vif.out_cell.y[1].re);
          got[3] = int'(vif.out_cell.y[1].im);
          sb.check(
              int'(vif.out_cell.hdr.tag.count) == count && int'(vif.out_cell.hdr.carrier) == carrier
                   && int'(vif.out_cell.hdr.kind) == kind && int'(vif.out_cell.hdr.ref_bit) == ref_bit
                   && int'(vif.out_cell.hdr.grid) == grid && int'(vif.out_cell.hdr.first) == first
                   && int'(vif.out_cell.hdr.last) == last,
              $sformatf(
              "header of symbol %0d carrier %0d: got carrier %0d kind %0d first %0d last %0d",
              count,
              carrier,
              vif.out_cell.hdr.carrier,
              vif.out_cell.hdr.kind,
              vif.out_cell.hdr.first,
              vif.out_cell.hdr.last
              ));
          for (int i = 0; i < 4; i++) begin
            int tolerance;
            tolerance = CELL_TOL;
            if (i / 2 == noise_branch) begin
              tolerance += (distance(y[i], 0) + distance(y[i^1], 0)) / 128;
            end else if (distance(got[i], y[i]) > max_error) begin
              max_error = distance(got[i], y[i]);
            end
            sb.check(distance(got[i], y[i]) <= tolerance, $sformatf(
                     "symbol %0d carrier %0d component %0d: got %0d expected %0d",
                     count,
                     carrier,
                     i,
                     got[i],
                     y[i]
                     ));
          end
          received++;
        end
      end
      @(negedge vif.clk);
      vif.out_ready = 1'b1;
    endtask
  endclass

  class ResultMonitor;
    virtual ps_if vif;
    Scoreboard sb;
    string dir;
    int fd;
    int expected;
    int received;
    int tps_expected;
    int tps_received;
    int truth_checks;
    int quiet_slopes;
    int clean_checks;
    int candidate_picks;
    int tfd;
    int noise_branch = -1;

    function new(virtual ps_if vif, Scoreboard sb, string dir);
      this.vif = vif;
      this.sb  = sb;
      this.dir = dir;
    endfunction

    function int cpe_tolerance(int branch);
      return (branch == noise_branch) ? NOISE_CPE_TOL : CPE_TOL;
    endfunction

    function int wrap_distance(int a, int b);
      int d = (a - b) & 16'hffff;
      return (d > 32768) ? 65536 - d : d;
    endfunction

    function bit results_match(int slope, int drift, int drift_tol, int combined, int cpe0,
                               int cpe1);
      return (slope < 0 || wrap_distance(int'(vif.result.slope), slope) <= SLOPE_TOL) &&
          (drift < 0 || wrap_distance(int'(vif.result.drift), drift) <= drift_tol) &&
          (combined < 0 || wrap_distance(int'(vif.result.cpe_combined), combined) <= CPE_TOL) &&
          wrap_distance(int'(vif.result.cpe[0]), cpe0) <= cpe_tolerance(0) &&
          wrap_distance(int'(vif.result.cpe[1]), cpe1) <= cpe_tolerance(1);
    endfunction

    task run();
      fd  = $fopen({dir, "/exp_results.txt"}, "r");
      tfd = $fopen({dir, "/exp_tps.txt"}, "r");
      if (fd == 0 || tfd == 0) $fatal(1, "cannot open expected results");
      void'($fscanf(fd, "%d", expected));
      void'($fscanf(tfd, "%d", tps_expected));
      forever begin
        @(posedge vif.clk);
        if (vif.result.valid) begin
          int count, cpe0, cpe1, int_valid, offset, sp_phase, slope, slope_valid, jumped;
          int cpe_combined, truth, drift, drift_tol, drift_truth, drift_truth_tol;
          int clean_slope, clean_slope_tol, clean_drift, clean_drift_tol;
          int candidates;
          int candidate[5];
          int cpe_error[2];
          logic signed [INT_OFS_W-1:0] got_offset;
          got_offset = vif.result.int_offset;
          void'($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              count,
              cpe0,
              cpe1,
              int_valid,
              offset,
              sp_phase,
              slope,
              slope_valid,
              jumped,
              cpe_combined,
              truth,
              drift,
              drift_tol,
              drift_truth,
              drift_truth_tol,
              clean_slope,
              clean_slope_tol,
              clean_drift,
              clean_drift_tol,
              candidates
          ));
          // Other results the model allows, one set for each branch weight
          // pair it cannot tell from its own. The first set that matches as a
          // whole takes the place of the model's.
          for (int i = 0; i < candidates; i++) begin
            void'($fscanf(
                fd,
                "%d %d %d %d %d",
                candidate[0],
                candidate[1],
                candidate[2],
                candidate[3],
                candidate[4]
            ));
            if (!results_match(
                    slope, drift, drift_tol, cpe_combined, cpe0, cpe1
                ) && results_match(
                    candidate[0], candidate[1], drift_tol, candidate[2], candidate[3], candidate[4]
                )) begin
              slope = candidate[0];
              drift = candidate[1];
              cpe_combined = candidate[2];
              cpe0 = candidate[3];
              cpe1 = candidate[4];
              candidate_picks++;
            end
          end
          sb.check(jumped < 0 || int'(vif.result.jumped) == jumped, $sformatf(
                   "symbol %0d jumped got %0d expected %0d", count, vif.result.jumped, jumped));
          sb.check(int'(vif.result.slope_valid) == slope_valid, $sformatf(
                   "symbol %0d slope_valid %0d", count, vif.result.slope_valid));
          sb.check(slope < 0 || wrap_distance(int'(vif.result.slope), slope) <= SLOPE_TOL,
                   $sformatf("symbol %0d slope got %0d expected %0d", count, vif.result.slope, slope
                   ));
          // With one branch carrying only noise the true slope is 0, and no
          // pair may read a slope that would preload the rate, the first
          // pair after the restart included
          if (noise_branch >= 0 && vif.result.slope_valid) begin
            sb.check(wrap_distance(int'(vif.result.slope), 0) < SLOPE_PRELOAD, $sformatf(
                     "symbol %0d slope %0d with branch %0d dead", count, $signed(vif.result.slope),
                     noise_branch));
            quiet_slopes++;
          end
          // With the other antenna faded, the slope and the drift must stay
          // within the scatter of the clean branch alone
          if (clean_slope >= 0) begin
            logic signed [PHASE_W-1:0] got_slope, got_drift, alone_slope, alone_drift;
            got_slope   = vif.result.slope;
            got_drift   = vif.result.drift;
            alone_slope = PHASE_W'(clean_slope);
            alone_drift = PHASE_W'(clean_drift);
            sb.check(wrap_distance(int'(got_slope), clean_slope) <= clean_slope_tol, $sformatf(
                     "symbol %0d slope %0d, clean branch alone %0d (bound %0d)", count, got_slope,
                     alone_slope, clean_slope_tol));
            sb.check(wrap_distance(int'(got_drift), clean_drift) <= clean_drift_tol, $sformatf(
                     "symbol %0d drift %0d, clean branch alone %0d (bound %0d)", count, got_drift,
                     alone_drift, clean_drift_tol));
            clean_checks++;
          end
          // The drift is the span at an outer quarter-band spacing of N/2, so
          // it follows the applied timing slip whatever the pilot list
          sb.check(drift < 0 || wrap_distance(int'(vif.result.drift), drift) <= drift_tol,
                   $sformatf("symbol %0d drift got %0d expected %0d", count, vif.result.drift, drift
                   ));
          sb.check(drift_truth < 0 || wrap_distance(int'(vif.result.drift), drift_truth
                   ) <= drift_truth_tol, $sformatf(
                   "symbol %0d drift got %0d, applied slip %0d", count, vif.result.drift, drift_truth
                   ));
          sb.check(int'(vif.result.count) == count, $sformatf("result count %0d", count));
          cpe_error[0] = wrap_distance(int'(vif.result.cpe[0]), cpe0);
          cpe_error[1] = wrap_distance(int'(vif.result.cpe[1]), cpe1);
          sb.check(cpe_error[0] <= cpe_tolerance(0) && cpe_error[1] <= cpe_tolerance(1), $sformatf(
                   "symbol %0d CPE got %0d %0d expected %0d %0d",
                   count,
                   vif.result.cpe[0],
                   vif.result.cpe[1],
                   cpe0,
                   cpe1
                   ));
          sb.check(cpe_combined < 0 || wrap_distance(int'(vif.result.cpe_combined), cpe_combined
                   ) <= CPE_TOL, $sformatf(
                   "symbol %0d combined CPE got %0d expected %0d",
                   count,
                   vif.result.cpe_combined,
                   cpe_combined
                   ));
          if (truth >= 0) begin
            for (int b = 0; b < 2; b++) begin
              sb.check(b == noise_branch || wrap_distance(int'(vif.result.cpe[b]), truth
                       ) <= TRUTH_TOL, $sformatf(
                       "symbol %0d CPE %0d got %0d, applied phase %0d",
                       count,
                       b,
                       vif.result.cpe[b],
                       truth
                       ));
            end
            sb.check(wrap_distance(int'(vif.result.cpe_combined), truth) <= TRUTH_TOL, $sformatf(
                     "symbol %0d combined CPE got %0d, applied phase %0d",
                     count,
                     vif.result.cpe_combined,
                     truth
                     ));
            truth_checks++;
          end
          sb.check(int'(vif.result.int_valid) == int_valid, $sformatf(
                   "symbol %0d int_valid %0d", count, vif.result.int_valid));
          sb.check(int'(got_offset) == offset, $sformatf(
                   "symbol %0d integer offset got %0d expected %0d", count, got_offset, offset));
          sb.check(sp_phase < 0 || int'(vif.result.sp_phase) == sp_phase, $sformatf(
                   "symbol %0d SP phase got %0d expected %0d", count, vif.result.sp_phase, sp_phase
                   ));
          $display(
              "symbol %0d: cpe %0d %0d (model %0d %0d) int_valid %0d offset %0d metric %0d sp %0d",
              count, vif.result.cpe[0], vif.result.cpe[1], cpe0, cpe1, vif.result.int_valid,
              got_offset, vif.result.int_metric, vif.result.sp_phase);
          received++;
        end
        if (vif.tps_cell.valid) begin
          int count, value, last;
          int tolerance;
          logic signed [METRIC_W-1:0] got_value;
          got_value = vif.tps_cell.value;
          void'($fscanf(tfd, "%d %d %d", count, value, last));
          // One LSB per cell component moves the product by about the cell level
          tolerance = ((value < 0) ? -value : value) / 50 + 512;
          sb.check(
              int'(vif.tps_cell.count) == count && int'(vif.tps_cell.last) == last
                   && (int'(got_value) - value <= tolerance)
                   && (value - int'(got_value) <= tolerance)
                   && ((int'(got_value) < 0) == (value < 0) || value < 512 && value > -512),
              $sformatf(
              "TPS of symbol %0d got %0d last %0d expected %0d last %0d",
              count,
              got_value,
              vif.tps_cell.last,
              value,
              last
              ));
          tps_received++;
        end
      end
    endtask
  endclass

endpackage

module tb_postsync;
  import scv_pkg::*;
  import tb_postsync_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;

  logic clk;
  logic rst_n;
  longint unsigned cycles;

  scv_tb_harness #(
      .RESET_CYCLES    (5),
      .WATCHDOG_DEFAULT(WATCHDOG_CYCLES)
  ) u_harness (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycles)
  );

  assign vif.rst_n = rst_n;

  ps_if vif (.clk(clk));

  scv_postsync #(
      .buf_req_t(scv_buf_req_t),
      .buf_rsp_t(scv_buf_rsp_t),
      .cell_t   (scv_cell_t),
      .tbl_req_t(scv_tbl_req_t),
      .tbl_rsp_t(scv_tbl_rsp_t)
  ) u_dut (
      .clk          (clk),
      .rst_n        (vif.rst_n),
      .sym_valid    (vif.sym_valid),
      .sym_ready    (vif.sym_ready),
      .sym_info     (vif.sym_info),
      .buf_req_valid(vif.buf_req_valid),
      .buf_req_ready(vif.buf_req_ready),
      .buf_req      (vif.buf_req),
      .buf_rsp_valid(vif.buf_rsp_valid),
      .buf_rsp      (vif.buf_rsp),
      .sym_release  (vif.sym_release),
      .timing_drift (vif.timing_drift),
      .int_search   (vif.int_search),
      .int_wide     (vif.int_wide),
      .flush        (vif.flush),
      .frame_count  (vif.frame_count),
      .out_valid    (vif.out_valid),
      .out_ready    (vif.out_ready),
      .out_cell     (vif.out_cell),
      .result       (vif.result),
      .tps_cell     (vif.tps_cell),
      .tbl_req_valid(vif.tbl_req_valid),
      .tbl_req_ready(vif.tbl_req_ready),
      .tbl_req      (vif.tbl_req),
      .tbl_rsp_valid(vif.tbl_rsp_valid),
      .tbl_rsp      (vif.tbl_rsp),
      .busy_modes   (vif.busy_modes)
  );

  // Busy must cover every symbol between handover and release
  logic holding;
  scv_mode_e holding_mode;
  always_ff @(posedge clk or negedge vif.rst_n) begin
    if (!vif.rst_n) begin
      holding <= 1'b0;
    end else if (vif.sym_valid && vif.sym_ready) begin
      holding <= 1'b1;
      holding_mode <= vif.sym_info.tag.cfg.mode;
    end else if (vif.sym_release) begin
      holding <= 1'b0;
    end
  end

  a_busy :
  assert property (@(posedge clk) disable iff (!vif.rst_n) (holding && !vif.sym_release) |-> vif.busy_modes[holding_mode]);

  Scoreboard sb;
  FftModel fft;
  FftModel warmup;
  int warmup_cells;
  int buf_latency;
  int noise_branch;
  bit faded;
  TableDriver tables;
  CellMonitor cells;
  ResultMonitor results;
  string dir;

  initial begin
    if (!$value$plusargs("data=%s", dir)) dir = "data";
    if (!$value$plusargs("warmup_cells=%d", warmup_cells)) warmup_cells = 300;
    if (!$value$plusargs("buf_latency=%d", buf_latency)) buf_latency = 3;
    if (!$value$plusargs("noise_branch=%d", noise_branch)) noise_branch = -1;
    faded = $test$plusargs("faded");
    sb = new();
    fft = new(vif, sb, dir);
    fft.latency = buf_latency;
    tables = new(vif, sb, dir);
    cells = new(vif, sb, dir);
    results = new(vif, sb, dir);
    cells.noise_branch = noise_branch;
    results.noise_branch = noise_branch;
    vif.sym_valid = 1'b0;
    vif.sym_info = '0;
    vif.buf_req_ready = 1'b0;
    vif.buf_rsp_valid = 1'b0;
    vif.buf_rsp = '0;
    vif.timing_drift = '0;
    vif.int_search = 1'b0;
    vif.int_wide = 1'b0;
    vif.flush = 1'b0;
    vif.frame_count = '0;
    vif.out_ready = 1'b0;
    vif.tbl_req_valid = 1'b0;
    vif.tbl_req = '0;
    wait (rst_n === 1'b1);

    tables.load();

    // Reset in the middle of the first drain, then read a table in the
    // first cycle after the reset ends; the tables must survive
    warmup = new(vif, sb, dir);
    warmup.latency = buf_latency;
    fork
      warmup.run();
      begin
        int popped = 0;
        while (popped < warmup_cells) begin
          @(negedge clk);
          vif.out_ready = (cycles % 3) != 0;
          @(posedge clk);
          if (vif.out_valid && vif.out_ready) popped++;
        end
        @(negedge clk);
        warmup.abort = 1;
      end
    join
    vif.sym_valid = 1'b0;
    vif.buf_rsp_valid = 1'b0;
    vif.buf_req_ready = 1'b0;
    vif.out_ready = 1'b0;
    fork
      u_harness.apply_reset(5);
      begin
        repeat (4) @(posedge clk);
        sb.check(!rst_n && !vif.out_valid && !vif.buf_req_valid && !vif.sym_release,
                 "outputs idle in reset");
      end
    join
    vif.tbl_req_valid = 1'b1;
    vif.tbl_req.write = 1'b0;
    vif.tbl_req.sel = TBL_CMAP;
    vif.tbl_req.region = scv_mode_e'(tables.region_list[12]);
    vif.tbl_req.addr = TBL_ADDR_W'(tables.addr_list[12]);
    @(posedge clk);
    while (!vif.tbl_req_ready) @(posedge clk);
    @(negedge clk);
    vif.tbl_req_valid = 1'b0;
    repeat (2) @(posedge clk);
    sb.check(vif.tbl_rsp_valid && int'(vif.tbl_rsp.rdata) == tables.word_list[12], $sformatf(
             "table read after reset %h, expected %h", vif.tbl_rsp.rdata, tables.word_list[12]));

    fork
      results.run();
    join_none
    fork
      fft.run();
      cells.run();
      tables.readback();
      begin
        do
        @(posedge clk);
        while (fft.num_symbols == 0 || fft.symbols_done != fft.num_symbols ||
               cells.received != cells.expected);
        tables.stop = 1;
      end
    join
    repeat (20) @(posedge clk);

    sb.check(results.received == results.expected, $sformatf(
             "results received %0d of %0d", results.received, results.expected));
    sb.check(noise_branch < 0 || results.quiet_slopes > 0, "no slope judged with a dead branch");
    sb.check(!faded || results.clean_checks > 0, "no slope compared with the clean branch alone");
    sb.check(results.tps_received == results.tps_expected, $sformatf(
             "TPS cells received %0d of %0d", results.tps_received, results.tps_expected));
    $display(
        "postsync: %0d symbols, %0d cells, %0d TPS cells, %0d CPEs against the applied phase, %0d results from other weights, largest cell error %0d LSB, longest table wait %0d, %0d cycles",
        fft.symbols_done, cells.received, results.tps_received, results.truth_checks,
        results.candidate_picks, cells.max_error, tables.max_wait, cycles);
    if (sb.errors != 0) begin
      $fatal(1, "postsync: FAIL, %0d of %0d checks failed", sb.errors, sb.checks);
    end
    $display("postsync: PASS, %0d checks", sb.checks);
    $finish;
  end

endmodule
