// Acquisition and tracking sequencer
//
// We walk from AGC settling through guard search, coarse frequency, the first
// FFT windows and the integer-offset search to tracking, drive the framer
// command and the loop filters, and watch the pilot and guard correlations for
// lock and loss. Every waiting state has its own timeout, and an excursion
// watchdog returns the sequencer to SEARCH when acquisition outlasts four 8K
// symbols at guard 1/4, so the bound holds from any state.
module scv_ctrl
  import scv_pkg::*;
#(
    // Divides every cycle timeout by 2^TIMEOUT_SHIFT, for proofs only
    parameter int unsigned TIMEOUT_SHIFT = 0
) (
    input logic     clk,
    // rst_n also feeds the assertions' disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only the fields that matter to acquisition are read
    /* verilator lint_off UNUSEDSIGNAL */
    input scv_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     enable,
    input logic     resync,
    input logic     sample_valid,
    input logic     sample_gap,

    output scv_presync_cmd_t    presync_cmd,
    input  logic                presync_valid,
    // Timing comes from chest and postsync, so plateau_edge and metric are unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  scv_presync_result_t presync_result,
    /* verilator lint_on UNUSEDSIGNAL */

    output scv_framer_cmd_t                      framer_cmd,
    output logic                                 move_valid,
    output logic signed          [WIN_OFS_W-1:0] move_samples,
    input  logic                                 boundary,
    // The framer's own events reach scv_regs directly
    /* verilator lint_off UNUSEDSIGNAL */
    input  scv_tag_t                             boundary_tag,
    input  logic                                 overrun,
    input  logic                                 gap_drop,
    input  scv_postsync_result_t                 postsync_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  scv_tps_cell_t                        tps_cell,
    output logic signed          [  PHASE_W-1:0] timing_drift,
    output logic                                 int_search,
    output logic                                 int_wide,
    // Only the window target is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  scv_chest_result_t                    chest_result,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                 chest_flush,

    output logic signed [ NCO_W-1:0] nco_freq,
    output logic        [RATE_W-1:0] resamp_rate,
    output logic                     resamp_rate_load,
    output logic signed [ NCO_W-1:0] derot_freq,
    output logic signed [ NCO_W-1:0] afc_word,

    input  logic                              tps_pop,
    output logic             [APB_DATA_W-1:0] tps_word,
    output scv_ctrl_status_t                  status
);

  localparam int unsigned TIMER_W = 28;
  localparam int unsigned GRACE_SYMBOLS = 3;
  localparam int unsigned DELIVERY_SYMBOLS = 4;
  // Smallest slope worth a rate preload, about 30 ppm in 2K and 7 ppm in 8K.
  // Noise alone gives a few hundred LSB at 15 dB, and the loop pulls in less.
  localparam int PRELOAD_MIN = 1024;

  function automatic int unsigned period_samples(scv_mode_e format_mode, scv_guard_e format_guard);
    return (1 << fft_log2(format_mode)) + guard_len(format_mode, format_guard);
  endfunction

  // State
  scv_seq_state_e                 state_q;
  logic           [  TIMER_W-1:0] timer_q;
  logic           [  TIMER_W-1:0] excursion_q;
  logic                           enable_q;
  logic                           boundary_q;

  scv_mode_e                      mode_q;
  scv_guard_e                     guard_q;
  logic                           run_q;
  logic           [    RSI_W-1:0] start_q;
  logic           [          1:0] sp_offset_q;
  logic                           restart_q;
  logic                           deliver_q;
  logic                           hold_out_q;
  logic                           transient_once_q;
  logic signed    [INT_OFS_W-1:0] acq_int_q;
  logic signed    [INT_OFS_W-1:0] shift_int_q;
  logic                           preload_due_q;
  logic           [          1:0] attempt_q;
  logic                           presync_skip_q;

  logic                           locked_q;
  logic                           lost_before_q;
  logic           [         15:0] relocks_q;
  logic           [          7:0] acq_symbols;

  logic                           handover_due_q;
  logic                           handover_wait_q;
  logic                           handover_armed_q;
  logic                           handover_tuner_q;
  logic                           handover_full_q;
  logic                           tuner_done_q;


  logic                           flush_q;

  // Loop requests, registered pulses
  logic                           clear_all_q;
  logic                           clear_acq_q;
  logic                           coarse_req_q;
  logic signed    [  PHASE_W-1:0] coarse_frac_q;
  logic                           freq_req_q;
  logic signed    [  PHASE_W-1:0] freq_frac_q;
  logic                           track_req_q;
  logic signed    [  PHASE_W-1:0] track_cpe_q;
  logic                           time_req_q;
  logic                           time_tracking_q;
  logic signed    [  PHASE_W-1:0] time_slope_q;
  logic                           preload_req_q;
  logic signed    [  PHASE_W-1:0] preload_slope_q;
  logic                           handover_req_q;

  // Limits of the current state
  logic           [  TIMER_W-1:0] state_limit;
  logic           [  TIMER_W-1:0] settle_limit;
  logic           [  TIMER_W-1:0] result_limit;
  logic           [  TIMER_W-1:0] period_now;
  logic           [  TIMER_W-1:0] excursion_limit;
  logic           [  TIMER_W-1:0] agc_limit;

  scv_ctrl_limits #(
      .TIMER_W      (TIMER_W),
      .TIMEOUT_SHIFT(TIMEOUT_SHIFT)
  ) u_limits (
      .state          (state_q),
      .mode           (mode_q),
      .guard          (guard_q),
      .tuner_settle   (cfg.tuner_settle),
      .state_limit    (state_limit),
      .settle_limit   (settle_limit),
      .result_limit   (result_limit),
      .period_now     (period_now),
      .excursion_limit(excursion_limit),
      .agc_limit      (agc_limit)
  );

  // Starvation and resync watch
  logic starving;
  logic resync_change;

  scv_ctrl_watch #(
      .TIMEOUT_SHIFT(TIMEOUT_SHIFT)
  ) u_watch (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .resync       (resync),
      .sample_valid (sample_valid),
      .starving     (starving),
      .resync_change(resync_change)
  );

  // Events
  logic timeout;
  logic excursion_over;
  logic snapshot;
  logic acquiring;
  logic presync_found;
  logic presync_match;
  logic result_valid;

  assign timeout = (timer_q >= state_limit);
  assign excursion_over = (excursion_q >= excursion_limit);
  assign snapshot = boundary_q && run_q;
  assign acquiring = (state_q == SEQ_COARSE) || (state_q == SEQ_FFT_START)
                   || (state_q == SEQ_INT_FREQ) || (state_q == SEQ_FILL)
                   || (state_q == SEQ_RETRY);
  assign presync_found = presync_valid && presync_result.found;
  assign presync_match = presync_found && (presync_result.mode == mode_q)
                       && (presync_result.guard == guard_q);
  assign result_valid = postsync_result.valid;

  // Slope magnitude against the preload threshold
  logic slope_large;
  assign slope_large = (postsync_result.slope >= $signed(
      PHASE_W'(PRELOAD_MIN)
  )) || (postsync_result.slope <= -$signed(
      PHASE_W'(PRELOAD_MIN)
  ));

  // Lock detector outputs
  logic lock_measure;
  logic lock_ready;
  logic lock_loss;
  logic acq_start;

  // Decisions of the waiting states
  logic int_found;
  logic fill_done;
  logic fail_fft;
  logic fail_fill;
  logic track_bad;
  logic lock_now;
  logic retry_go;
  logic search_go;

  always_comb begin
    int_found = (state_q == SEQ_FFT_START) && result_valid && postsync_result.int_valid
              && postsync_result.sp_valid;
    fill_done = (state_q == SEQ_FILL) && snapshot && restart_q;
    fail_fft = (state_q == SEQ_FFT_START) && (timeout || excursion_over) && !int_found;
    fail_fill = (state_q == SEQ_FILL) && (timeout || excursion_over) && !fill_done;
    track_bad = lock_loss;
    lock_now = lock_ready && handover_due_q;
    retry_go  = (fail_fft || fail_fill || (track_bad && !locked_q)) && attempt_q == '0
              && !excursion_over;
    search_go = enable && state_q != SEQ_IDLE && state_q != SEQ_AGC
              && (starving || sample_gap || (resync_change && state_q != SEQ_SEARCH)
                  || ((fail_fft || fail_fill || track_bad) && !retry_go)
                  || (state_q == SEQ_RETRY && excursion_over));
  end

  // Acquisition time restarts on enable and after a loss of lock
  assign acq_start = (state_q == SEQ_IDLE && enable)
                   || (search_go && (locked_q || starving || sample_gap || resync_change));

  // Sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= SEQ_IDLE;
      timer_q          <= '0;
      excursion_q      <= '0;
      enable_q         <= 1'b0;
      boundary_q       <= 1'b0;
      mode_q           <= MODE_2K;
      guard_q          <= GUARD_1_32;
      run_q            <= 1'b0;
      start_q          <= '0;
      sp_offset_q      <= '0;
      restart_q        <= 1'b0;
      deliver_q        <= 1'b0;
      hold_out_q       <= 1'b0;
      transient_once_q <= 1'b0;
      acq_int_q        <= '0;
      shift_int_q      <= '0;
      preload_due_q    <= 1'b0;
      attempt_q        <= '0;
      presync_skip_q   <= 1'b0;
      locked_q         <= 1'b0;
      lost_before_q    <= 1'b0;
      relocks_q        <= '0;
      handover_due_q   <= 1'b0;
      handover_wait_q  <= 1'b0;
      handover_armed_q <= 1'b0;
      handover_tuner_q <= 1'b0;
      handover_full_q  <= 1'b0;
      tuner_done_q     <= 1'b0;
      flush_q          <= 1'b0;
      clear_all_q      <= 1'b0;
      clear_acq_q      <= 1'b0;
      coarse_req_q     <= 1'b0;
      coarse_frac_q    <= '0;
      freq_req_q       <= 1'b0;
      freq_frac_q      <= '0;
      track_req_q      <= 1'b0;
      track_cpe_q      <= '0;
      time_req_q       <= 1'b0;
      time_tracking_q  <= 1'b0;
      time_slope_q     <= '0;
      preload_req_q    <= 1'b0;
      preload_slope_q  <= '0;
      handover_req_q   <= 1'b0;
    end else begin
      enable_q       <= enable;
      boundary_q     <= boundary;
      flush_q        <= 1'b0;
      clear_all_q    <= 1'b0;
      clear_acq_q    <= 1'b0;
      coarse_req_q   <= 1'b0;
      freq_req_q     <= 1'b0;
      track_req_q    <= 1'b0;
      time_req_q     <= 1'b0;
      preload_req_q  <= 1'b0;
      handover_req_q <= 1'b0;

      // Timers
      timer_q        <= (&timer_q) ? timer_q : timer_q + 1'b1;
      if (acquiring) begin
        excursion_q <= (&excursion_q) ? excursion_q : excursion_q + 1'b1;
      end else if (state_q != SEQ_SETTLE) begin
        excursion_q <= '0;
      end

      // Framer flags that apply to exactly one window
      if (snapshot) begin
        restart_q        <= 1'b0;
        transient_once_q <= 1'b0;
      end

      // Acquisition frequency loop on the guard correlation
      if (presync_match && !locked_q && (acquiring || state_q == SEQ_TRACK)) begin
        if (presync_skip_q) begin
          presync_skip_q <= 1'b0;
        end else begin
          freq_req_q  <= 1'b1;
          freq_frac_q <= presync_result.frac_freq;
        end
      end

      // Rate preload deferred from the integer search
      if (preload_due_q && result_valid && postsync_result.slope_valid
          && (state_q == SEQ_FILL || state_q == SEQ_TRACK)) begin
        preload_due_q   <= 1'b0;
        preload_req_q   <= slope_large;
        preload_slope_q <= postsync_result.slope;
      end

      // Loop updates from each judged symbol
      if (lock_measure) begin
        time_req_q      <= 1'b1;
        time_tracking_q <= locked_q;
        time_slope_q    <= postsync_result.slope;
        // Frequency tracking on the mean CPE of the branches
        if (locked_q && !handover_wait_q && !handover_armed_q) begin
          track_req_q <= 1'b1;
          track_cpe_q <= PHASE_W'((32'(signed'(postsync_result.cpe[0]))
                                   + 32'(signed'(postsync_result.cpe[NUM_BRANCHES-1]))) >>> 1);
        end
      end

      // Handover at the window boundaries after lock
      // The integer offset is already in the NCO, so the digital handover only
      // moves the integrator into the base word and no window sees a step. A
      // tuner step waits for a window's strobe, flags that window to stay out
      // of the pilot store and holds delivery back until the re-measure.
      if (handover_wait_q && snapshot) begin
        handover_wait_q  <= 1'b0;
        handover_armed_q <= 1'b1;
        transient_once_q <= handover_tuner_q;
        if (handover_tuner_q) begin
          deliver_q  <= 1'b0;
          hold_out_q <= 1'b1;
        end
      end else if (handover_armed_q && boundary && run_q) begin
        handover_armed_q <= 1'b0;
        handover_req_q   <= 1'b1;
        if (handover_tuner_q) begin
          tuner_done_q <= 1'b1;
          state_q      <= SEQ_SETTLE;
          timer_q      <= '0;
        end
      end

      // State transitions
      case (state_q)
        SEQ_IDLE: begin
          if (enable) begin
            state_q <= SEQ_AGC;
            timer_q <= '0;
          end
        end

        SEQ_AGC: begin
          if (timeout) begin
            state_q <= SEQ_SEARCH;
            timer_q <= '0;
            mode_q  <= cfg.mode;
            guard_q <= cfg.guard;
          end
        end

        SEQ_SEARCH: begin
          if (resync_change) begin
            state_q <= SEQ_AGC;
            timer_q <= '0;
          end else if (presync_found) begin
            state_q <= SEQ_COARSE;
            timer_q <= '0;
            mode_q <= presync_result.mode;
            guard_q <= presync_result.guard;
            // Presync confirms a peak about half a period after it, so the
            // next window start has passed and we take the one after
            start_q <= presync_result.start + (RSI_W'(period_samples(
                presync_result.mode, presync_result.guard
            )) << 1);
            coarse_req_q <= 1'b1;
            coarse_frac_q <= presync_result.frac_freq;
            presync_skip_q <= 1'b1;
          end else if (timeout) begin
            state_q   <= SEQ_AGC;
            timer_q   <= '0;
            attempt_q <= (attempt_q == 2'd3) ? attempt_q : attempt_q + 1'b1;
          end
        end

        SEQ_COARSE: begin
          state_q     <= SEQ_FFT_START;
          timer_q     <= '0;
          run_q       <= 1'b1;
          sp_offset_q <= '0;
          restart_q   <= 1'b0;
          deliver_q   <= 1'b0;
          hold_out_q  <= 1'b1;
        end

        SEQ_FFT_START: begin
          if (int_found) begin
            state_q   <= SEQ_INT_FREQ;
            timer_q   <= '0;
            acq_int_q <= postsync_result.int_offset;
            // The integer offset goes into the NCO at once. Its step lands in
            // the window being collected, which is held out anyway, so the
            // pilot-store fill starts on clean samples.
            if (postsync_result.int_offset != '0) begin
              handover_req_q   <= 1'b1;
              handover_full_q  <= 1'b0;
              handover_tuner_q <= 1'b0;
              shift_int_q      <= postsync_result.int_offset;
            end
            sp_offset_q     <= postsync_result.sp_phase - postsync_result.count[1:0];
            // A slope across a change of offset is not valid, so the preload
            // then waits for the first symbol pair read at the new offset
            preload_req_q   <= !locked_q && postsync_result.slope_valid && slope_large;
            preload_due_q   <= !locked_q && !postsync_result.slope_valid;
            preload_slope_q <= postsync_result.slope;
          end
        end

        SEQ_INT_FREQ: begin
          state_q        <= SEQ_FILL;
          timer_q        <= '0;
          restart_q      <= 1'b1;
          deliver_q      <= 1'b1;
          hold_out_q     <= 1'b0;
          handover_due_q <= 1'b1;
        end

        SEQ_FILL: begin
          if (fill_done) begin
            state_q <= SEQ_TRACK;
            timer_q <= '0;
          end
        end

        SEQ_TRACK: begin
          if (lock_now) begin
            shift_int_q      <= '0;
            handover_due_q   <= 1'b0;
            handover_wait_q  <= 1'b1;
            handover_tuner_q <= cfg.afc_tuner && !tuner_done_q;
            handover_full_q  <= !locked_q;
            if (!locked_q) begin
              locked_q  <= 1'b1;
              attempt_q <= '0;
              if (lost_before_q) begin
                relocks_q <= relocks_q + 1'b1;
              end
            end
          end
        end

        SEQ_SETTLE: begin
          if (timeout) begin
            state_q <= SEQ_FFT_START;
            timer_q <= '0;
          end
        end

        SEQ_RETRY: begin
          if (timeout) begin
            state_q <= SEQ_FFT_START;
            timer_q <= '0;
          end
        end

        default: begin
          state_q <= SEQ_IDLE;
          timer_q <= '0;
        end
      endcase

      // Widened retry of the integer search with the framer still running
      if (retry_go) begin
        state_q          <= SEQ_RETRY;
        timer_q          <= '0;
        attempt_q        <= attempt_q + 1'b1;
        restart_q        <= 1'b0;
        deliver_q        <= 1'b0;
        hold_out_q       <= 1'b1;
        handover_due_q   <= 1'b0;
        handover_wait_q  <= 1'b0;
        handover_armed_q <= 1'b0;
        flush_q          <= 1'b1;
      end

      // Back to search: loss, starvation, gap, resync, failed acquisition, watchdog
      if (search_go) begin
        state_q          <= SEQ_SEARCH;
        timer_q          <= '0;
        mode_q           <= cfg.mode;
        guard_q          <= cfg.guard;
        run_q            <= 1'b0;
        sp_offset_q      <= '0;
        restart_q        <= 1'b0;
        deliver_q        <= 1'b0;
        hold_out_q       <= 1'b0;
        transient_once_q <= 1'b0;
        handover_due_q   <= 1'b0;
        handover_wait_q  <= 1'b0;
        handover_armed_q <= 1'b0;
        tuner_done_q     <= 1'b0;
        flush_q          <= 1'b1;
        clear_acq_q      <= 1'b1;
        freq_req_q       <= 1'b0;
        time_req_q       <= 1'b0;
        track_req_q      <= 1'b0;
        preload_req_q    <= 1'b0;
        preload_due_q    <= 1'b0;
        coarse_req_q     <= 1'b0;
        handover_req_q   <= 1'b0;
        if (locked_q) begin
          locked_q      <= 1'b0;
          lost_before_q <= 1'b1;
        end
        if (resync_change || starving || sample_gap || locked_q) begin
          attempt_q <= '0;
        end else begin
          attempt_q <= (attempt_q == 2'd3) ? attempt_q : attempt_q + 1'b1;
        end
      end

      // Disable
      if (!enable) begin
        state_q          <= SEQ_IDLE;
        timer_q          <= '0;
        run_q            <= 1'b0;
        sp_offset_q      <= '0;
        restart_q        <= 1'b0;
        deliver_q        <= 1'b0;
        hold_out_q       <= 1'b0;
        transient_once_q <= 1'b0;
        locked_q         <= 1'b0;
        lost_before_q    <= 1'b0;
        attempt_q        <= '0;
        handover_due_q   <= 1'b0;
        handover_wait_q  <= 1'b0;
        handover_armed_q <= 1'b0;
        tuner_done_q     <= 1'b0;
        freq_req_q       <= 1'b0;
        time_req_q       <= 1'b0;
        track_req_q      <= 1'b0;
        preload_req_q    <= 1'b0;
        preload_due_q    <= 1'b0;
        coarse_req_q     <= 1'b0;
        handover_req_q   <= 1'b0;
        if (enable_q) begin
          flush_q     <= 1'b1;
          clear_all_q <= 1'b1;
        end
      end
    end
  end

  // Lock and loss detection
  scv_ctrl_lock #(
      .TIMER_W      (TIMER_W),
      .GRACE_SYMBOLS(GRACE_SYMBOLS)
  ) u_lock (
      .clk          (clk),
      .rst_n        (rst_n),
      .track        (state_q == SEQ_TRACK),
      .start        (fill_done),
      .grace_load   (handover_wait_q && snapshot),
      .lock_symbols (cfg.lock_symbols),
      .loss_symbols (cfg.loss_symbols),
      .result_limit (result_limit),
      .presync_match(presync_match),
      .result       (postsync_result),
      .measure      (lock_measure),
      .lock_ready   (lock_ready),
      .loss         (lock_loss)
  );

  // Acquisition time
  scv_ctrl_acq_count #(
      .TIMER_W         (TIMER_W),
      .DELIVERY_SYMBOLS(DELIVERY_SYMBOLS)
  ) u_acq_count (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (acq_start),
      .finish (fill_done),
      .stop   (!enable),
      .period (period_now),
      .symbols(acq_symbols)
  );

  // Loop filters
  scv_ctrl_loops u_loops (
      .clk             (clk),
      .rst_n           (rst_n),
      .mode            (mode_q),
      .guard           (guard_q),
      .afc_kp          (cfg.afc_kp),
      .afc_ki          (cfg.afc_ki),
      .tim_kp          (cfg.tim_kp),
      .tim_ki          (cfg.tim_ki),
      .clear_all       (clear_all_q),
      .clear_acq       (clear_acq_q),
      .coarse_req      (coarse_req_q),
      .coarse_frac     (coarse_frac_q),
      .freq_req        (freq_req_q),
      .freq_frac       (freq_frac_q),
      .track_req       (track_req_q),
      .track_cpe       (track_cpe_q),
      .time_req        (time_req_q),
      .time_tracking   (time_tracking_q),
      .time_slope      (time_slope_q),
      .preload_req     (preload_req_q),
      .preload_slope   (preload_slope_q),
      .handover_req    (handover_req_q),
      .handover_tuner  (handover_tuner_q),
      .handover_full   (handover_full_q),
      .handover_int    (shift_int_q),
      .searching       (state_q == SEQ_SEARCH),
      .retry           (attempt_q),
      .result          (postsync_result),
      .settled         (loops_settled),
      .disturbed       (loops_disturbed),
      .nco_freq        (nco_freq),
      .derot_freq      (derot_freq),
      .afc_word        (afc_word),
      .resamp_rate     (resamp_rate),
      .resamp_rate_load(resamp_rate_load),
      .timing_drift    (timing_drift),
      .freq_total      (status.freq),
      .rate_offset     (status.rate_offset)
  );

  // Window placement, restarted with the framer
  scv_ctrl_window u_window (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (state_q == SEQ_COARSE),
      .active      (locked_q && state_q == SEQ_TRACK),
      .chest_result(chest_result),
      .move_valid  (move_valid),
      .move_samples(move_samples)
  );

  // TPS raw bits
  logic tps_empty;
  logic tps_overflow;

  scv_ctrl_tps u_tps (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (state_q == SEQ_TRACK),
      .tps_cell(tps_cell),
      .result  (postsync_result),
      .pop     (tps_pop),
      .word    (tps_word),
      .empty   (tps_empty),
      .overflow(tps_overflow)
  );

  // Outputs
  always_comb begin
    presync_cmd.search         = (state_q == SEQ_SEARCH);
    presync_cmd.blind          = cfg.blind;
    presync_cmd.mode           = cfg.mode;
    presync_cmd.guard          = cfg.guard;
    presync_cmd.wide           = (attempt_q != '0);

    framer_cmd.run             = run_q;
    framer_cmd.mode            = mode_q;
    framer_cmd.guard           = guard_q;
    framer_cmd.start           = start_q;
    framer_cmd.int_offset      = '0;
    framer_cmd.sp_offset       = sp_offset_q;
    framer_cmd.flags           = '0;
    framer_cmd.flags.restart   = restart_q;
    framer_cmd.flags.deliver   = deliver_q;
    framer_cmd.flags.transient = hold_out_q || transient_once_q;

    status.state               = state_q;
    status.locked              = locked_q;
    status.mode                = mode_q;
    status.guard               = guard_q;
    status.int_offset          = acq_int_q;
    status.acq_symbols         = acq_symbols;
    status.attempts            = '0;
    status.relocks             = relocks_q;
    status.tps_empty           = tps_empty;
    status.tps_overflow        = tps_overflow;
  end

  assign int_search = (state_q == SEQ_FFT_START);
  assign int_wide = (attempt_q != '0);
  assign chest_flush = flush_q;

`ifndef SYNTHESIS
  // Return bound: SEARCH or TRACK within the excursion limit plus AGC and tuner settling
  localparam int unsigned RETURN_SLACK = 8;

  logic [TIMER_W-1:0] away_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      away_q <= '0;
    end else if (!enable || state_q == SEQ_IDLE || state_q == SEQ_SEARCH || state_q == SEQ_TRACK) begin
      away_q <= '0;
    end else if (!(&away_q)) begin
      away_q <= away_q + 1'b1;
    end
  end

  a_return_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    away_q <= excursion_limit + agc_limit + settle_limit + TIMER_W'(RETURN_SLACK));

  // Assertions
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(state_q) <= 32'(SEQ_RETRY));

  a_idle_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> state_q == SEQ_IDLE && !run_q);

  a_excursion_bound :
  assert property (@(posedge clk) disable iff (!rst_n) excursion_q <= excursion_limit + 1);

  a_locked_in_track :
  assert property (@(posedge clk) disable iff (!rst_n)
    locked_q |-> state_q inside {SEQ_TRACK, SEQ_SETTLE, SEQ_FFT_START, SEQ_INT_FREQ, SEQ_FILL});

  a_search_stops_framer :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == SEQ_SEARCH |-> !run_q);

  a_restart_one_window :
  assert property (@(posedge clk) disable iff (!rst_n) snapshot && restart_q |=> !restart_q);

  a_deliver_after_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
    framer_cmd.flags.deliver |-> run_q && state_q != SEQ_SEARCH);
`endif

endmodule
