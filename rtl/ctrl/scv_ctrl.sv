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
  localparam int unsigned STARVE_W = 24;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned GRACE_SYMBOLS = 3;
  localparam int unsigned DELIVERY_SYMBOLS = 4;

  // Cycle counts
  function automatic int unsigned scaled(int unsigned cycles);
    int unsigned value;
    value = cycles >> TIMEOUT_SHIFT;
    return (value == 0) ? 1 : value;
  endfunction

  function automatic int unsigned period_samples(scv_mode_e mode, scv_guard_e guard);
    return (1 << fft_log2(mode)) + guard_len(mode, guard);
  endfunction

  function automatic logic [TIMER_W-1:0] period_cycles(scv_mode_e mode, scv_guard_e guard,
                                                       int unsigned symbols);
    return TIMER_W'(scaled(symbols * period_samples(mode, guard) * CYCLES_PER_SAMPLE));
  endfunction

  // Symbol periods by {mode, guard}, so no multiplier is built
  localparam int unsigned NUM_FORMATS = 8;

  function automatic logic [NUM_FORMATS-1:0][TIMER_W-1:0] period_table(int unsigned symbols);
    logic [NUM_FORMATS-1:0][TIMER_W-1:0] table_value;
    for (int i = 0; i < NUM_FORMATS; i++) begin
      table_value[i] = period_cycles(scv_mode_e'(i >> 2), scv_guard_e'(i & 3), symbols);
    end
    return table_value;
  endfunction

  localparam int unsigned FFT_SYMBOLS = 3;
  localparam int unsigned FILL_SYMBOLS = 2;
  localparam int unsigned RESULT_SYMBOLS = 2;
  localparam logic [NUM_FORMATS-1:0][TIMER_W-1:0] PERIOD_1 = period_table(1);
  localparam logic [NUM_FORMATS-1:0][TIMER_W-1:0] PERIOD_FFT = period_table(FFT_SYMBOLS);
  localparam logic [NUM_FORMATS-1:0][TIMER_W-1:0] PERIOD_FILL = period_table(FILL_SYMBOLS);
  localparam logic [NUM_FORMATS-1:0][TIMER_W-1:0] PERIOD_RESULT = period_table(RESULT_SYMBOLS);

  localparam int unsigned MAX_PERIOD = period_samples(MODE_8K, GUARD_1_4) * CYCLES_PER_SAMPLE;
  localparam int unsigned BOUND_CYCLES = scaled(4 * MAX_PERIOD);
  localparam logic [TIMER_W-1:0] EXCURSION_LIMIT = TIMER_W'((BOUND_CYCLES > 8) ? BOUND_CYCLES - 4 : 4);
  localparam logic [TIMER_W-1:0] SEARCH_LIMIT = TIMER_W'(BOUND_CYCLES);
  localparam int unsigned AGC_CYCLES = ((1 << FFT_LOG2_2K) / 2) * CYCLES_PER_SAMPLE;
  localparam logic [TIMER_W-1:0] AGC_LIMIT = TIMER_W'(scaled(AGC_CYCLES));
  localparam logic [TIMER_W-1:0] RETRY_LIMIT = TIMER_W'(scaled(16));

  // Resync fields of the configuration
  typedef struct packed {
    logic       blind;
    scv_mode_e  mode;
    scv_guard_e guard;
    logic       input_zif;
    logic       afc_tuner;
    logic       iq_enable;
    logic       notch_enable;
    logic       blank_enable;
  } resync_fields_t;

  resync_fields_t resync_fields;

  always_comb begin
    resync_fields.blind        = cfg.blind;
    resync_fields.mode         = cfg.mode;
    resync_fields.guard        = cfg.guard;
    resync_fields.input_zif    = cfg.input_zif;
    resync_fields.afc_tuner    = cfg.afc_tuner;
    resync_fields.iq_enable    = cfg.iq_enable;
    resync_fields.notch_enable = cfg.notch_enable;
    resync_fields.blank_enable = cfg.blank_enable;
  end

  // State
  scv_seq_state_e                 state_q;
  logic           [  TIMER_W-1:0] timer_q;
  logic           [  TIMER_W-1:0] excursion_q;
  logic           [  TIMER_W-1:0] result_timer_q;
  logic           [ STARVE_W-1:0] starve_q;
  logic                           starve_fired_q;
  resync_fields_t                 resync_prev_q;
  logic                           enable_q;
  logic                           boundary_q;

  scv_mode_e                      mode_q;
  scv_guard_e                     guard_q;
  logic                           run_q;
  logic           [    RSI_W-1:0] start_q;
  logic signed    [INT_OFS_W-1:0] frame_int_q;
  logic           [          1:0] sp_offset_q;
  logic                           restart_q;
  logic                           deliver_q;
  logic                           hold_out_q;
  logic                           transient_once_q;
  logic signed    [INT_OFS_W-1:0] acq_int_q;
  logic           [          1:0] attempt_q;
  logic                           presync_skip_q;

  logic                           locked_q;
  logic                           lost_before_q;
  logic           [         15:0] relocks_q;
  logic           [          7:0] acq_count_q;
  logic           [          7:0] acq_symbols_q;
  logic           [  TIMER_W-1:0] acq_tick_q;
  logic                           acq_running_q;

  logic                           handover_due_q;
  logic                           handover_wait_q;
  logic                           handover_armed_q;
  logic                           handover_tuner_q;
  logic                           handover_full_q;
  logic                           tuner_done_q;

  logic           [  COUNT_W-1:0] good_q;
  logic           [  COUNT_W-1:0] bad_q;
  logic           [          1:0] grace_q;
  logic           [          1:0] guard_miss_q;
  logic           [ METRIC_W-1:0] cp_ref_q;
  logic                           cp_ref_valid_q;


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
  logic           [  TIMER_W-1:0] starve_limit;
  logic           [  TIMER_W-1:0] result_limit;
  logic           [  TIMER_W-1:0] period_now;

  logic           [          2:0] format_index;
  assign format_index = {mode_q, guard_q};

  always_comb begin
    settle_limit = TIMER_W'(({12'b0, cfg.tuner_settle} << 10) >> TIMEOUT_SHIFT);
    starve_limit = TIMER_W'(({12'b0, cfg.starve_timeout} << 6) >> TIMEOUT_SHIFT);
    result_limit = PERIOD_RESULT[format_index];
    period_now   = PERIOD_1[format_index];
    case (state_q)
      SEQ_AGC:       state_limit = AGC_LIMIT;
      SEQ_SEARCH:    state_limit = SEARCH_LIMIT;
      SEQ_FFT_START: state_limit = PERIOD_FFT[format_index];
      SEQ_FILL:      state_limit = PERIOD_FILL[format_index];
      SEQ_RETRY:     state_limit = RETRY_LIMIT;
      SEQ_SETTLE:    state_limit = settle_limit;
      default:       state_limit = '1;
    endcase
  end

  // Events
  logic timeout;
  logic excursion_over;
  logic starving;
  logic resync_change;
  logic snapshot;
  logic acquiring;
  logic presync_found;
  logic presync_match;
  logic result_valid;
  logic [METRIC_W-1:0] cp_threshold;
  logic cp_good;
  logic symbol_good;
  logic [COUNT_W-1:0] lock_count;
  logic [COUNT_W-1:0] loss_count;

  assign timeout = (timer_q >= state_limit);
  assign excursion_over = (excursion_q >= EXCURSION_LIMIT);
  assign starving = (cfg.starve_timeout != '0) && !starve_fired_q
                  && (TIMER_W'(starve_q) >= starve_limit);
  assign resync_change = (resync_fields != resync_prev_q) || resync;
  assign snapshot = boundary_q && run_q;
  assign acquiring = (state_q == SEQ_COARSE) || (state_q == SEQ_FFT_START)
                   || (state_q == SEQ_INT_FREQ) || (state_q == SEQ_FILL)
                   || (state_q == SEQ_RETRY);
  assign presync_found = presync_valid && presync_result.found;
  assign presync_match = presync_found && (presync_result.mode == mode_q)
                       && (presync_result.guard == guard_q);
  assign result_valid = postsync_result.valid;
  assign cp_threshold = cp_ref_q >> 2;
  assign cp_good = !cp_ref_valid_q || (postsync_result.cp_metric >= cp_threshold);
  assign symbol_good = cp_good && (guard_miss_q < 2'd2);
  assign lock_count = (cfg.lock_symbols == '0) ? COUNT_W'(1) : cfg.lock_symbols;
  assign loss_count = (cfg.loss_symbols == '0) ? COUNT_W'(1) : cfg.loss_symbols;

  function automatic logic [COUNT_W-1:0] count_up(logic [COUNT_W-1:0] value);
    return (&value) ? value : value + 1'b1;
  endfunction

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
    track_bad = (state_q == SEQ_TRACK)
              && ((result_valid && grace_q == '0 && !symbol_good && count_up(bad_q) >=
        loss_count) || (!result_valid && result_timer_q >= result_limit));
    lock_now = (state_q == SEQ_TRACK) && result_valid && grace_q == '0 && symbol_good &&
        count_up(good_q) >= lock_count && handover_due_q;
    retry_go  = (fail_fft || fail_fill || (track_bad && !locked_q)) && attempt_q == '0
              && !excursion_over;
    search_go = enable && state_q != SEQ_IDLE && state_q != SEQ_AGC
              && (starving || sample_gap || (resync_change && state_q != SEQ_SEARCH)
                  || ((fail_fft || fail_fill || track_bad) && !retry_go)
                  || (state_q == SEQ_RETRY && excursion_over));
  end

  // Sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= SEQ_IDLE;
      timer_q          <= '0;
      excursion_q      <= '0;
      result_timer_q   <= '0;
      starve_q         <= '0;
      starve_fired_q   <= 1'b0;
      resync_prev_q    <= '0;
      enable_q         <= 1'b0;
      boundary_q       <= 1'b0;
      mode_q           <= MODE_2K;
      guard_q          <= GUARD_1_32;
      run_q            <= 1'b0;
      start_q          <= '0;
      frame_int_q      <= '0;
      sp_offset_q      <= '0;
      restart_q        <= 1'b0;
      deliver_q        <= 1'b0;
      hold_out_q       <= 1'b0;
      transient_once_q <= 1'b0;
      acq_int_q        <= '0;
      attempt_q        <= '0;
      presync_skip_q   <= 1'b0;
      locked_q         <= 1'b0;
      lost_before_q    <= 1'b0;
      relocks_q        <= '0;
      acq_count_q      <= '0;
      acq_symbols_q    <= '0;
      acq_tick_q       <= '0;
      acq_running_q    <= 1'b0;
      handover_due_q   <= 1'b0;
      handover_wait_q  <= 1'b0;
      handover_armed_q <= 1'b0;
      handover_tuner_q <= 1'b0;
      handover_full_q  <= 1'b0;
      tuner_done_q     <= 1'b0;
      good_q           <= '0;
      bad_q            <= '0;
      grace_q          <= '0;
      guard_miss_q     <= '0;
      cp_ref_q         <= '0;
      cp_ref_valid_q   <= 1'b0;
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
      resync_prev_q  <= resync_fields;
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
      result_timer_q <= result_valid ? '0 : ((&result_timer_q) ? result_timer_q
                                                                : result_timer_q + 1'b1);
      if (sample_valid) begin
        starve_q       <= '0;
        starve_fired_q <= 1'b0;
      end else begin
        starve_q <= (&starve_q) ? starve_q : starve_q + 1'b1;
        if (starving) begin
          starve_fired_q <= 1'b1;
        end
      end

      // Symbols from enable or loss to the first delivered symbol
      if (acq_running_q) begin
        if (acq_tick_q >= period_now) begin
          acq_tick_q  <= '0;
          acq_count_q <= (&acq_count_q) ? acq_count_q : acq_count_q + 1'b1;
        end else begin
          acq_tick_q <= acq_tick_q + 1'b1;
        end
      end

      // Framer flags that apply to exactly one window
      if (snapshot) begin
        restart_q        <= 1'b0;
        transient_once_q <= 1'b0;
      end

      // Guard correlation watch
      if (presync_match) begin
        guard_miss_q <= '0;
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

      // Lock and loss from the pilot and guard correlations
      if (state_q == SEQ_TRACK && result_valid) begin
        guard_miss_q <= presync_match ? 2'd0 : ((guard_miss_q == 2'd3) ? 2'd3 : guard_miss_q + 1'b1);
        if (grace_q != '0) begin
          grace_q <= grace_q - 1'b1;
        end else begin
          if (symbol_good) begin
            good_q <= count_up(good_q);
            bad_q <= '0;
            cp_ref_valid_q <= 1'b1;
            cp_ref_q <= cp_ref_valid_q
                      ? cp_ref_q - (cp_ref_q >> 3) + (postsync_result.cp_metric >> 3)
                      : postsync_result.cp_metric;
          end else begin
            good_q <= '0;
            bad_q  <= count_up(bad_q);
          end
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
      end

      // Handover at the window boundaries after lock
      // The framer drops its carrier shift from the next window on, and the
      // NCO or tuner step waits for that window's strobe, so only that window
      // sees the filter transient and it is flagged to stay out of the pilot
      // store. With no integer shift and no tuner step nothing moves, so the
      // window keeps its pilots. A tuner step also holds delivery back until
      // the re-measure.
      if (handover_wait_q && snapshot) begin
        handover_wait_q  <= 1'b0;
        handover_armed_q <= 1'b1;
        frame_int_q      <= '0;
        transient_once_q <= handover_tuner_q || (acq_int_q != '0);
        grace_q          <= 2'(GRACE_SYMBOLS);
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
            state_q       <= SEQ_AGC;
            timer_q       <= '0;
            acq_running_q <= 1'b1;
            acq_count_q   <= '0;
            acq_tick_q    <= '0;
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
          frame_int_q <= '0;
          sp_offset_q <= '0;
          restart_q   <= 1'b0;
          deliver_q   <= 1'b0;
          hold_out_q  <= 1'b1;
        end

        SEQ_FFT_START: begin
          if (int_found) begin
            state_q         <= SEQ_INT_FREQ;
            timer_q         <= '0;
            frame_int_q     <= postsync_result.int_offset;
            acq_int_q       <= postsync_result.int_offset;
            sp_offset_q     <= postsync_result.sp_phase - postsync_result.count[1:0];
            preload_req_q   <= !locked_q;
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
            state_q        <= SEQ_TRACK;
            timer_q        <= '0;
            good_q         <= '0;
            bad_q          <= '0;
            grace_q        <= 2'(GRACE_SYMBOLS);
            guard_miss_q   <= '0;
            cp_ref_valid_q <= 1'b0;
            if (acq_running_q) begin
              acq_running_q <= 1'b0;
              acq_symbols_q <= (acq_count_q > 8'(255 - DELIVERY_SYMBOLS))
                             ? 8'd255 : acq_count_q + 8'(DELIVERY_SYMBOLS);
            end
          end
        end

        SEQ_TRACK: begin
          if (lock_now) begin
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
        frame_int_q      <= '0;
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
        frame_int_q      <= '0;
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
        coarse_req_q     <= 1'b0;
        handover_req_q   <= 1'b0;
        if (locked_q) begin
          locked_q      <= 1'b0;
          lost_before_q <= 1'b1;
        end
        if (locked_q || starving || sample_gap || resync_change) begin
          acq_running_q <= 1'b1;
          acq_count_q   <= '0;
          acq_tick_q    <= '0;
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
        frame_int_q      <= '0;
        sp_offset_q      <= '0;
        restart_q        <= 1'b0;
        deliver_q        <= 1'b0;
        hold_out_q       <= 1'b0;
        transient_once_q <= 1'b0;
        locked_q         <= 1'b0;
        lost_before_q    <= 1'b0;
        attempt_q        <= '0;
        acq_running_q    <= 1'b0;
        handover_due_q   <= 1'b0;
        handover_wait_q  <= 1'b0;
        handover_armed_q <= 1'b0;
        tuner_done_q     <= 1'b0;
        freq_req_q       <= 1'b0;
        time_req_q       <= 1'b0;
        track_req_q      <= 1'b0;
        preload_req_q    <= 1'b0;
        coarse_req_q     <= 1'b0;
        handover_req_q   <= 1'b0;
        if (enable_q) begin
          flush_q     <= 1'b1;
          clear_all_q <= 1'b1;
        end
      end
    end
  end

  // Loop filters
  scv_ctrl_loops u_loops (
      .clk             (clk),
      .rst_n           (rst_n),
      .mode            (mode_q),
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
      .handover_int    (acq_int_q),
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

    framer_cmd.run             = run_q;
    framer_cmd.mode            = mode_q;
    framer_cmd.guard           = guard_q;
    framer_cmd.start           = start_q;
    framer_cmd.int_offset      = frame_int_q;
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
    status.acq_symbols         = acq_symbols_q;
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
    away_q <= EXCURSION_LIMIT + AGC_LIMIT + settle_limit + TIMER_W'(RETURN_SLACK));

  // Assertions
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(state_q) <= 32'(SEQ_RETRY));

  a_idle_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> state_q == SEQ_IDLE && !run_q);

  a_excursion_bound :
  assert property (@(posedge clk) disable iff (!rst_n) excursion_q <= EXCURSION_LIMIT + 1);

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
