// Acquisition and tracking sequencer
//
// We walk from AGC settling through guard search, coarse frequency, the first
// FFT windows and the integer-offset search to tracking, drive the framer
// command and issue the loop-filter requests. Every waiting state has its own
// timeout, and an excursion watchdog returns the sequencer to SEARCH when
// acquisition outlasts four 8K symbols at guard 1/4, so the bound holds from
// any state.
module scv_ctrl_seq
  import scv_pkg::*;
#(
    parameter int unsigned TIMER_W = 28
) (
    input logic clk,
    // rst_n also feeds the assertions' disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only the fields that matter to acquisition are read
    /* verilator lint_off UNUSEDSIGNAL */
    input scv_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic enable,
    input logic sample_gap,
    input logic starving,
    input logic resync_change,
    input logic [TIMER_W-1:0] state_limit,
    input logic [TIMER_W-1:0] excursion_limit,

    output scv_presync_cmd_t presync_cmd,
    input logic presync_valid,
    // Timing comes from chest and postsync, so the metric is unused
    /* verilator lint_off UNUSEDSIGNAL */
    input scv_presync_result_t presync_result,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic presync_match,

    output scv_framer_cmd_t framer_cmd,
    input logic boundary,
    // Only a few result fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input scv_postsync_result_t postsync_result,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic snapshot,
    output logic straddle,
    output logic straddle_again,
    output logic int_search,
    output logic chest_flush,

    // Lock detector
    input logic lock_measure,
    input logic lock_ready,
    input logic lock_loss,

    // Sequencer state and events
    output scv_seq_state_e state,
    output scv_mode_e mode,
    output scv_guard_e guard,
    output logic locked,
    output logic [1:0] attempt,
    output logic [1:0] attempts,
    output logic [15:0] relocks,
    output logic signed [INT_OFS_W-1:0] int_offset,
    output logic search_go,
    output logic retry_go,
    output logic acq_start,

    // Loop requests, registered pulses
    output logic clear_all,
    output logic clear_acq,
    output logic coarse_req,
    output logic signed [PHASE_W-1:0] coarse_frac,
    output logic freq_req,
    output logic signed [PHASE_W-1:0] freq_frac,
    output logic track_req,
    output logic signed [PHASE_W-1:0] track_cpe,
    output logic time_req,
    output logic time_tracking,
    output logic signed [PHASE_W-1:0] time_slope,
    output logic preload_req,
    output logic signed [PHASE_W-1:0] preload_slope,
    output logic preload_steep,
    output logic handover_req,
    output logic handover_tuner,
    output logic handover_full,
    output logic signed [INT_OFS_W-1:0] handover_int
);

  // Smallest slope worth a rate preload, about 8 ppm in 2K and 2 ppm in 8K.
  // It sits at half the entry bound of 1024, because a slope left just under
  // that bound fails the entry test on the noise of the next symbol, which is
  // a few hundred LSB at 15 dB.
  localparam int PRELOAD_MIN = 512;
  // The second preload only finishes the first, so it takes half that
  localparam int PRELOAD_AGAIN_MIN = 512;
  // Smallest CPE worth a frequency preload, about twice its noise at 15 dB
  localparam int FREQ_MIN = 256;
  // Results after a preload before the next clean symbol pair
  localparam int unsigned PRELOAD_GAP = 2;
  // A slope this large (about 0.6 samples of drift per symbol) is steep. The
  // CPE of a steep pair is off by thousands of LSB, so it never sets the
  // frequency preload. A rate preload from a steep pair restarts the fill,
  // because the pilots stored before it sit out of step with the later ones,
  // and chest's delay profile would average their aliases for several symbols.
  localparam int STEEP_MIN = 8192;

  function automatic int unsigned period_samples(scv_mode_e format_mode, scv_guard_e format_guard);
    return (1 << fft_log2(format_mode)) + guard_len(format_mode, format_guard);
  endfunction

  // One-shot preloads of the fill: the first from the first valid symbol pair,
  // the second from the first pair framed after the first had landed, and a
  // last one when the second came from a steep slope
  typedef enum logic [1:0] {
    PRELOAD_DONE,
    PRELOAD_FIRST,
    PRELOAD_AGAIN,
    PRELOAD_LAST
  } preload_stage_e;

  // State
  logic           [  TIMER_W-1:0] timer_q;
  logic           [  TIMER_W-1:0] excursion_q;
  logic                           enable_q;
  logic                           boundary_q;

  logic                           run_q;
  logic           [    RSI_W-1:0] start_q;
  logic           [          1:0] sp_offset_q;
  logic                           restart_q;
  logic                           deliver_q;
  logic                           hold_out_q;
  preload_stage_e                 preload_stage_q;
  logic           [SYM_CNT_W-1:0] preload_count_q;
  logic                           preload_seen_q;
  logic                           preload_fresh_q;
  logic                           preload_again_q;
  logic                           preload_steep_q;
  logic                           confirm_q;
  logic                           presync_skip_q;
  logic                           presync_stale_q;
  logic           [          1:0] fft_windows_q;
  logic                           locked_q;
  logic                           lost_before_q;
  logic                           loss_search_q;

  logic                           handover_due_q;
  logic                           handover_wait_q;
  logic                           handover_armed_q;
  logic                           tuner_done_q;
  logic                           flush_q;

  // Events
  logic                           timeout;
  logic                           excursion_over;
  logic                           acquiring;
  logic                           presync_found;
  logic                           result_valid;

  assign timeout = (timer_q >= state_limit);
  assign excursion_over = (excursion_q >= excursion_limit);
  assign snapshot = boundary_q && run_q;
  assign acquiring = (state == SEQ_COARSE) || (state == SEQ_FFT_START)
                   || (state == SEQ_INT_FREQ) || (state == SEQ_FILL)
                   || (state == SEQ_RETRY);
  assign presync_found = presync_valid && presync_result.found;
  assign presync_match = presync_found && (presync_result.mode == mode)
                       && (presync_result.guard == guard);
  assign result_valid = postsync_result.valid;

  // Slope magnitude against the preload and restart thresholds
  logic slope_large;
  logic slope_steep;
  assign slope_steep = (postsync_result.slope >= $signed(
      PHASE_W'(STEEP_MIN)
  )) || (postsync_result.slope <= -$signed(
      PHASE_W'(STEEP_MIN)
  ));
  assign slope_large = (postsync_result.slope >= $signed(
      PHASE_W'(PRELOAD_MIN)
  )) || (postsync_result.slope <= -$signed(
      PHASE_W'(PRELOAD_MIN)
  ));
  logic slope_again;
  assign slope_again = (postsync_result.slope >= $signed(
      PHASE_W'(PRELOAD_AGAIN_MIN)
  )) || (postsync_result.slope <= -$signed(
      PHASE_W'(PRELOAD_AGAIN_MIN)
  ));

  // Combined CPE of the branches, and the frequency it stands for in carriers.
  // One turn per symbol is 1/(1 + guard) carrier, taken as 1 - 2^(guard - 5).
  logic signed [PHASE_W-1:0] cpe_combined;
  logic signed [PHASE_W-1:0] cpe_carriers;
  logic                      cpe_large;
  assign cpe_combined = postsync_result.cpe_combined;
  assign cpe_carriers = cpe_combined - (cpe_combined >>> (3'd5 - 3'(guard)));
  assign cpe_large = ((cpe_combined >= $signed(
      PHASE_W'(FREQ_MIN)
  )) || (cpe_combined <= -$signed(
      PHASE_W'(FREQ_MIN)
  ))) && !slope_steep;

  // Turn of a CPE near half a turn. Beyond about N/K samples of drift per
  // symbol (K active carriers) the guard correlation changes sign, so the
  // fraction of the guard search is half a carrier out and the CPE lands near
  // half a turn, where its sign is noise. Presync's fraction has its sign back
  // once the rate is close, so a CPE of a quarter turn or more whose sign
  // disagrees with the latest fraction is taken one turn the other way.
  localparam int CPE_AMBIGUOUS = 16384;
  localparam int GUARD_FRAC_MIN = 8192;

  logic signed [PHASE_W-1:0] guard_frac_q;
  logic                      frac_valid_q;
  logic                      frac_skip_q;
  logic signed [PHASE_W+1:0] cpe_other;
  logic signed [PHASE_W+1:0] other_carriers;
  logic                      cpe_ambiguous;
  logic                      frac_near_zero;
  logic                      other_turn;
  logic signed [PHASE_W-1:0] freq_carriers;

  assign cpe_other = {~cpe_combined[PHASE_W-1], ~cpe_combined[PHASE_W-1], cpe_combined};
  assign other_carriers = cpe_other - (cpe_other >>> (3'd5 - 3'(guard)));
  assign cpe_ambiguous = (cpe_combined >= $signed(
      PHASE_W'(CPE_AMBIGUOUS)
  )) || (cpe_combined <= -$signed(
      PHASE_W'(CPE_AMBIGUOUS)
  ));
  assign frac_near_zero = (guard_frac_q > -$signed(
      PHASE_W'(GUARD_FRAC_MIN)
  )) && (guard_frac_q < $signed(
      PHASE_W'(GUARD_FRAC_MIN)
  ));
  assign other_turn = frac_valid_q && cpe_ambiguous && !frac_near_zero
                    && (guard_frac_q[PHASE_W-1] != cpe_combined[PHASE_W-1])
                    && (other_carriers[PHASE_W+1:PHASE_W-1] == 3'b000
                        || other_carriers[PHASE_W+1:PHASE_W-1] == 3'b111);
  assign freq_carriers = other_turn ? other_carriers[PHASE_W-1:0] : cpe_carriers;

  // A steep pair whose CPE and presync's latest fraction agree on an error of
  // a quarter turn or more takes that fraction as its frequency preload, so
  // the error is gone before the last fill. Both read thousands of LSB off at
  // such slopes, so a smaller or disputed error waits for the last pair. A
  // slope of three eighths of a turn or more comes close to N/K samples of
  // drift per symbol, where the fraction is half a carrier out.
  localparam int GUARD_SLOPE_MAX = 24576;

  logic slope_saturating;
  logic frac_below_min;
  logic guard_preload;
  logic freq_step;
  logic signed [PHASE_W-1:0] freq_value;

  assign slope_saturating = (postsync_result.slope >= $signed(
      PHASE_W'(GUARD_SLOPE_MAX)
  )) || (postsync_result.slope <= -$signed(
      PHASE_W'(GUARD_SLOPE_MAX)
  ));
  assign frac_below_min = (guard_frac_q > -$signed(
      PHASE_W'(FREQ_MIN)
  )) && (guard_frac_q < $signed(
      PHASE_W'(FREQ_MIN)
  ));
  assign guard_preload = slope_steep && !slope_saturating && frac_valid_q && !frac_below_min
                       && cpe_ambiguous && (guard_frac_q[PHASE_W-1] == cpe_combined[PHASE_W-1]);
  assign freq_step = cpe_large || guard_preload;
  assign freq_value = guard_preload ? guard_frac_q : freq_carriers;

  // A frequency preload of a quarter turn or more spoils the pilots of the
  // window it lands in, and chest's delay profile would average their aliases
  // for several symbols, so it restarts the fill like a steep rate preload
  logic freq_restart;
  assign freq_restart = cpe_large && cpe_ambiguous;

  // The confirming pair is read at a carrier shift that the NCO does not hold
  // yet, and such a shift of k carriers turns the pilots by k Ng / N every
  // symbol, which is no frequency error. We take it off modulo one turn.
  logic signed [PHASE_W-1:0] shift_phase;
  logic signed [PHASE_W-1:0] confirm_cpe;
  logic signed [PHASE_W-1:0] confirm_carriers;
  logic                      confirm_large;

  assign shift_phase = PHASE_W'(32'(signed'(int_offset)) <<< (5'd11 + 5'(guard)));
  assign confirm_cpe = cpe_combined - shift_phase;
  assign confirm_carriers = confirm_cpe - (confirm_cpe >>> (3'd5 - 3'(guard)));
  assign confirm_large = ((confirm_cpe >= $signed(
      PHASE_W'(FREQ_MIN)
  )) || (confirm_cpe <= -$signed(
      PHASE_W'(FREQ_MIN)
  ))) && !slope_steep;

  // Loop updates wait until the pair of a result was framed after the last preload
  logic [SYM_CNT_W-1:0] preload_age;
  logic                 loops_free;
  assign preload_age = postsync_result.count - preload_count_q;
  assign loops_free = preload_stage_q == PRELOAD_DONE
                   && (!preload_seen_q || preload_age >= SYM_CNT_W'(PRELOAD_GAP));

  // Decisions of the waiting states
  logic confirmed;
  logic int_confirm;
  logic int_found;
  logic fill_done;
  logic fail_fft;
  logic fail_fill;
  logic track_bad;
  logic steep_pending;
  logic lock_now;

  always_comb begin
    int_found = (state == SEQ_FFT_START) && result_valid && postsync_result.int_valid
              && postsync_result.sp_valid;
    confirmed = result_valid && postsync_result.int_valid && postsync_result.slope_valid
              && (postsync_result.int_offset == int_offset) && !locked_q;
    int_confirm = !locked_q && mode == MODE_2K && !(postsync_result.slope_valid && !cfg.afc_tuner);
    fill_done = (state == SEQ_FILL) && snapshot && restart_q;
    fail_fft = (state == SEQ_FFT_START) && (timeout || excursion_over) && !int_found;
    fail_fill = (state == SEQ_FILL) && (timeout || excursion_over) && !fill_done;
    track_bad = lock_loss;
    // No lock is declared on a steep pair or while the last preload after one
    // is due. The symbols before that preload cannot pass the entry test, so
    // a lock declared on them would leave nothing to deliver for several
    // periods. Each steep preload restarts the fill, and the lock is then
    // judged on the new one.
    steep_pending = preload_stage_q == PRELOAD_LAST
                  || (preload_stage_q != PRELOAD_DONE && postsync_result.slope_valid
                      && (slope_steep || cpe_ambiguous));
    lock_now = lock_ready && handover_due_q && !steep_pending;
    retry_go  = (fail_fft || fail_fill || (track_bad && !locked_q)) && attempt == '0
              && !excursion_over;
    search_go = enable && state != SEQ_IDLE && state != SEQ_AGC
              && (starving || sample_gap || (resync_change && state != SEQ_SEARCH)
                  || ((fail_fft || fail_fill || track_bad) && !retry_go)
                  || (state == SEQ_RETRY && excursion_over));
  end

  // Acquisition time restarts on enable and after a loss of lock
  assign acq_start = (state == SEQ_IDLE && enable)
                   || (search_go && (locked_q || starving || sample_gap || resync_change));

  // Sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state            <= SEQ_IDLE;
      timer_q          <= '0;
      excursion_q      <= '0;
      enable_q         <= 1'b0;
      boundary_q       <= 1'b0;
      mode             <= MODE_2K;
      guard            <= GUARD_1_32;
      run_q            <= 1'b0;
      start_q          <= '0;
      sp_offset_q      <= '0;
      restart_q        <= 1'b0;
      deliver_q        <= 1'b0;
      hold_out_q       <= 1'b0;
      int_offset       <= '0;
      handover_int     <= '0;
      preload_stage_q  <= PRELOAD_DONE;
      preload_count_q  <= '0;
      preload_seen_q   <= 1'b0;
      preload_fresh_q  <= 1'b0;
      preload_again_q  <= 1'b0;
      preload_steep_q  <= 1'b0;
      guard_frac_q     <= '0;
      frac_valid_q     <= 1'b0;
      frac_skip_q      <= 1'b1;
      confirm_q        <= 1'b0;
      attempt          <= '0;
      attempts         <= '0;
      presync_skip_q   <= 1'b0;
      presync_stale_q  <= 1'b0;
      fft_windows_q    <= '0;
      locked_q         <= 1'b0;
      lost_before_q    <= 1'b0;
      loss_search_q    <= 1'b0;
      relocks          <= '0;
      handover_due_q   <= 1'b0;
      handover_wait_q  <= 1'b0;
      handover_armed_q <= 1'b0;
      handover_tuner   <= 1'b0;
      handover_full    <= 1'b0;
      tuner_done_q     <= 1'b0;
      flush_q          <= 1'b0;
      clear_all        <= 1'b0;
      clear_acq        <= 1'b0;
      coarse_req       <= 1'b0;
      coarse_frac      <= '0;
      freq_req         <= 1'b0;
      freq_frac        <= '0;
      track_req        <= 1'b0;
      track_cpe        <= '0;
      time_req         <= 1'b0;
      time_tracking    <= 1'b0;
      time_slope       <= '0;
      preload_req      <= 1'b0;
      preload_slope    <= '0;
      handover_req     <= 1'b0;
    end else begin
      enable_q     <= enable;
      boundary_q   <= boundary;
      flush_q      <= 1'b0;
      clear_all    <= 1'b0;
      clear_acq    <= 1'b0;
      coarse_req   <= 1'b0;
      freq_req     <= 1'b0;
      track_req    <= 1'b0;
      time_req     <= 1'b0;
      preload_req  <= 1'b0;
      handover_req <= 1'b0;

      // Timers
      timer_q      <= (&timer_q) ? timer_q : timer_q + 1'b1;
      if (acquiring) begin
        excursion_q <= (&excursion_q) ? excursion_q : excursion_q + 1'b1;
      end else if (state != SEQ_SETTLE) begin
        excursion_q <= '0;
      end

      // The restart flag applies to exactly one window
      if (snapshot) begin
        restart_q <= 1'b0;
      end

      // Acquisition frequency loop on the guard correlation
      // The loop stops as the third window starts. Presync reports a peak
      // about half a period after it, so any later update would step the NCO
      // inside or after the pair that the first frequency preload is measured
      // on, and the preload would leave that step behind as a residual.
      if (snapshot && fft_windows_q != 2'd2) begin
        fft_windows_q <= fft_windows_q + 1'b1;
      end
      if (presync_match && !locked_q && state == SEQ_FFT_START && fft_windows_q != 2'd2) begin
        if (presync_skip_q) begin
          presync_skip_q <= 1'b0;
        end else begin
          freq_req  <= 1'b1;
          freq_frac <= presync_result.frac_freq;
        end
      end

      // Latest guard fraction since our last step
      // The first report after a step may come from a window before it, so
      // it is skipped.
      if (presync_match) begin
        frac_skip_q  <= 1'b0;
        frac_valid_q <= !frac_skip_q;
        guard_frac_q <= presync_result.frac_freq;
      end
      if (preload_req || coarse_req || freq_req) begin
        frac_skip_q  <= 1'b1;
        frac_valid_q <= 1'b0;
      end

      // Preloads of the fill, rate and frequency together. The first comes
      // from the fill only in 8K or when the confirming search gave none. The
      // second comes from the first pair framed after the first preload had
      // landed, and a last one follows when the second was steep. A later
      // preload takes half the drift unless its pair or the one before was
      // steep. Both pairs then measure the same small rest, and in 2K at 15 dB
      // each pair scatters by about 490 LSB, so the half averages the two
      // instead of trading the first pair's noise for the second's.
      if (lock_measure) begin
        preload_fresh_q <= 1'b0;
      end
      if (lock_measure && postsync_result.slope_valid) begin
        if (preload_stage_q == PRELOAD_FIRST) begin
          preload_fresh_q <= slope_large || freq_step;
          preload_again_q <= 1'b0;
          preload_stage_q <= PRELOAD_AGAIN;
          preload_count_q <= postsync_result.count;
          preload_seen_q  <= 1'b1;
          preload_steep_q <= slope_steep;
          preload_req     <= slope_large;
          preload_slope   <= postsync_result.drift;
          restart_q       <= slope_steep || freq_restart;
          coarse_req      <= freq_step;
          coarse_frac     <= freq_value;
        end else if ((preload_stage_q == PRELOAD_AGAIN || preload_stage_q == PRELOAD_LAST)
                     && preload_age >= SYM_CNT_W'(PRELOAD_GAP)) begin
          preload_stage_q <= (preload_stage_q == PRELOAD_AGAIN && slope_steep) ? PRELOAD_LAST
                                                                                : PRELOAD_DONE;
          preload_count_q <= postsync_result.count;
          preload_fresh_q <= slope_again || freq_step;
          preload_again_q <= !slope_steep;
          restart_q <= slope_steep || freq_restart;
          preload_steep_q <= slope_steep;
          preload_req <= slope_again;
          preload_slope <= (preload_steep_q || slope_steep) ? postsync_result.drift
                                                             : postsync_result.drift >>> 1;
          coarse_req <= freq_step;
          coarse_frac <= freq_value;
        end
      end

      // Loop updates from each judged symbol, once the preloads are done
      // A slope across the integer step or a preload is not a timing error
      if (lock_measure) begin
        time_req      <= postsync_result.slope_valid && loops_free;
        time_tracking <= locked_q;
        time_slope    <= postsync_result.drift;
        // Frequency tracking on the combined CPE of the branches
        if (postsync_result.slope_valid && loops_free && !handover_wait_q && !handover_armed_q) begin
          track_req <= 1'b1;
          track_cpe <= cpe_combined;
        end
      end

      // Handover at a window boundary after lock
      // The integer offset is already in the NCO or the tuner, so the handover
      // only moves the integrator into the base word and no window sees a step.
      if (handover_wait_q && snapshot) begin
        handover_wait_q  <= 1'b0;
        handover_armed_q <= 1'b1;
      end else if (handover_armed_q && boundary && run_q) begin
        handover_armed_q <= 1'b0;
        handover_req <= 1'b1;
      end

      // State transitions
      case (state)
        SEQ_IDLE: begin
          if (enable) begin
            state   <= SEQ_AGC;
            timer_q <= '0;
          end
        end

        SEQ_AGC: begin
          if (timeout) begin
            state <= SEQ_SEARCH;
            timer_q <= '0;
            mode <= cfg.mode;
            guard <= cfg.guard;
          end
        end

        SEQ_SEARCH: begin
          if (resync_change) begin
            state   <= SEQ_AGC;
            timer_q <= '0;
          end else if (presync_found && presync_stale_q) begin
            presync_stale_q <= 1'b0;
          end else if (presync_found) begin
            state <= SEQ_COARSE;
            timer_q <= '0;
            mode <= presync_result.mode;
            guard <= presync_result.guard;
            // Presync confirms a peak about half a period after it, so the
            // next window start has passed and we take the one after. The
            // plateau edge rather than the peak keeps the first window ahead
            // of a later path.
            start_q <= presync_result.plateau_edge + (RSI_W'(period_samples(
                presync_result.mode, presync_result.guard
            )) << 1);
            coarse_req <= 1'b1;
            coarse_frac <= presync_result.frac_freq;
            presync_skip_q <= 1'b1;
            fft_windows_q <= '0;
          end else if (timeout) begin
            // The first search after a loss mostly watches the gap, so its
            // timeout is not a failed attempt
            state           <= SEQ_AGC;
            timer_q         <= '0;
            presync_stale_q <= 1'b0;
            loss_search_q   <= 1'b0;
            if (!loss_search_q) begin
              attempt <= (attempt == 2'd3) ? attempt : attempt + 1'b1;
            end
          end
        end

        SEQ_COARSE: begin
          state       <= SEQ_FFT_START;
          timer_q     <= '0;
          run_q       <= 1'b1;
          sp_offset_q <= '0;
          restart_q   <= 1'b0;
          deliver_q   <= 1'b0;
          hold_out_q  <= 1'b1;
        end

        SEQ_FFT_START: begin
          if (int_found) begin
            state          <= SEQ_INT_FREQ;
            timer_q        <= '0;
            int_offset     <= postsync_result.int_offset;
            sp_offset_q    <= postsync_result.sp_phase - postsync_result.count[1:0];
            preload_seen_q <= 1'b0;
            // A slope across a change of offset is not valid. With an offset
            // of 0 the search pair gives the first preload at once. Otherwise
            // in 2K the next window is searched again at the same NCO, and its
            // pair with this one gives it. In 8K that window would take the
            // acquisition past its bound of four 8K symbols at guard 1/4.
            if (locked_q) begin
              preload_stage_q <= PRELOAD_DONE;
            end else if (postsync_result.slope_valid && !cfg.afc_tuner) begin
              preload_stage_q <= PRELOAD_AGAIN;
              preload_count_q <= postsync_result.count;
              preload_seen_q  <= 1'b1;
              preload_fresh_q <= slope_large || cpe_large;
              preload_again_q <= 1'b0;
              preload_steep_q <= slope_steep;
              preload_req     <= slope_large;
              preload_slope   <= postsync_result.drift;
              coarse_req      <= cpe_large;
              coarse_frac     <= freq_carriers;
            end else begin
              preload_stage_q <= PRELOAD_FIRST;
              confirm_q       <= int_confirm;
            end
            // Without a confirming window the offset goes into the NCO, or
            // with tuner AFC into afc_word, at once
            if (!int_confirm) begin
              if (cfg.afc_tuner && !tuner_done_q) begin
                state          <= SEQ_SETTLE;
                handover_req   <= 1'b1;
                handover_full  <= 1'b1;
                handover_tuner <= 1'b1;
                handover_int   <= postsync_result.int_offset;
                tuner_done_q   <= 1'b1;
              end else if (postsync_result.int_offset != '0) begin
                handover_req   <= 1'b1;
                handover_full  <= 1'b0;
                handover_tuner <= 1'b0;
                handover_int   <= postsync_result.int_offset;
              end
            end
          end
        end

        // The integer offset goes into the NCO once the confirming window has
        // been read, together with the first preload from its pair. Its step
        // lands in the window being collected, which is held out, so the fill
        // starts on clean samples with the rate already loaded. With tuner AFC
        // the whole correction moves into afc_word instead, and the fill waits
        // until the tuner has settled. Without a confirmation the offset of
        // the first search is taken, and the first preload comes from the fill.
        SEQ_INT_FREQ: begin
          if (!confirm_q || result_valid || timeout) begin
            state          <= SEQ_FILL;
            timer_q        <= '0;
            restart_q      <= 1'b1;
            deliver_q      <= 1'b1;
            hold_out_q     <= 1'b0;
            handover_due_q <= 1'b1;
            confirm_q      <= 1'b0;
          end
          if (confirm_q && (result_valid || timeout)) begin
            if (confirmed) begin
              preload_stage_q <= PRELOAD_AGAIN;
              preload_count_q <= postsync_result.count;
              preload_seen_q  <= 1'b1;
              preload_fresh_q <= slope_large || confirm_large;
              preload_again_q <= 1'b0;
              preload_steep_q <= slope_steep;
              preload_req     <= slope_large;
              preload_slope   <= postsync_result.drift;
              coarse_req      <= confirm_large;
              coarse_frac     <= confirm_carriers;
            end
            if (cfg.afc_tuner && !tuner_done_q) begin
              state          <= SEQ_SETTLE;
              restart_q      <= 1'b0;
              deliver_q      <= 1'b0;
              hold_out_q     <= 1'b1;
              handover_due_q <= 1'b0;
              handover_req   <= 1'b1;
              handover_full  <= 1'b1;
              handover_tuner <= 1'b1;
              handover_int   <= int_offset;
              tuner_done_q   <= 1'b1;
            end else if (int_offset != '0) begin
              handover_req   <= 1'b1;
              handover_full  <= 1'b0;
              handover_tuner <= 1'b0;
              handover_int   <= int_offset;
            end
          end
        end

        SEQ_FILL: begin
          if (fill_done) begin
            state   <= SEQ_TRACK;
            timer_q <= '0;
          end
        end

        SEQ_TRACK: begin
          if (lock_now) begin
            handover_int    <= '0;
            handover_due_q  <= 1'b0;
            handover_wait_q <= 1'b1;
            handover_tuner  <= 1'b0;
            handover_full   <= !locked_q;
            if (!locked_q) begin
              locked_q <= 1'b1;
              attempt  <= '0;
              attempts <= attempt;
              if (lost_before_q) begin
                relocks <= relocks + 1'b1;
              end
            end
          end
        end

        // The tuner took the whole integer offset, so the fill starts at once
        SEQ_SETTLE: begin
          if (timeout) begin
            state   <= SEQ_INT_FREQ;
            timer_q <= '0;
          end
        end

        SEQ_RETRY: begin
          if (timeout) begin
            state   <= SEQ_FFT_START;
            timer_q <= '0;
          end
        end

        default: begin
          state   <= SEQ_IDLE;
          timer_q <= '0;
        end
      endcase

      // Widened retry of the integer search with the framer still running
      if (retry_go) begin
        state            <= SEQ_RETRY;
        timer_q          <= '0;
        attempt          <= attempt + 1'b1;
        restart_q        <= 1'b0;
        deliver_q        <= 1'b0;
        hold_out_q       <= 1'b1;
        handover_due_q   <= 1'b0;
        handover_wait_q  <= 1'b0;
        handover_armed_q <= 1'b0;
        confirm_q        <= 1'b0;
        flush_q          <= 1'b1;
      end

      // Back to search: loss, starvation, gap, resync, failed acquisition, watchdog
      if (search_go) begin
        state            <= SEQ_SEARCH;
        timer_q          <= '0;
        mode             <= cfg.mode;
        guard            <= cfg.guard;
        run_q            <= 1'b0;
        sp_offset_q      <= '0;
        restart_q        <= 1'b0;
        deliver_q        <= 1'b0;
        hold_out_q       <= 1'b0;
        handover_due_q   <= 1'b0;
        handover_wait_q  <= 1'b0;
        handover_armed_q <= 1'b0;
        tuner_done_q     <= 1'b0;
        confirm_q        <= 1'b0;
        flush_q          <= 1'b1;
        clear_acq        <= 1'b1;
        // The clear zeroes the NCO word, but presync averages its first two
        // correlation windows after the restart, and the first still holds
        // products of samples taken with the old word. That fraction can be
        // off by half the old correction, so the first peak is skipped.
        presync_stale_q  <= state != SEQ_SEARCH;
        freq_req         <= 1'b0;
        time_req         <= 1'b0;
        track_req        <= 1'b0;
        preload_req      <= 1'b0;
        preload_stage_q  <= PRELOAD_DONE;
        preload_seen_q   <= 1'b0;
        preload_fresh_q  <= 1'b0;
        coarse_req       <= 1'b0;
        handover_req     <= 1'b0;
        if (locked_q) begin
          locked_q      <= 1'b0;
          lost_before_q <= 1'b1;
          loss_search_q <= 1'b1;
        end
        if (resync_change || starving || sample_gap || locked_q) begin
          attempt <= '0;
        end else begin
          attempt <= (attempt == 2'd3) ? attempt : attempt + 1'b1;
        end
      end

      // Disable
      if (!enable) begin
        state            <= SEQ_IDLE;
        timer_q          <= '0;
        run_q            <= 1'b0;
        sp_offset_q      <= '0;
        restart_q        <= 1'b0;
        deliver_q        <= 1'b0;
        hold_out_q       <= 1'b0;
        locked_q         <= 1'b0;
        lost_before_q    <= 1'b0;
        loss_search_q    <= 1'b0;
        attempt          <= '0;
        handover_due_q   <= 1'b0;
        handover_wait_q  <= 1'b0;
        handover_armed_q <= 1'b0;
        tuner_done_q     <= 1'b0;
        confirm_q        <= 1'b0;
        presync_stale_q  <= 1'b0;
        freq_req         <= 1'b0;
        time_req         <= 1'b0;
        track_req        <= 1'b0;
        preload_req      <= 1'b0;
        preload_stage_q  <= PRELOAD_DONE;
        preload_seen_q   <= 1'b0;
        preload_fresh_q  <= 1'b0;
        coarse_req       <= 1'b0;
        handover_req     <= 1'b0;
        if (enable_q) begin
          flush_q   <= 1'b1;
          clear_all <= 1'b1;
        end
      end
    end
  end

  // Outputs
  always_comb begin
    // The correlator fills its line while the AGC settles, because its sign
    // bits do not see the gain steps. Search drops in the first AGC cycle, so
    // every pass through AGC restarts it with the configured hypothesis.
    presync_cmd.search         = (state == SEQ_SEARCH) || (state == SEQ_AGC && timer_q != '0);
    presync_cmd.blind          = cfg.blind;
    presync_cmd.mode           = cfg.mode;
    presync_cmd.guard          = cfg.guard;
    presync_cmd.wide           = (attempt != '0);

    framer_cmd.run             = run_q;
    framer_cmd.mode            = mode;
    framer_cmd.guard           = guard;
    framer_cmd.start           = start_q;
    framer_cmd.int_offset      = '0;
    framer_cmd.sp_offset       = sp_offset_q;
    framer_cmd.flags           = '0;
    framer_cmd.flags.restart   = restart_q;
    framer_cmd.flags.deliver   = deliver_q;
    framer_cmd.flags.transient = hold_out_q;
  end

  assign int_search = (state == SEQ_FFT_START) || (state == SEQ_INT_FREQ && confirm_q);
  assign straddle = preload_fresh_q;
  assign straddle_again = preload_again_q;
  assign preload_steep = preload_steep_q;
  assign locked = locked_q;
  assign chest_flush = flush_q;

`ifndef SYNTHESIS
  // Assertions
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(state) <= 32'(SEQ_RETRY));

  a_idle_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> state == SEQ_IDLE && !run_q);

  a_excursion_bound :
  assert property (@(posedge clk) disable iff (!rst_n) excursion_q <= excursion_limit + 1);

  a_locked_in_track :
  assert property (@(posedge clk) disable iff (!rst_n)
    locked_q |-> state inside {SEQ_TRACK, SEQ_SETTLE, SEQ_FFT_START, SEQ_INT_FREQ, SEQ_FILL});

  a_search_stops_framer :
  assert property (@(posedge clk) disable iff (!rst_n) state == SEQ_SEARCH |-> !run_q);

  a_restart_one_window :
  assert property (@(posedge clk) disable iff (!rst_n) snapshot && restart_q |=> !restart_q);

  a_stale_peak_skipped :
  assert property (@(posedge clk) disable iff (!rst_n)
    state == SEQ_SEARCH && presync_stale_q && enable |=> state != SEQ_COARSE);

  a_deliver_after_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
    framer_cmd.flags.deliver |-> run_q && state != SEQ_SEARCH);
`endif

endmodule
