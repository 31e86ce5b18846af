// scv_ctrl unit testbench with stub presync, framer, postsync and chest

// The classes drive the interface through a virtual handle, which Verilator
// does not follow, and the stub arithmetic mixes int and longint on purpose
/* verilator lint_off UNDRIVEN */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

interface ctrl_if
  import scv_pkg::*;
(
    input logic clk
);
  logic                                    rst_n;
  logic                                    hold_reset = 1'b0;
  scv_cfg_t                                cfg;
  logic                                    enable;
  logic                                    sample_valid;
  logic                                    sample_gap;
  scv_presync_cmd_t                        presync_cmd;
  logic                                    presync_valid;
  scv_presync_result_t                     presync_result;
  scv_framer_cmd_t                         framer_cmd;
  logic                                    move_valid;
  logic signed          [   WIN_OFS_W-1:0] move_samples;
  logic                                    boundary;
  scv_tag_t                                boundary_tag;
  scv_postsync_result_t                    postsync_result;
  scv_tps_cell_t                           tps_cell;
  logic signed          [     PHASE_W-1:0] timing_drift;
  logic                                    int_search;
  logic                                    int_wide;
  scv_chest_result_t                       chest_result;
  logic                                    chest_flush;
  logic signed          [       NCO_W-1:0] nco_freq;
  logic                 [      RATE_W-1:0] resamp_rate;
  logic                                    resamp_rate_load;
  logic signed          [       NCO_W-1:0] derot_freq;
  logic signed          [       NCO_W-1:0] afc_word;
  logic                 [NUM_VERDICTS-1:0] deliver_ok;
  logic                                    verdict_read;
  logic                 [   SYM_CNT_W-1:0] verdict_count;
  logic                                    tps_pop;
  logic                 [  APB_DATA_W-1:0] tps_word;
  scv_ctrl_status_t                        status;
endinterface

package tb_ctrl_pkg;
  import scv_pkg::*;

  localparam int unsigned CYCLES_PER_RSI = CYCLES_PER_SAMPLE;
  localparam int unsigned CYCLES_PER_ADC = CYCLES_PER_SAMPLE / 2;

  function automatic int unsigned period_of(scv_mode_e mode, scv_guard_e guard);
    return (1 << fft_log2(mode)) + guard_len(mode, guard);
  endfunction

  // NCO LSB per carrier of the mode: 2^23 / N
  function automatic longint nco_per_carrier(scv_mode_e mode);
    return longint'(1) << (23 - fft_log2(mode));
  endfunction

  // Received signal as the stubs see it
  class channel;
    bit         present     = 0;
    scv_mode_e  mode        = MODE_2K;
    scv_guard_e guard       = GUARD_1_32;
    int         offset      = 300;
    int         int_offset  = 37;
    int         sp_phase    = 2;
    int         frac        = 1234;
    int         tuner_delay = 3000;
    // Slope of the first valid pair of a fill, noise only after it
    int         first_slope = 2000;
    // Spacing of the half-band continual-pilot centroids as a share of N,
    // which turns the slope into postsync's drift
    real        half_spacing = 0.5;
    // Slopes of later symbols by their distance from the first of the fill
    int         fill_slopes[int];
    // Slope of the second symbol of the n-th fill since the enable
    int         chain_slopes[int];
    // The search of the window after the one that found the offset fails
    bit         confirm_fails = 0;
    // A step of the NCO or the rate spoils the guard correlation of the
    // window that holds it, and the next window cannot be confirmed
    bit         steps_spoil_guard = 0;
    // Branch 1 carries no signal, so its CPE is random
    bit         dead_branch = 0;
    // Every symbol passes the pilot test with a jumped CPE, so none is delivered
    bit         jump_all = 0;
    // A window without signal just before the first window of every fill,
    // or the first window of every fill itself
    bit         quiet_before_fill = 0;
    bit         quiet_fill_start = 0;
  endclass

  typedef struct {
    int unsigned count;
    int          int_offset;
    int unsigned sp_phase;
    bit          restart;
    bit          deliver;
    bit          transient;
    longint      start_cycle;
    bit          int_search;
    int          residual;
    bit          judged_bad;
  } window_t;

  // Shared time base and window log
  class world;
    virtual ctrl_if  vif;
    channel          chan;
    longint          cycle                         = 0;
    longint unsigned rsi                           = 0;
    bit              starve                        = 0;
    window_t         windows                  [$];
    window_t         pending                  [$];
    scv_seq_state_e  states                   [$];
    longint          state_cycles             [$];
    int              tps_pushed                    = 0;
    bit              tps_bits                 [$];
    int unsigned     tps_counts               [$];
    longint          afc_seen_cycle                = 0;
    int              afc_applied                   = 0;
    int              afc_target                    = 0;
    // Deinterleaver model: symbols read DEINT_SYMBOLS periods after their window start
    int unsigned     delivered                [$];
    longint          delivered_cycles         [$];
    int              open_while_unlocked           = 0;
    bit              bad_counts[int unsigned];
    // Windows that held no signal
    bit              quiet_counts[int unsigned];
    // Last postsync result handed to the DUT
    int              result_count                  = -1;
    int              result_slope                  = 0;
    int              result_drift                  = 0;

    function new(virtual ctrl_if bus);
      vif  = bus;
      chan = new();
    endfunction

    // Drift of a slope read between centroids half_spacing N apart, in 2^-14
    // sample per symbol
    function automatic int drift_of(int slope);
      real drift;
      drift = real'(slope) / (4.0 * chan.half_spacing);
      if (drift > 32767.0) drift = 32767.0;
      if (drift < -32767.0) drift = -32767.0;
      return int'(drift);
    endfunction

    // Restart flag of the latest window framed with this count
    function automatic bit restart_window(int unsigned count);
      for (int i = windows.size() - 1; i >= 0; i--) begin
        if (windows[i].count == count) return windows[i].restart;
      end
      return 0;
    endfunction

    function automatic bit quiet_window(int unsigned count);
      return (chan.quiet_before_fill && restart_window(count + 1))
          || (chan.quiet_fill_start && restart_window(count));
    endfunction

    // Carriers still to be found by the integer search
    function automatic int residual_offset();
      longint digital;
      longint tuner;
      digital = (longint'(vif.nco_freq) + nco_per_carrier(chan.mode) / 2) /
          nco_per_carrier(chan.mode);
      tuner = (longint'(afc_applied) + nco_per_carrier(chan.mode) / 2) / nco_per_carrier(chan.mode);
      return chan.int_offset - int'(digital) - int'(tuner);
    endfunction
  endclass

  // Clock-driven stubs
  class stubs;
    world w;
    virtual ctrl_if vif;
    bit run_q = 0;
    bit armed = 0;
    longint unsigned next_start = 0;
    int unsigned period = 0;
    int unsigned count = 0;
    int unsigned idle_count = 0;
    bit snapshot_due = 0;
    longint snap_start = 0;
    int search_hits = 0;
    bit prev_int_search = 0;
    bit prev_int_valid = 0;
    int prev_applied = 0;
    longint prev_start = 0;
    int unsigned prev_count = 0;
    // First cycle at which the resampler rate left the nominal word
    longint preload_cycle = -1;
    window_t work[$];
    longint work_due[$];
    longint answer_due[$];
    int tps_index = 0;
    longint last_step_cycle = -1;
    longint last_nco = 0;
    bit spoiled_before = 0;
    int pending_afc = 0;
    longint afc_change_cycle = 0;
    window_t read_queue[$];
    window_t last_queue[$];
    int fill_count = -1;
    int fill_number = 0;

    function new(world wd);
      w   = wd;
      vif = wd.vif;
    endfunction

    // The neighbouring units share the reset, so their work in flight is lost
    function automatic void flush();
      run_q = 0;
      armed = 0;
      count = 0;
      snapshot_due = 0;
      search_hits = 0;
      prev_int_search = 0;
      prev_int_valid = 0;
      prev_applied = 0;
      prev_count = 0;
      preload_cycle = -1;
      fill_count = -1;
      fill_number = 0;
      spoiled_before = 0;
      work.delete();
      work_due.delete();
      answer_due.delete();
      read_queue.delete();
      last_queue.delete();
      w.pending.delete();
    endfunction

    task automatic run();
      forever begin
        @(negedge vif.clk);
        w.cycle++;
        vif.boundary = 1'b0;
        vif.presync_valid = 1'b0;
        vif.postsync_result.valid = 1'b0;
        vif.tps_cell.valid = 1'b0;
        vif.verdict_read = 1'b0;
        vif.sample_valid = !w.starve && (w.cycle % CYCLES_PER_ADC == 0);
        track_state();
        tuner();
        watch_steps();
        if (!vif.enable) begin
          fill_count = -1;
          fill_number = 0;
          preload_cycle = -1;
        end
        if (vif.enable && preload_cycle < 0 && vif.resamp_rate != 32'h8000_0000) begin
          preload_cycle = w.cycle;
        end
        if (w.cycle % CYCLES_PER_RSI == 0) begin
          w.rsi++;
          presync();
        end
        framer();
        postsync();
        deint();
      end
    endtask

    // The deinterleaver reads the verdict of a symbol with its first cell, four
    // periods after its window start, and again with its last cell a quarter
    // period later, after the judgement of the third symbol behind it
    function automatic void deint();
      if (!vif.status.locked && vif.deliver_ok != '0) w.open_while_unlocked++;
      if (read_queue.size() > 0 && w.cycle >= read_queue[0].start_cycle
          + 4 * longint'(period) * CYCLES_PER_RSI) begin
        window_t win;
        win = read_queue.pop_front();
        if (win.deliver && vif.deliver_ok[win.count%NUM_VERDICTS]) begin
          last_queue.push_back(win);
        end
      end
      if (last_queue.size() > 0 && w.cycle >= last_queue[0].start_cycle
          + 4 * longint'(period) * CYCLES_PER_RSI + longint'(period) * CYCLES_PER_RSI / 4) begin
        window_t win;
        win = last_queue.pop_front();
        vif.verdict_read  = 1'b1;
        vif.verdict_count = SYM_CNT_W'(win.count);
        if (vif.deliver_ok[win.count%NUM_VERDICTS]) begin
          w.delivered.push_back(win.count);
          w.delivered_cycles.push_back(w.cycle);
        end
      end
    endfunction

    // NCO steps of half a carrier or more, and rate loads
    function automatic void watch_steps();
      longint nco;
      longint change;
      nco = longint'(vif.nco_freq);
      change = nco - last_nco;
      if (change < 0) change = -change;
      if (change >= nco_per_carrier(w.chan.mode) / 2 || vif.resamp_rate_load) begin
        last_step_cycle = w.cycle;
      end
      last_nco = nco;
    endfunction

    function automatic void track_state();
      if (w.states.size() == 0 || w.states[$] != vif.status.state) begin
        w.states.push_back(vif.status.state);
        w.state_cycles.push_back(w.cycle);
      end
    endfunction

    // Tuner word takes effect tuner_delay cycles after it changes
    function automatic void tuner();
      if (int'(vif.afc_word) != pending_afc) begin
        pending_afc = int'(vif.afc_word);
        afc_change_cycle = w.cycle;
      end
      if (w.cycle - afc_change_cycle >= w.chan.tuner_delay) begin
        w.afc_applied = pending_afc;
      end
    endfunction

    function automatic void presync();
      int unsigned p;
      longint phase;
      if (!w.chan.present) begin
        search_hits = 0;
        return;
      end
      p = period_of(w.chan.mode, w.chan.guard);
      phase = (longint'(w.rsi) - w.chan.offset) % p;
      // A peak is confirmed half a period after the end of the symbol
      if (phase != ((1 << fft_log2(w.chan.mode)) + p / 2) % p) return;
      if (vif.presync_cmd.search) begin
        if (!vif.presync_cmd.blind && (vif.presync_cmd.mode != w.chan.mode
                                       || vif.presync_cmd.guard != w.chan.guard)) begin
          return;
        end
        search_hits++;
        if (search_hits < 2) return;
      end else begin
        search_hits = 0;
        if (vif.status.mode != w.chan.mode || vif.status.guard != w.chan.guard) return;
      end
      vif.presync_valid = 1'b1;
      vif.presync_result = '0;
      vif.presync_result.found = 1'b1;
      if (w.chan.steps_spoil_guard && !vif.presync_cmd.search) begin
        longint span_end;
        bit spoiled;
        span_end = w.cycle - longint'(p / 2) * CYCLES_PER_RSI;
        spoiled = last_step_cycle >= 0 && last_step_cycle <= span_end
               && last_step_cycle > span_end - longint'(p) * CYCLES_PER_RSI;
        vif.presync_result.found = !spoiled && !spoiled_before;
        spoiled_before = spoiled;
      end
      vif.presync_result.mode = w.chan.mode;
      vif.presync_result.guard = w.chan.guard;
      vif.presync_result.start = RSI_W'(w.rsi - (1 << fft_log2(w.chan.mode)) - p / 2);
      vif.presync_result.plateau_edge = vif.presync_result.start;
      vif.presync_result.frac_freq = PHASE_W'(w.chan.frac);
      vif.presync_result.metric = 24'd5000;
    endfunction

    function automatic void framer();
      scv_framer_cmd_t cmd;
      cmd = vif.framer_cmd;
      if (snapshot_due) begin
        window_t win;
        snapshot_due = 0;
        win.count = count - 1;
        win.int_offset = int'(cmd.int_offset);
        win.sp_phase = ((count - 1) + cmd.sp_offset) % 4;
        win.restart = cmd.flags.restart;
        win.deliver = cmd.flags.deliver;
        win.transient = cmd.flags.transient;
        win.start_cycle = snap_start;
        win.int_search = 0;
        win.residual = w.residual_offset();
        w.windows.push_back(win);
        work.push_back(win);
        read_queue.push_back(win);
        vif.boundary_tag.count = SYM_CNT_W'(win.count);
        vif.boundary_tag.flags = cmd.flags;
        work_due.push_back(w.cycle + longint'(1 << fft_log2(cmd.mode)) * CYCLES_PER_RSI);
      end
      if (cmd.run && !run_q) begin
        armed = 1;
        next_start = cmd.start;
        period = period_of(cmd.mode, cmd.guard);
      end
      if (!cmd.run) armed = 0;
      run_q = cmd.run;
      if (!run_q) begin
        idle_count++;
        if (idle_count % 4096 == 0) vif.boundary = 1'b1;
      end else begin
        idle_count = 0;
      end
      if (armed && (w.cycle % CYCLES_PER_RSI == 0) && w.rsi == next_start) begin
        vif.boundary = 1'b1;
        snapshot_due = 1;
        snap_start   = w.cycle;
        next_start += period;
        count++;
      end
      if (vif.move_valid) next_start += longint'(vif.move_samples);
    endfunction

    function automatic void postsync();
      // A symbol is taken at its window end and answered a fifth of a period later
      if (work_due.size() > 0 && w.cycle >= work_due[0]) begin
        window_t win;
        win = work.pop_front();
        void'(work_due.pop_front());
        win.int_search = vif.int_search;
        w.pending.push_back(win);
        answer_due.push_back(w.cycle + longint'(period) * CYCLES_PER_RSI / 5);
      end
      if (answer_due.size() > 0 && w.cycle >= answer_due[0]) begin
        window_t win;
        int residual;
        int applied;
        bit aligned;
        bit in_range;
        win = w.pending.pop_front();
        void'(answer_due.pop_front());
        residual = w.residual_offset();
        aligned = w.chan.present && (win.int_offset == residual);
        // A pair with a window without signal correlates like noise
        if (w.quiet_window(win.count)) w.quiet_counts[win.count] = 1;
        if (w.quiet_window(win.count) || w.quiet_window(win.count - 1)) aligned = 0;
        in_range = (residual - win.int_offset <= (vif.int_wide ? 129 : 128))
                && (win.int_offset - residual <= (vif.int_wide ? 129 : 128));
        vif.postsync_result = '0;
        vif.postsync_result.valid = 1'b1;
        vif.postsync_result.count = SYM_CNT_W'(win.count);
        vif.postsync_result.int_valid = win.int_search && prev_int_search
                                      && (prev_count + 1 == win.count) && w.chan.present
                                      && in_range && !(w.chan.confirm_fails && prev_int_valid);
        vif.postsync_result.int_offset = INT_OFS_W'(vif.postsync_result.int_valid ? residual
                                                                                 : win.int_offset);
        vif.postsync_result.int_metric = 24'd9000;
        vif.postsync_result.sp_valid = 1'b1;
        vif.postsync_result.sp_phase = 2'((win.count + w.chan.sp_phase) % 4);
        vif.postsync_result.cp_metric = aligned ? 24'd4000 : 24'd100;
        if (!aligned) w.bad_counts[win.count] = 1;
        // A slope across a change of the applied offset or a restart is not
        // valid. The slope carries the clock offset until both windows of the
        // pair started after the rate left the nominal word, then only noise.
        applied = vif.postsync_result.int_valid ? residual : win.int_offset;
        vif.postsync_result.slope_valid = !win.restart && (applied == prev_applied);
        if (win.restart) begin
          fill_count = win.count;
          fill_number++;
        end
        vif.postsync_result.slope = (preload_cycle >= 0 && prev_start > preload_cycle)
            ? 16'sd200 : PHASE_W'(w.chan.first_slope);
        if (fill_count >= 0 && w.chan.fill_slopes.exists(int'(win.count) - fill_count)) begin
          vif.postsync_result.slope = PHASE_W'(w.chan.fill_slopes[int'(win.count)-fill_count]);
        end
        if (fill_count >= 0 && int'(win.count) == fill_count + 1
            && w.chan.chain_slopes.exists(fill_number)) begin
          vif.postsync_result.slope = PHASE_W'(w.chan.chain_slopes[fill_number]);
        end
        vif.postsync_result.drift = PHASE_W'(w.drift_of(int'(vif.postsync_result.slope)));
        w.result_count = win.count;
        w.result_slope = vif.postsync_result.slope_valid ? int'(vif.postsync_result.slope) : 0;
        w.result_drift = vif.postsync_result.slope_valid ? int'(vif.postsync_result.drift) : 0;
        vif.postsync_result.cpe[0] = aligned ? 16'sd300 : 16'sd3000;
        vif.postsync_result.cpe[1] = aligned ? 16'sd500 : 16'sd5000;
        vif.postsync_result.cpe_combined = aligned ? 16'sd400 : 16'sd4000;
        vif.postsync_result.jumped = aligned && w.chan.jump_all;
        if (w.chan.dead_branch) begin
          vif.postsync_result.cpe[1] = PHASE_W'($urandom());
          if (aligned) vif.postsync_result.cpe_combined = PHASE_W'(300 + $urandom_range(0, 200));
        end
        prev_int_search = win.int_search;
        prev_int_valid = vif.postsync_result.int_valid;
        prev_applied = applied;
        prev_start = win.start_cycle;
        prev_count = win.count;
        if (aligned) begin
          vif.tps_cell.valid = 1'b1;
          vif.tps_cell.count = SYM_CNT_W'(win.count);
          vif.tps_cell.last  = 1'b1;
          vif.tps_cell.value = ((win.count % 3) == 0) ? -24'sd700 : 24'sd500;
        end
      end
    endfunction
  endclass

  class ctrl_test;
    virtual ctrl_if vif;
    world  w;
    stubs  s;
    int    errors = 0;
    int    checks = 0;
    int    overflow_pulses = 0;
    int    flush_pulses = 0;
    int    tps_cells = 0;
    bit    feeding = 0;
    bit    vetoing = 0;

    function new(virtual ctrl_if bus);
      vif = bus;
      w   = new(bus);
      s   = new(w);
    endfunction

    function automatic void check(bit condition, string what);
      checks++;
      if (!condition) begin
        errors++;
        $display("FAIL [%0d] %s", w.cycle, what);
      end
    endfunction

    // State trace since the last restart, for failing checks
    function automatic void print_states();
      string line;
      line = "";
      foreach (w.states[i]) begin
        line = {line, $sformatf(" %0d@%.1f", w.states[i],
                                real'(w.state_cycles[i]) / real'(symbol_cycles()))};
      end
      $display("states:%s", line);
    endfunction

    task automatic wait_cycles(longint n);
      repeat (n) @(negedge vif.clk);
    endtask

    // Waits for a state, with a limit in cycles; returns the cycles waited or -1
    task automatic wait_state(scv_seq_state_e state, longint limit, output longint waited);
      waited = 0;
      while (vif.status.state != state) begin
        @(negedge vif.clk);
        waited++;
        if (waited > limit) begin
          waited = -1;
          return;
        end
      end
    endtask

    task automatic wait_locked(longint limit, output longint waited);
      waited = 0;
      while (!vif.status.locked) begin
        @(negedge vif.clk);
        waited++;
        if (waited > limit) begin
          waited = -1;
          return;
        end
      end
    endtask

    function automatic scv_cfg_t default_cfg();
      scv_cfg_t c;
      c = '0;
      c.mode = MODE_2K;
      c.guard = GUARD_1_32;
      c.constel = CONST_QAM64;
      c.afc_kp = 4'd4;
      c.afc_ki = 4'd8;
      c.tim_kp = 4'd4;
      c.tim_ki = 4'd8;
      c.starve_timeout = 16'd64;
      c.lock_symbols = 4'd2;
      c.loss_symbols = 4'd3;
      return c;
    endfunction

    task automatic restart_dut();
      vif.enable = 1'b0;
      vif.cfg = default_cfg();
      wait_cycles(10);
      w.windows.delete();
      w.states.delete();
      w.state_cycles.delete();
      w.delivered.delete();
      w.delivered_cycles.delete();
      w.bad_counts.delete();
      w.quiet_counts.delete();
    endtask

    function automatic longint symbol_cycles();
      return longint'(period_of(w.chan.mode, w.chan.guard)) * CYCLES_PER_RSI;
    endfunction

    // Rate word change that removes a drift: the drift is a rate error of
    // drift / (N + Ng), and 2^31 rate LSB are one sample, so 2^17 / (N + Ng)
    // rate LSB per drift LSB
    function automatic real rate_step(int drift);
      return real'(drift) * 131072.0 / real'(period_of(w.chan.mode, w.chan.guard));
    endfunction

    function automatic bit rate_near(logic [RATE_W-1:0] got, logic [RATE_W-1:0] from_rate, int drift);
      real diff;
      diff = real'(longint'(from_rate) - longint'(got)) - rate_step(drift);
      return diff <= 2.0 && diff >= -2.0;
    endfunction

    // Configured mode and guard, clean channel
    task automatic test_acquisition();
      longint  waited;
      longint  nco_before;
      longint  expected_coarse;
      int      restart_windows;
      int      first_restart;
      longint  enabled_at;
      real     restart_symbols;
      window_t win;
      $display("test: acquisition");
      w.chan.present = 1;
      vif.cfg = default_cfg();
      vif.cfg.blind = 1'b1;
      vif.enable = 1'b1;
      enabled_at = w.cycle;
      wait_state(SEQ_SEARCH, 100_000, waited);
      check(waited >= 0, "AGC settles into SEARCH");
      check(vif.presync_cmd.search && vif.presync_cmd.blind, "presync searches blind");
      check(!vif.framer_cmd.run, "framer idle while searching");
      nco_before = longint'(vif.nco_freq);
      wait_state(SEQ_FFT_START, 10 * symbol_cycles(), waited);
      check(waited >= 0, "guard found, FFT started");
      check(
          vif.framer_cmd.run && vif.framer_cmd.mode == MODE_2K
            && vif.framer_cmd.guard == GUARD_1_32,
          "framer runs in the detected mode");
      check(longint'(vif.framer_cmd.start) % period_of(MODE_2K, GUARD_1_32) == w.chan.offset,
            $sformatf("window start %0d on the symbol grid", vif.framer_cmd.start));
      check(vif.framer_cmd.start > w.rsi, "first window start lies ahead");
      check(vif.int_search && !vif.int_wide, "narrow integer search during FFT start");
      wait_cycles(40);
      // Coarse step: frac x 2^7 / N in NCO units, truncated
      expected_coarse = (longint'(w.chan.frac) * 128) >>> fft_log2(MODE_2K);
      check(
          longint'(vif.nco_freq) - nco_before == expected_coarse, $sformatf(
          "coarse NCO step %0d, expected %0d", longint'(vif.nco_freq) - nco_before, expected_coarse
          ));
      // Rate preload from the drift of the integer-search symbols
      wait_state(SEQ_INT_FREQ, 8 * symbol_cycles(), waited);
      check(waited >= 0, "integer offset found");
      while (!vif.resamp_rate_load) @(negedge vif.clk);
      #1;
      // A positive drift lowers the rate word
      check(rate_near(vif.resamp_rate, 32'h8000_0000, w.drift_of(2000)), $sformatf(
            "rate preload %08h, expected %.1f below nominal", vif.resamp_rate,
            rate_step(w.drift_of(2000))));
      // Second rate shot: the next rate load takes the first valid slope of a
      // result at least two symbols after the preload, at half the preload
      // gain because the preload came from a pair that was not steep
      begin
        int          preload_count;
        logic [31:0] preload_rate;
        longint      shot_wait;
        preload_count = w.result_count;
        preload_rate  = vif.resamp_rate;
        // The ramp predicts the old drift, in 2^-10 sample, for the symbol
        // framed before the preload, and the next result ends the prediction
        wait_cycles(20);
        check(vif.timing_drift == PHASE_W'(w.drift_of(2000) >>> 4), $sformatf(
              "ramp prediction %0d after the preload", vif.timing_drift));
        while (w.result_count == preload_count) @(negedge vif.clk);
        wait_cycles(20);
        check(vif.timing_drift == '0, $sformatf(
              "ramp prediction %0d one result after the preload", vif.timing_drift));
        @(negedge vif.clk);
        shot_wait = 0;
        while (!vif.resamp_rate_load && shot_wait < 8 * symbol_cycles()) begin
          @(negedge vif.clk);
          shot_wait++;
        end
        #1;
        check(vif.resamp_rate_load, "second rate shot taken");
        check(w.result_count >= preload_count + 2, $sformatf(
              "second shot from result %0d, preload from result %0d", w.result_count, preload_count));
        check(w.result_drift != 0 && rate_near(vif.resamp_rate, preload_rate, w.result_drift >>> 1),
              $sformatf("second shot rate %08h from drift %0d", vif.resamp_rate, w.result_drift));
      end
      wait_locked(16 * symbol_cycles(), waited);
      check(waited >= 0, "locked");
      check(vif.status.state == SEQ_TRACK, "tracking once locked");
      check(vif.status.int_offset == INT_OFS_W'(w.chan.int_offset), "integer offset reported");
      // Windows: exactly one restart, first with the found offset and pilot phase
      restart_windows = 0;
      first_restart   = -1;
      foreach (w.windows[i]) begin
        if (w.windows[i].restart) begin
          restart_windows++;
          if (first_restart < 0) first_restart = i;
        end
      end
      check(restart_windows == 1, $sformatf("%0d restart windows", restart_windows));
      if (first_restart >= 0) begin
        win = w.windows[first_restart];
        check(win.int_offset == 0 && win.residual == 0, $sformatf(
              "NCO holds the integer offset before the restart window (shift %0d, residual %0d)",
              win.int_offset,
              win.residual
              ));
        check(win.sp_phase == (win.count + w.chan.sp_phase) % 4, "restart window pilot phase");
        check(win.deliver && !win.transient, "restart window delivered and stored");
        for (int i = 0; i < first_restart; i++) begin
          check(!w.windows[i].deliver && w.windows[i].transient, $sformatf(
                "window %0d before the restart held back", i));
        end
        check(first_restart <= 5, $sformatf("restart at window %0d", first_restart));
        // The restart symbol leaves the data delay and the deinterleaver four symbols
        // later, which must fall within 14 symbols of the enable
        restart_symbols = real'(win.start_cycle - enabled_at) / real'(symbol_cycles());
        $display("acquisition: restart window %.2f symbols after enable", restart_symbols);
        check(restart_symbols + 4.0 <= 14.0, "first soft bits within 14 symbols");
      end
      // Handover at lock: the integer offset is already in the NCO, so no
      // window after the restart is flagged and none is held back
      wait_cycles(3 * symbol_cycles());
      check(vif.framer_cmd.int_offset == '0, "framer never shifts carriers");
      check(w.residual_offset() == 0, $sformatf(
            "NCO holds the integer offset, residual %0d", w.residual_offset()));
      begin
        int transients;
        transients = 0;
        for (int i = first_restart + 1; i < w.windows.size(); i++) begin
          if (w.windows[i].transient || !w.windows[i].deliver) transients++;
        end
        check(transients == 0, $sformatf("%0d windows flagged at the handover", transients));
      end
      check(vif.status.locked && vif.status.state == SEQ_TRACK, "still locked after the handover");
      check(
          vif.status.freq == NCO_W'((longint'(vif.nco_freq) + longint'(vif.afc_word)
                                      + (longint'(vif.derot_freq) >>> 1))),
          "FREQ sums NCO, tuner and half the derotator");
      check(vif.status.attempts == '0, "locked on the first attempt");
      // Timing loop kept the rate loaded
      check(vif.resamp_rate != 32'h8000_0000, "rate preloaded from the slope");
      // Delivery: verdicts only while locked, from the fill on, within 14 symbols
      wait_cycles(3 * symbol_cycles());
      check(w.open_while_unlocked == 0, $sformatf(
            "verdicts open while unlocked in %0d cycles", w.open_while_unlocked));
      check(w.delivered.size() > 0, "symbols delivered after lock");
      if (w.delivered.size() > 0 && first_restart >= 0) begin
        check(w.delivered[0] >= w.windows[first_restart].count, $sformatf(
              "first delivered symbol %0d from the fill on (%0d)",
              w.delivered[0],
              w.windows[first_restart].count
              ));
        check(real'(w.delivered_cycles[0] - enabled_at) / real'(symbol_cycles()) <= 14.0, $sformatf(
              "first symbol delivered %.2f symbols after enable",
              real'(w.delivered_cycles[0] - enabled_at) / real'(symbol_cycles())
              ));
        $display("acquisition: first symbol %0d delivered %.2f symbols after enable",
                 w.delivered[0],
                 real'(w.delivered_cycles[0] - enabled_at) / real'(symbol_cycles()));
        // The rate is preloaded before the fill, so the second symbol of the
        // fill is the first to leave
        check(w.delivered[0] == w.windows[first_restart].count + 1, $sformatf(
              "first delivered symbol %0d is the second of the fill (%0d)",
              w.delivered[0],
              w.windows[first_restart].count
              ));
        check(vif.status.acq_symbols == 8'($rtoi(real'(w.delivered_cycles[0] - enabled_at)
                                              / real'(symbol_cycles()) + 0.5)),
              $sformatf("ACQ %0d symbols, delivered after %.2f", vif.status.acq_symbols,
                        real'(w.delivered_cycles[0] - enabled_at) / real'(symbol_cycles())));
      end
      // Every later symbol of the clean channel leaves
      foreach (w.delivered[i]) begin
        if (i > 0) begin
          check(w.delivered[i] == w.delivered[i-1] + 1, $sformatf(
                "symbol %0d follows %0d", w.delivered[i], w.delivered[i-1]));
        end
      end
    endtask

    // Without a confirming search the first preload comes from the fill, and
    // a steep slope restarts it once; the second preload, from a slope that is
    // not steep, does not, and delivery resumes on the new fill. After the
    // steep preload the second rate shot takes the whole drift.
    task automatic test_preload_fallback();
      longint      waited;
      int          restarts[$];
      logic [31:0] preload_rate;
      longint      shot_wait;
      $display("test: preload fallback");
      restart_dut();
      w.chan.present = 1;
      w.chan.confirm_fails = 1;
      w.chan.first_slope = 9000;
      vif.enable = 1'b1;
      wait_state(SEQ_FILL, 40 * symbol_cycles(), waited);
      check(waited >= 0, "fill started");
      while (!vif.resamp_rate_load) @(negedge vif.clk);
      #1;
      check(rate_near(vif.resamp_rate, 32'h8000_0000, w.drift_of(9000)), $sformatf(
            "steep rate preload %08h, expected %.1f below nominal", vif.resamp_rate,
            rate_step(w.drift_of(9000))));
      preload_rate = vif.resamp_rate;
      @(negedge vif.clk);
      shot_wait = 0;
      while (!vif.resamp_rate_load && shot_wait < 8 * symbol_cycles()) begin
        @(negedge vif.clk);
        shot_wait++;
      end
      #1;
      check(vif.resamp_rate_load, "second rate shot taken");
      check(w.result_drift != 0 && rate_near(vif.resamp_rate, preload_rate, w.result_drift),
            $sformatf("second shot rate %08h from drift %0d after a steep preload", vif.resamp_rate,
                      w.result_drift));
      wait_locked(40 * symbol_cycles(), waited);
      check(waited >= 0, "locked");
      wait_cycles(12 * symbol_cycles());
      check(w.residual_offset() == 0, "offset of the first search in the NCO");
      foreach (w.windows[i]) begin
        if (w.windows[i].restart) restarts.push_back(i);
      end
      check(restarts.size() == 2, $sformatf("%0d restart windows", restarts.size()));
      check(vif.status.state == SEQ_TRACK && vif.status.locked, "tracking after the restart");
      check(w.delivered.size() >= 4, $sformatf("%0d symbols delivered", w.delivered.size()));
      if (restarts.size() == 2 && w.delivered.size() > 0) begin
        check(w.delivered[0] == w.windows[restarts[1]].count + 1, $sformatf(
              "first delivered symbol %0d, second fill from %0d",
              w.delivered[0],
              w.windows[restarts[1]].count
              ));
      end
      w.chan.confirm_fails = 0;
      w.chan.first_slope = 2000;
    endtask

    // Guard 1/4 with the half-band centroids of the DVB-T 2K continual-pilot
    // list, 0.3725 N apart, where a slope stands for 1.342 times the drift it
    // would at N/2. A drift of d samples per symbol needs a rate change of
    // d / (N + Ng). The preload must remove the drift exactly, and the second
    // preload, whose pairs were both fine, half of it.
    task automatic test_preload_gain();
      longint      waited;
      logic [31:0] preload_rate;
      int          preload_count;
      longint      shot_wait;
      $display("test: preload gain");
      restart_dut();
      w.chan.present = 1;
      w.chan.guard = GUARD_1_4;
      w.chan.half_spacing = 0.3725;
      w.chan.first_slope = 6000;
      vif.cfg.blind = 1'b1;
      vif.enable = 1'b1;
      wait_state(SEQ_INT_FREQ, 40 * symbol_cycles(), waited);
      check(waited >= 0, "integer offset found");
      while (!vif.resamp_rate_load) @(negedge vif.clk);
      #1;
      check(rate_near(vif.resamp_rate, 32'h8000_0000, w.drift_of(6000)), $sformatf(
            "rate preload %08h, expected %.1f below nominal", vif.resamp_rate,
            rate_step(w.drift_of(6000))));
      preload_count = w.result_count;
      preload_rate  = vif.resamp_rate;
      wait_cycles(20);
      check(vif.timing_drift == PHASE_W'(w.drift_of(6000) >>> 4), $sformatf(
            "ramp prediction %0d after the preload, expected %0d", vif.timing_drift,
            w.drift_of(6000) >>> 4));
      w.chan.fill_slopes[1] = 1500;
      shot_wait = 0;
      while (w.result_count == preload_count) @(negedge vif.clk);
      @(negedge vif.clk);
      while (!vif.resamp_rate_load && shot_wait < 8 * symbol_cycles()) begin
        @(negedge vif.clk);
        shot_wait++;
      end
      #1;
      check(vif.resamp_rate_load, "second rate shot taken");
      check(w.result_drift != 0 && rate_near(vif.resamp_rate, preload_rate, w.result_drift >>> 1),
            $sformatf("second shot rate %08h from drift %0d", vif.resamp_rate, w.result_drift));
      wait_locked(40 * symbol_cycles(), waited);
      check(waited >= 0, "locked");
      w.chan.fill_slopes.delete();
      w.chan.guard = GUARD_1_32;
      w.chan.half_spacing = 0.5;
      w.chan.first_slope = 2000;
      vif.cfg.blind = 1'b0;
    endtask

    // Two steep pairs in a row. Each takes a rate preload without a frequency
    // step and restarts the fill, the second is followed by a last preload,
    // and the lock waits for the fill after the last steep pair.
    task automatic test_steep_chain();
      longint waited;
      longint locked_at;
      int     restarts[$];
      $display("test: steep chain");
      restart_dut();
      w.chan.present = 1;
      w.chan.confirm_fails = 1;
      w.chan.chain_slopes[1] = 20000;
      w.chan.chain_slopes[2] = -12000;
      vif.enable = 1'b1;
      wait_locked(40 * symbol_cycles(), waited);
      check(waited >= 0, "locked");
      locked_at = w.cycle;
      wait_cycles(12 * symbol_cycles());
      foreach (w.windows[i]) begin
        if (w.windows[i].restart) restarts.push_back(i);
      end
      check(restarts.size() == 3, $sformatf("%0d restart windows", restarts.size()));
      if (restarts.size() == 3) begin
        check(locked_at > w.windows[restarts[2]].start_cycle, "no lock before the third fill");
        check(w.delivered.size() > 0 && w.delivered[0] == w.windows[restarts[2]].count + 1,
              $sformatf("first delivered symbol %0d, third fill from %0d",
                        (w.delivered.size() > 0) ? w.delivered[0] : -1,
                        w.windows[restarts[2]].count));
      end
      check(vif.status.state == SEQ_TRACK && vif.status.locked, "tracking after the chain");
      w.chan.confirm_fails = 0;
      w.chan.chain_slopes.delete();
    endtask

    // Entry bounds hold until the first symbol passes, and a symbol whose
    // pair straddles the second preload is judged on the next pair. In
    // tracking a large slope alone refuses nothing.
    task automatic test_entry_rule();
      longint waited;
      int     fill;
      bit     excursion_left;
      $display("test: entry rule");
      restart_dut();
      w.chan.present = 1;
      w.chan.fill_slopes[1] = 1500;
      w.chan.fill_slopes[2] = 300;
      w.chan.fill_slopes[3] = 300;
      w.chan.fill_slopes[6] = 4000;
      vif.enable = 1'b1;
      wait_locked(40 * symbol_cycles(), waited);
      check(waited >= 0, "locked");
      wait_cycles(12 * symbol_cycles());
      fill = -1;
      foreach (w.windows[i]) begin
        if (w.windows[i].restart && fill < 0) fill = w.windows[i].count;
      end
      check(fill >= 0, "fill started");
      check(w.delivered.size() > 0, "symbols delivered");
      if (fill >= 0 && w.delivered.size() > 0) begin
        // The second symbol of the fill misses the bound and gives the
        // second preload. The third straddles it and passes with the fourth.
        check(w.delivered[0] == fill + 2, $sformatf(
              "first delivered symbol %0d, fill from %0d", w.delivered[0], fill));
        excursion_left = 0;
        foreach (w.delivered[i]) begin
          if (w.delivered[i] == fill + 6) excursion_left = 1;
        end
        check(excursion_left, "a large slope in tracking refuses nothing");
      end
      w.chan.fill_slopes.delete();
    endtask

    // Lock and loss after one symbol each, with the guard correlation spoiled
    // by the block's own integer-offset and preload steps. The lock must hold
    // while the signal lasts, and the loss must still come within LOSS + 2
    // periods of its end.
    task automatic test_lock_one();
      longint waited;
      longint enabled_at;
      longint lost_at;
      int     unlocked_cycles;
      int     delivered_before;
      $display("test: lock and loss after one symbol");
      restart_dut();
      w.chan.present = 1;
      w.chan.steps_spoil_guard = 1;
      vif.cfg.lock_symbols = 4'd1;
      vif.cfg.loss_symbols = 4'd1;
      vif.enable = 1'b1;
      enabled_at = w.cycle;
      wait_locked(40 * symbol_cycles(), waited);
      check(waited >= 0, "locked");
      unlocked_cycles = 0;
      repeat (20 * symbol_cycles()) begin
        @(negedge vif.clk);
        if (!vif.status.locked || vif.status.state != SEQ_TRACK) unlocked_cycles++;
      end
      check(unlocked_cycles == 0, $sformatf(
            "lock held while the signal lasts (%0d cycles without it)", unlocked_cycles));
      if (unlocked_cycles != 0) print_states();
      check(vif.status.relocks == '0, $sformatf("%0d relocks", vif.status.relocks));
      check(w.delivered.size() >= 16, $sformatf("%0d symbols delivered", w.delivered.size()));
      if (w.delivered.size() > 0) begin
        check(real'(w.delivered_cycles[0] - enabled_at) / real'(symbol_cycles()) <= 14.0, $sformatf(
              "first symbol delivered %.2f symbols after enable",
              real'(w.delivered_cycles[0] - enabled_at) / real'(symbol_cycles())
              ));
      end
      delivered_before = w.delivered.size();
      w.chan.present = 0;
      lost_at = w.cycle;
      wait_state(SEQ_SEARCH, 8 * symbol_cycles(), waited);
      check(waited >= 0 && w.cycle - lost_at <= 3 * symbol_cycles(), $sformatf(
            "loss %.2f periods after the signal ended", real'(w.cycle - lost_at) / symbol_cycles()));
      w.chan.steps_spoil_guard = 0;
    endtask

    // Branch 1 without signal: its CPE is random, and the combined CPE of
    // the branches still lets the first symbols pass the entry bounds
    task automatic test_dead_branch();
      longint waited;
      longint enabled_at;
      $display("test: dead branch");
      restart_dut();
      w.chan.present = 1;
      w.chan.dead_branch = 1;
      vif.enable = 1'b1;
      enabled_at = w.cycle;
      wait_locked(40 * symbol_cycles(), waited);
      check(waited >= 0, "locked");
      wait_cycles(14 * symbol_cycles() - (w.cycle - enabled_at));
      check(w.delivered.size() > 0, "symbols delivered within 14 periods");
      wait_cycles(6 * symbol_cycles());
      check(w.delivered.size() >= 8, $sformatf("%0d symbols delivered", w.delivered.size()));
      w.chan.dead_branch = 0;
    endtask

    task automatic test_search_timeout();
      longint waited;
      longint start;
      bit     saw_agc;
      $display("test: search timeout");
      restart_dut();
      w.chan.present = 0;
      vif.enable = 1'b1;
      wait_state(SEQ_SEARCH, 100_000, waited);
      check(waited >= 0, "SEARCH entered");
      start   = w.cycle;
      saw_agc = 0;
      while (w.cycle - start < 6 * 10240 * CYCLES_PER_RSI) begin
        @(negedge vif.clk);
        if (vif.status.state == SEQ_AGC) saw_agc = 1;
        if (!(vif.status.state inside {SEQ_SEARCH, SEQ_AGC})) begin
          check(0, "only AGC and SEARCH without signal");
        end
        if (saw_agc && vif.status.state == SEQ_SEARCH) break;
      end
      check(saw_agc, "search times out through AGC");
      check(w.cycle - start <= 4 * 10240 * CYCLES_PER_RSI + 50_000, "search timeout within bound");
    endtask

    // The integer search never succeeds: narrow try, widened retry, back to search
    task automatic test_fft_timeout();
      longint waited;
      longint left_search;
      bit     wide_seen;
      $display("test: FFT start timeout and widened retry");
      restart_dut();
      w.chan.present = 1;
      w.chan.int_offset = 129;
      vif.enable = 1'b1;
      wait_state(SEQ_FFT_START, 20 * symbol_cycles(), waited);
      check(waited >= 0, "FFT start reached");
      left_search = w.cycle;
      wait_state(SEQ_RETRY, 8 * symbol_cycles(), waited);
      check(waited >= 0, "RETRY after the narrow search failed");
      wait_state(SEQ_FFT_START, 100, waited);
      check(waited >= 0 && vif.int_wide, "widened integer search");
      wide_seen = 0;
      // The widened search covers 129 carriers
      wait_locked(12 * symbol_cycles(), waited);
      check(waited >= 0, "widened retry locks at 129 carriers");
      check(vif.status.int_offset == INT_OFS_W'(129), "offset 129 found");
      check(!vif.int_wide, "widening dropped after lock");
      check(vif.status.attempts == 2'd1, $sformatf(
            "%0d failed attempts reported", vif.status.attempts));
      w.chan.int_offset = 37;

      // Offset beyond 129 carriers: both tries fail and the sequencer searches again
      restart_dut();
      w.chan.int_offset = 140;
      vif.enable = 1'b1;
      wait_state(SEQ_FFT_START, 20 * symbol_cycles(), waited);
      left_search = w.cycle;
      wait_state(SEQ_RETRY, 8 * symbol_cycles(), waited);
      check(waited >= 0, "RETRY");
      wait_state(SEQ_SEARCH, 8 * symbol_cycles(), waited);
      check(waited >= 0, "back to SEARCH after the widened retry");
      check(w.cycle - left_search <= 4 * 10240 * CYCLES_PER_RSI, $sformatf(
            "return to SEARCH after %0d cycles", w.cycle - left_search));
      check(!vif.framer_cmd.run, "framer stopped in SEARCH");
      check(vif.int_wide, "next attempt stays wide");
      w.chan.int_offset = 37;
    endtask

    task automatic test_loss_relock();
      longint waited;
      longint lost_at;
      int unsigned relocks;
      $display("test: loss and relock");
      restart_dut();
      w.chan.present = 1;
      vif.enable = 1'b1;
      wait_locked(40 * symbol_cycles(), waited);
      check(waited >= 0, "locked before the loss");
      relocks = vif.status.relocks;
      wait_cycles(4 * symbol_cycles());
      w.chan.present = 0;
      lost_at = w.cycle;
      wait_state(SEQ_SEARCH, 8 * symbol_cycles(), waited);
      check(waited >= 0, "loss detected");
      check(!vif.status.locked, "lock dropped");
      check(w.cycle - lost_at <= (vif.cfg.loss_symbols + 2) * symbol_cycles(), $sformatf(
            "loss after %0d cycles", w.cycle - lost_at));
      wait_cycles(2 * symbol_cycles());
      // No symbol judged bad, or interpolated from one, leaves
      foreach (w.delivered[i]) begin
        for (int k = 0; k <= 3; k++) begin
          check(!w.bad_counts.exists(w.delivered[i] + k), $sformatf(
                "symbol %0d delivered although symbol %0d was judged bad",
                w.delivered[i],
                w.delivered[i] + k
                ));
        end
      end
      check(w.delivered.size() > 0, "symbols delivered before the loss");
      check(w.open_while_unlocked == 0, "verdicts closed while unlocked");
      // Signal returns in the other mode with blind search
      w.chan.mode = MODE_8K;
      w.chan.guard = GUARD_1_8;
      w.chan.int_offset = -20;
      w.chan.present = 1;
      vif.cfg.blind = 1'b1;
      wait_locked(40 * symbol_cycles(), waited);
      check(waited >= 0, "relocked in 8K");
      if (waited < 0) print_states();
      check(vif.status.mode == MODE_8K && vif.status.guard == GUARD_1_8, "8K guard 1/8 in use");
      check(vif.status.relocks == relocks + 1, "relock counted");
      check(vif.status.int_offset == INT_OFS_W'(-20), "8K offset found");
      // The stub's presync never sees its own correction, so the acquisition
      // loop may leave a carrier of its own in the NCO
      check(w.residual_offset() >= -1 && w.residual_offset() <= 1, $sformatf(
            "NCO holds the 8K offset, residual %0d", w.residual_offset()));
      w.chan.mode = MODE_2K;
      w.chan.guard = GUARD_1_32;
      w.chan.int_offset = 37;
      vif.cfg.blind = 1'b0;
    endtask

    task automatic test_starvation_gap();
      longint waited;
      longint stopped;
      $display("test: starvation and gap");
      restart_dut();
      w.chan.present = 1;
      vif.enable = 1'b1;
      wait_locked(40 * symbol_cycles(), waited);
      check(waited >= 0, "locked before starvation");
      w.starve = 1;
      stopped  = w.cycle;
      wait_state(SEQ_SEARCH, 200_000, waited);
      check(waited >= 0, "starvation returns to SEARCH");
      // The last sample came up to one ADC period before the stop
      check(
          w.cycle - stopped <= vif.cfg.starve_timeout * 64 + 10
            && w.cycle - stopped >= vif.cfg.starve_timeout * 64 - CYCLES_PER_ADC,
          $sformatf("starvation after %0d cycles", w.cycle - stopped));
      w.starve = 0;
      wait_locked(40 * symbol_cycles(), waited);
      check(waited >= 0, "relocked after starvation");
      @(negedge vif.clk);
      vif.sample_gap = 1'b1;
      @(negedge vif.clk);
      vif.sample_gap = 1'b0;
      wait_cycles(2);
      check(vif.status.state == SEQ_SEARCH && !vif.status.locked, "gap returns to SEARCH");
    endtask

    // Outputs that must hold their reset values while rst_n is low and for
    // three cycles after it rises
    function automatic void check_reset_outputs(string when);
      check(!vif.status.tps_overflow, {"no TPS overflow strobe ", when});
      check(vif.status.tps_empty && vif.tps_word == '0, {"TPS FIFO empty ", when});
      check(vif.status.state == SEQ_IDLE && !vif.status.locked, {"sequencer idle ", when});
      check(vif.afc_word == '0, $sformatf("tuner word %0d %s", vif.afc_word, when));
      check(!vif.resamp_rate_load && !vif.move_valid, {"no rate load or window move ", when});
      check(vif.deliver_ok == '0, {"no verdict open ", when});
      check(!vif.framer_cmd.run, {"framer stopped ", when});
    endfunction

    task automatic apply_reset(int unsigned cycles);
      @(negedge vif.clk);
      vif.hold_reset = 1'b1;
      vif.enable = 1'b0;
      vif.tps_pop = 1'b0;
      vif.cfg = default_cfg();
      s.flush();
      repeat (cycles) begin
        @(negedge vif.clk);
        check_reset_outputs("during reset");
      end
      vif.hold_reset = 1'b0;
      check_reset_outputs("at the release");
      for (int n = 1; n <= 3; n++) begin
        @(negedge vif.clk);
        check_reset_outputs($sformatf("%0d cycles after the release", n));
      end
    endtask

    // A disabled receiver after a reset moves none of its loop outputs
    task automatic check_quiet(longint cycles);
      logic signed [NCO_W-1:0] nco;
      logic signed [NCO_W-1:0] derot;
      logic [RATE_W-1:0] rate;
      int steps;
      int strobes;
      nco = vif.nco_freq;
      derot = vif.derot_freq;
      rate = vif.resamp_rate;
      steps = 0;
      strobes = 0;
      repeat (cycles) begin
        @(negedge vif.clk);
        if (vif.nco_freq != nco || vif.derot_freq != derot || vif.resamp_rate != rate
            || vif.afc_word != '0) begin
          steps++;
        end
        // A load of the nominal rate word moves nothing
        if ((vif.resamp_rate_load && vif.resamp_rate != 32'h8000_0000) || vif.move_valid
            || vif.status.tps_overflow || vif.deliver_ok != '0
            || vif.status.state != SEQ_IDLE) begin
          if (strobes == 0) begin
            $display("after reset: rate load %0b, move %0b, TPS overflow %0b, verdicts %04h, %s",
                     vif.resamp_rate_load, vif.move_valid, vif.status.tps_overflow,
                     vif.deliver_ok, $sformatf("state %0d", vif.status.state));
          end
          strobes++;
        end
      end
      check(steps == 0, $sformatf("%0d loop output steps while disabled after reset", steps));
      check(strobes == 0, $sformatf("%0d events while disabled after reset", strobes));
      check(rate == 32'h8000_0000, $sformatf("nominal rate %08h after reset", rate));
    endtask

    // Counts tuner word steps until locked, and checks that none comes before
    // the integer offset is known
    task automatic acquire_counting(output int steps, output longint settle_cycles);
      logic signed [NCO_W-1:0] afc;
      longint waited;
      longint settle_start;
      steps = 0;
      settle_cycles = 0;
      settle_start = -1;
      afc = vif.afc_word;
      waited = 0;
      vif.enable = 1'b1;
      while (!vif.status.locked && waited < 60 * symbol_cycles()) begin
        @(negedge vif.clk);
        waited++;
        if (vif.afc_word != afc) begin
          steps++;
          check(!(vif.status.state inside {SEQ_IDLE, SEQ_AGC, SEQ_SEARCH, SEQ_COARSE}), $sformatf(
                "tuner word stepped to %0d in state %0d", vif.afc_word, vif.status.state));
          afc = vif.afc_word;
        end
        if (vif.status.state == SEQ_SETTLE && settle_start < 0) settle_start = w.cycle;
        if (vif.status.state != SEQ_SETTLE && settle_start >= 0 && settle_cycles == 0) begin
          settle_cycles = w.cycle - settle_start;
        end
      end
      check(vif.status.locked, "locked after the reset");
      wait_cycles(4 * symbol_cycles());
      if (vif.afc_word != afc) steps++;
    endtask

    task automatic test_reset_values();
      longint waited;
      int     steps;
      longint settle_cycles;
      $display("test: reset values");
      if (w.cycle == 0) begin
        wait (vif.rst_n === 1'b0);
        wait (vif.rst_n === 1'b1);
        check_reset_outputs("at the start-up release");
        for (int n = 1; n <= 3; n++) begin
          @(negedge vif.clk);
          check_reset_outputs($sformatf("%0d cycles after the start-up release", n));
        end
        vif.cfg = default_cfg();
        check_quiet(2 * symbol_cycles());
      end

      // Reset in tracking, with the tuner carrying the offset and the TPS FIFO overflowing
      restart_dut();
      vif.cfg.afc_tuner = 1'b1;
      vif.cfg.tuner_settle = 16'd4;
      w.chan.present = 1;
      w.chan.int_offset = 64;
      vif.enable = 1'b1;
      wait_locked(60 * symbol_cycles(), waited);
      check(waited >= 0, "locked with the tuner before the reset");
      overflow_pulses = 0;
      wait_cycles(22 * symbol_cycles());
      check(vif.afc_word != '0, "tuner word holds the offset before the reset");
      check(overflow_pulses > 0, "TPS FIFO overflowing before the reset");
      apply_reset(5);
      w.windows.delete();
      check_quiet(2 * symbol_cycles());

      // Without AFC_TUNER the tuner word never leaves 0
      restart_dut();
      acquire_counting(steps, settle_cycles);
      check(steps == 0, $sformatf("%0d tuner word steps without AFC_TUNER", steps));
      foreach (w.states[i]) begin
        check(w.states[i] != SEQ_SETTLE, "no tuner settling without AFC_TUNER");
      end
      check(w.residual_offset() == 0, "NCO carries the offset without AFC_TUNER");

      // With AFC_TUNER the first acquisition after a reset hands over once
      apply_reset(5);
      restart_dut();
      vif.cfg.afc_tuner = 1'b1;
      vif.cfg.tuner_settle = 16'd4;
      acquire_counting(steps, settle_cycles);
      check(steps == 1, $sformatf("%0d tuner word steps in the acquisition after reset", steps));
      check(longint'(vif.afc_word) / nco_per_carrier(MODE_2K) == 64, $sformatf(
            "tuner word %0d holds 64 carriers", vif.afc_word));
      check(settle_cycles >= 4 * 1024, $sformatf("settled for %0d cycles", settle_cycles));
      check(w.residual_offset() == 0, "tuner carries the offset after the reset");
      vif.cfg = default_cfg();
      w.chan.int_offset = 37;
    endtask

    // A relock with AFC_TUNER hands the new offset to the tuner again
    task automatic test_tuner_relock();
      longint waited;
      bit     settled;
      $display("test: tuner handover on relock");
      restart_dut();
      vif.cfg.afc_tuner = 1'b1;
      vif.cfg.tuner_settle = 16'd4;
      w.chan.present = 1;
      w.chan.int_offset = 64;
      vif.enable = 1'b1;
      wait_locked(60 * symbol_cycles(), waited);
      check(waited >= 0, "locked with the tuner");
      wait_cycles(4 * symbol_cycles());
      check(w.residual_offset() == 0, "tuner carries the first offset");

      w.chan.present = 0;
      wait_state(SEQ_SEARCH, 8 * symbol_cycles(), waited);
      check(waited >= 0, "loss detected");
      w.states.delete();
      w.chan.int_offset = -20;
      w.chan.present = 1;
      wait_locked(60 * symbol_cycles(), waited);
      check(waited >= 0, "relocked with the tuner");
      settled = 0;
      foreach (w.states[i]) begin
        if (w.states[i] == SEQ_SETTLE) settled = 1;
      end
      check(settled, "tuner settling in the reacquisition");
      wait_cycles(4 * symbol_cycles());
      // The stub's presync never sees its own correction, so the acquisition
      // loop may leave a carrier of its own in the NCO, as in loss_relock
      check(w.residual_offset() >= -1 && w.residual_offset() <= 1, $sformatf(
            "residual %0d after the relock", w.residual_offset()));
      check(longint'(vif.nco_freq) < 2 * nco_per_carrier(MODE_2K)
              && longint'(vif.nco_freq) > -2 * nco_per_carrier(MODE_2K), $sformatf(
            "NCO %0d holds only the residual after the relock", vif.nco_freq));
      vif.cfg = default_cfg();
      w.chan.int_offset = 37;
    endtask

    task automatic test_tps_fifo();
      longint                       waited;
      int                           pushed;
      int                           pops;
      bit                           expected_bit;
      logic        [APB_DATA_W-1:0] word;
      int unsigned                  first_count;
      $display("test: TPS FIFO");
      restart_dut();
      w.chan.present = 1;
      vif.enable = 1'b1;
      wait_locked(40 * symbol_cycles(), waited);
      // Let the handover pass, drain, then let 20 symbols arrive without reading
      wait_cycles(4 * symbol_cycles());
      while (vif.tps_word[31]) begin
        vif.tps_pop = 1'b1;
        @(negedge vif.clk);
        vif.tps_pop = 1'b0;
        #1;
      end
      overflow_pulses = 0;
      tps_cells = 0;
      wait_cycles(20 * symbol_cycles());
      check(vif.status.state == SEQ_TRACK, "tracking through the TPS test");
      check(tps_cells >= 19 && overflow_pulses == tps_cells - 16, $sformatf(
            "%0d overflow pulses for %0d bits", overflow_pulses, tps_cells));
      pops = 0;
      first_count = vif.tps_word[8:1];
      while (vif.tps_word[31]) begin
        word = vif.tps_word;
        expected_bit = ((int'(word[8:1]) % 3) == 0);
        check(word[0] == expected_bit, $sformatf("TPS bit of symbol %0d", word[8:1]));
        check(word[8:1] == 8'(first_count + pops), $sformatf(
              "oldest bits kept, in order: %0d after %0d", word[8:1], first_count));
        vif.tps_pop = 1'b1;
        @(negedge vif.clk);
        vif.tps_pop = 1'b0;
        #1;
        pops++;
        if (pops > 20) break;
      end
      check(pops == 16, $sformatf("%0d TPS entries held", pops));
      check(vif.status.tps_empty && vif.tps_word == '0, "TPS FIFO empty after reading");
    endtask

    task automatic test_resync();
      longint waited;
      int     flushes;
      $display("test: resync after commit");
      restart_dut();
      w.chan.present = 1;
      vif.enable = 1'b1;
      wait_locked(40 * symbol_cycles(), waited);
      check(waited >= 0, "locked before the commit");
      // A field that does not touch the sample stream: no resync
      @(negedge vif.clk);
      vif.cfg.constel = CONST_QAM16;
      vif.cfg.fi_set  = 2'd1;
      wait_cycles(2 * symbol_cycles());
      check(vif.status.locked && vif.status.state == SEQ_TRACK, "no resync for a demap change");
      // Notch enable alters the sample stream
      flush_pulses = 0;
      @(negedge vif.clk);
      vif.cfg.notch_enable = 1'b1;
      wait_cycles(3);
      check(vif.status.state == SEQ_SEARCH && !vif.status.locked && !vif.framer_cmd.run,
            "notch enable commit resyncs from search");
      check(flush_pulses == 1, "chest flushed on resync");
      wait_locked(40 * symbol_cycles(), waited);
      check(waited >= 0, "relocked after resync");
      // Mode change while searching restarts the search in the new mode
      w.chan.present = 0;
      wait_state(SEQ_SEARCH, 10 * symbol_cycles(), waited);
      @(negedge vif.clk);
      vif.cfg.mode = MODE_8K;
      vif.cfg.guard = GUARD_1_8;
      w.chan.mode = MODE_8K;
      w.chan.guard = GUARD_1_8;
      w.chan.present = 1;
      wait_locked(40 * symbol_cycles(), waited);
      check(waited >= 0, "locks after a mode commit made during search");
      check(vif.status.mode == MODE_8K, "8K after the commit");
      w.chan.mode = MODE_2K;
      w.chan.guard = GUARD_1_32;
      vif.cfg = default_cfg();
    endtask

    task automatic test_tuner_settle();
      longint waited;
      longint settle_start;
      int     step;
      int     first_after;
      $display("test: tuner AFC settling");
      restart_dut();
      vif.cfg = default_cfg();
      vif.cfg.afc_tuner = 1'b1;
      vif.cfg.tuner_settle = 16'd4;
      w.chan.tuner_delay = 3000;
      w.chan.present = 1;
      w.chan.int_offset = 64;
      vif.enable = 1'b1;
      wait_state(SEQ_SETTLE, 40 * symbol_cycles(), waited);
      check(waited >= 0, "tuner handover enters SETTLE");
      check(!vif.status.locked, "tuner handover before lock");
      settle_start = w.cycle;
      step = int'(vif.afc_word);
      wait_cycles(20);
      step = int'(vif.afc_word);
      check(longint'(step) / nco_per_carrier(MODE_2K) == 64, $sformatf(
            "tuner word step %0d holds 64 carriers", step));
      check(longint'(vif.nco_freq) < nco_per_carrier(MODE_2K) / 8
              && longint'(vif.nco_freq) > -nco_per_carrier(MODE_2K) / 8, $sformatf(
            "NCO %0d holds only the residual after the tuner handover", vif.nco_freq));
      wait_state(SEQ_FILL, 4 * 4096 + 100, waited);
      check(waited >= 0 && w.cycle - settle_start >= 4 * 1024, $sformatf(
            "settled for %0d cycles before the fill", w.cycle - settle_start));
      wait_locked(8 * symbol_cycles(), waited);
      check(waited >= 0, "locked after the tuner settled");
      wait_cycles(6 * symbol_cycles());
      // No window framed between the step and the restart is delivered
      first_after = -1;
      foreach (w.windows[i]) begin
        if (w.windows[i].start_cycle > settle_start && w.windows[i].restart) begin
          first_after = i;
          break;
        end
      end
      check(first_after > 0, "pilot store restarted after settling");
      foreach (w.windows[i]) begin
        if (w.windows[i].start_cycle > settle_start && (first_after < 0 || i < first_after)) begin
          check(!w.windows[i].deliver && w.windows[i].transient, $sformatf(
                "window %0d during settling discarded", i));
        end
      end
      check(w.residual_offset() == 0, "tuner carries the offset");
      check(w.delivered.size() > 0, "symbols delivered after the tuner settled");
      if (first_after > 0) begin
        foreach (w.delivered[i]) begin
          check(w.delivered[i] >= w.windows[first_after].count, $sformatf(
                "symbol %0d delivered before the fill after the tuner step", w.delivered[i]));
        end
      end
      vif.cfg = default_cfg();
      w.chan.int_offset = 37;
    endtask

    task automatic test_window_moves();
      longint waited;
      int     total;
      int     moves;
      int     target;
      bit     counting;
      $display("test: window moves");
      restart_dut();
      w.chan.present = 1;
      vif.enable = 1'b1;
      wait_locked(40 * symbol_cycles(), waited);
      check(waited >= 0, "locked before the moves");
      wait_cycles(3 * symbol_cycles());
      total    = 0;
      moves    = 0;
      target   = 40;
      counting = 1;
      // Ctrl steps the whole distance to the latest target, bounded to one
      // guard, in the cycle after the next boundary strobe
      fork
        while (counting) begin
          @(negedge vif.clk);
          #1;
          if (vif.move_valid) begin
            moves++;
            total += int'(vif.move_samples);
            check(vif.move_samples != 0
                  && int'(vif.move_samples) < int'(guard_len(w.chan.mode, w.chan.guard))
                  && int'(vif.move_samples) > -int'(guard_len(w.chan.mode, w.chan.guard)),
                  "step bounded to one guard");
          end
        end
      join_none
      // One chest result per symbol with an absolute target
      for (int n = 0; n < 8; n++) begin
        @(negedge vif.clk);
        vif.chest_result.valid  = 1'b1;
        vif.chest_result.target = WIN_OFS_W'(target);
        @(negedge vif.clk);
        vif.chest_result.valid = 1'b0;
        wait_cycles(symbol_cycles());
        if (n == 3) target = -5;
      end
      counting = 0;
      @(negedge vif.clk);
      check(total == -5, $sformatf("window moved %0d samples in total", total));
      check(moves == 2, $sformatf("%0d moves", moves));
      check(vif.status.locked, "lock held through the moves");
      // Positive CPE drives the derotator up once tracking updates run
      wait_cycles(4 * symbol_cycles());
      check(vif.derot_freq > 0, $sformatf("derotator %0d follows the CPE", vif.derot_freq));
    endtask

    // Locked on symbols that pass the pilot test, none of them delivered:
    // first every verdict is refused (each CPE jumped), then every window is
    // vetoed by a target far from it. Each time the lock must end 16 periods
    // after the last delivered symbol and the search start again.
    task automatic test_quiet_lock();
      localparam int unsigned QUIET_SYMBOLS = 16;
      longint waited;
      longint last_delivery;
      real    quiet;
      int     delivered_before;
      int     relocks;
      string  refusal;
      $display("test: lock without delivery");
      restart_dut();
      w.chan.present = 1;
      vif.enable = 1'b1;
      vetoing = 0;
      feeding = 1;

      // Chest targets 500 samples from every window, paths within the guard
      fork
        while (feeding) begin
          wait_cycles(symbol_cycles());
          if (vetoing) begin
            vif.chest_result.valid  = 1'b1;
            vif.chest_result.target = WIN_OFS_W'(500);
            vif.chest_result.spread = '0;
            @(negedge vif.clk);
            vif.chest_result.valid = 1'b0;
          end
        end
      join_none

      for (int variant = 0; variant < 2; variant++) begin
        wait_locked(40 * symbol_cycles(), waited);
        check(waited >= 0, $sformatf("locked before refusal %0d", variant));
        if (waited < 0) print_states();
        wait_cycles(6 * symbol_cycles());
        delivered_before = w.delivered.size();
        check(delivered_before > 0, "symbols delivered before the refusals");
        relocks = vif.status.relocks;
        if (variant == 0) begin
          w.chan.jump_all = 1;
          refusal = "refusing every verdict";
        end else begin
          vetoing = 1;
          refusal = "vetoing every window";
        end

        wait_state(SEQ_SEARCH, longint'(QUIET_SYMBOLS + 8) * symbol_cycles(), waited);
        check(waited >= 0, {refusal, " ends the lock"});
        if (waited < 0) print_states();
        last_delivery = w.delivered_cycles[$];
        quiet = real'(w.cycle - last_delivery) / real'(symbol_cycles());
        $display("quiet lock: search %.4f periods after the last delivered symbol", quiet);
        check(waited >= 0 && quiet >= real'(QUIET_SYMBOLS)
              && w.cycle - last_delivery <= QUIET_SYMBOLS * symbol_cycles() + 16, $sformatf(
              "search %.4f periods after the last delivered symbol", quiet));
        check(!vif.status.locked, "lock dropped");

        w.chan.jump_all = 0;
        vetoing = 0;
        wait_locked(40 * symbol_cycles(), waited);
        check(waited >= 0 && vif.status.relocks == relocks + 1, "relocked after the loss");
        delivered_before = w.delivered.size();
        wait_cycles(6 * symbol_cycles());
        check(w.delivered.size() > delivered_before, "delivery resumed");
      end
      feeding = 0;
      wait_cycles(symbol_cycles() + 2);
    endtask

    // A fill that starts next to a window without signal. The first result
    // of the fill, or the second, pairs with that window, and the symbols
    // within three of it must be refused. Delivery starts with the first
    // symbol beyond that span, four after the fill start when the window
    // before the fill was empty and five when the fill starts on it.
    task automatic test_fill_after_quiet();
      longint waited;
      int     fill;
      int     quiet;
      for (int variant = 0; variant < 2; variant++) begin
        $display("test: fill %0s a window without signal", variant == 0 ? "after" : "on");
        restart_dut();
        w.chan.present = 1;
        w.chan.quiet_before_fill = (variant == 0);
        w.chan.quiet_fill_start = (variant == 1);
        vif.enable = 1'b1;
        wait_locked(40 * symbol_cycles(), waited);
        check(waited >= 0, "locked");
        wait_cycles(12 * symbol_cycles());
        fill = -1;
        foreach (w.windows[i]) begin
          if (w.windows[i].restart && fill < 0) fill = w.windows[i].count;
        end
        quiet = -1;
        foreach (w.quiet_counts[c]) quiet = c;
        check(fill >= 0 && quiet == fill - 1 + variant, $sformatf(
              "window %0d without signal, fill from %0d", quiet, fill));
        foreach (w.delivered[i]) begin
          check(w.delivered[i] > quiet + 3 || w.delivered[i] + 3 < quiet, $sformatf(
                "symbol %0d delivered within three of window %0d without signal", w.delivered[i],
                quiet));
        end
        check(w.delivered.size() > 0, "symbols delivered");
        if (w.delivered.size() > 0 && fill >= 0) begin
          check(w.delivered[0] == fill + 4 + variant, $sformatf(
                "first delivered symbol %0d, fill from %0d", w.delivered[0], fill));
        end
        check(vif.status.locked && vif.status.state == SEQ_TRACK, "tracking");
      end
      w.chan.quiet_before_fill = 0;
      w.chan.quiet_fill_start = 0;
    endtask

    task automatic monitor();
      forever begin
        @(negedge vif.clk);
        #1;
        if (vif.status.tps_overflow) overflow_pulses++;
        if (vif.chest_flush) flush_pulses++;
        if (vif.tps_cell.valid && vif.tps_cell.last) tps_cells++;
      end
    endtask

    task automatic run();
      string only;
      fork
        s.run();
        monitor();
      join_none
      if (!$value$plusargs("test=%s", only)) only = "";
      if (only == "" || only == "reset_values") test_reset_values();
      if (only == "" || only == "acquisition") test_acquisition();
      if (only == "" || only == "search_timeout") test_search_timeout();
      if (only == "" || only == "fft_timeout") test_fft_timeout();
      if (only == "" || only == "loss_relock") test_loss_relock();
      if (only == "" || only == "starvation_gap") test_starvation_gap();
      if (only == "" || only == "tps_fifo") test_tps_fifo();
      if (only == "" || only == "resync") test_resync();
      if (only == "" || only == "window_moves") test_window_moves();
      if (only == "" || only == "tuner_settle") test_tuner_settle();
      if (only == "" || only == "preload_fallback") test_preload_fallback();
      if (only == "" || only == "preload_gain") test_preload_gain();
      if (only == "" || only == "entry_rule") test_entry_rule();
      if (only == "" || only == "steep_chain") test_steep_chain();
      if (only == "" || only == "tuner_relock") test_tuner_relock();
      if (only == "" || only == "lock_one") test_lock_one();
      if (only == "" || only == "dead_branch") test_dead_branch();
      if (only == "" || only == "quiet_lock") test_quiet_lock();
      if (only == "" || only == "fill_after_quiet") test_fill_after_quiet();
    endtask
  endclass
endpackage

module tb_ctrl;
  import scv_pkg::*;
  import tb_ctrl_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 80_000_000;

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  scv_tb_harness #(
      .RESET_CYCLES    (5),
      .WATCHDOG_DEFAULT(WATCHDOG_CYCLES)
  ) u_harness (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  assign vif.rst_n = rst_n && !vif.hold_reset;

  ctrl_if vif (.clk(clk));

  scv_ctrl dut (
      .clk             (clk),
      .rst_n           (vif.rst_n),
      .cfg             (vif.cfg),
      .enable          (vif.enable),
      .resync          (1'b0),
      .sample_valid    (vif.sample_valid),
      .sample_gap      (vif.sample_gap),
      .presync_cmd     (vif.presync_cmd),
      .presync_valid   (vif.presync_valid),
      .presync_result  (vif.presync_result),
      .framer_cmd      (vif.framer_cmd),
      .move_valid      (vif.move_valid),
      .move_samples    (vif.move_samples),
      .boundary        (vif.boundary),
      .boundary_tag    (vif.boundary_tag),
      .overrun         (1'b0),
      .gap_drop        (1'b0),
      .postsync_result (vif.postsync_result),
      .tps_cell        (vif.tps_cell),
      .timing_drift    (vif.timing_drift),
      .int_search      (vif.int_search),
      .int_wide        (vif.int_wide),
      .chest_result    (vif.chest_result),
      .chest_flush     (vif.chest_flush),
      .nco_freq        (vif.nco_freq),
      .resamp_rate     (vif.resamp_rate),
      .resamp_rate_load(vif.resamp_rate_load),
      .derot_freq      (vif.derot_freq),
      .afc_word        (vif.afc_word),
      .deliver_ok      (vif.deliver_ok),
      .verdict_read    (vif.verdict_read),
      .verdict_count   (vif.verdict_count),
      .tps_pop         (vif.tps_pop),
      .tps_word        (vif.tps_word),
      .status          (vif.status)
  );

  ctrl_test test;

  initial begin
    vif.enable = 1'b0;
    vif.cfg = '0;
    vif.sample_valid = 1'b0;
    vif.sample_gap = 1'b0;
    vif.presync_valid = 1'b0;
    vif.presync_result = '0;
    vif.boundary = 1'b0;
    vif.boundary_tag = '0;
    vif.postsync_result = '0;
    vif.tps_cell = '0;
    vif.chest_result = '0;
    vif.tps_pop = 1'b0;
    vif.verdict_read = 1'b0;
    vif.verdict_count = '0;
    wait (rst_n === 1'b1);
    test = new(vif);
    test.run();
    $display("ctrl: %0d checks, %0d failures, %0d cycles", test.checks, test.errors, cycle);
    if (test.errors != 0) $fatal(1, "ctrl: FAILED");
    $display("ctrl: PASSED");
    $finish;
  end
endmodule
