// Acquisition and tracking control
//
// The sequencer walks from AGC settling to tracking and issues the loop-filter
// requests, the lock detector judges every symbol from the pilot-store fill on,
// and the delivery verdicts decide which symbols leave. The loop filters,
// window placement and TPS bits sit beside them.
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
    // Timing comes from chest and postsync, so the metric is unused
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

    output logic signed [       NCO_W-1:0] nco_freq,
    output logic        [      RATE_W-1:0] resamp_rate,
    output logic                           resamp_rate_load,
    output logic signed [       NCO_W-1:0] derot_freq,
    output logic signed [       NCO_W-1:0] afc_word,
    output logic        [NUM_VERDICTS-1:0] deliver_ok,
    // Last cell of a symbol with the deliver flag entering the deinterleaver
    input  logic                           verdict_read,
    input  logic        [   SYM_CNT_W-1:0] verdict_count,

    input  logic                              tps_pop,
    output logic             [APB_DATA_W-1:0] tps_word,
    output scv_ctrl_status_t                  status
);

  localparam int unsigned TIMER_W = 28;

  // Sequencer state and events
  scv_seq_state_e                 state_q;
  scv_mode_e                      mode_q;
  scv_guard_e                     guard_q;
  logic                           locked_q;
  logic           [          1:0] attempt_q;
  logic           [          1:0] attempts_q;
  logic           [         15:0] relocks_q;
  logic signed    [INT_OFS_W-1:0] acq_int_q;
  logic           [          7:0] acq_symbols;
  logic                           delivered;
  logic                           snapshot;
  logic                           straddle;
  logic                           straddle_again;
  logic                           frame_q;
  logic                           fill_start;
  logic                           presync_match;
  logic                           search_go;
  logic                           retry_go;
  logic                           acq_start;

  // Loop requests, registered pulses in the sequencer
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
  logic                           preload_steep_q;
  logic                           handover_req_q;
  logic                           handover_tuner_q;
  logic                           handover_full_q;
  logic signed    [INT_OFS_W-1:0] shift_int_q;

  // Limits of the current state
  logic           [  TIMER_W-1:0] state_limit;
  logic           [  TIMER_W-1:0] settle_limit;
  logic           [  TIMER_W-1:0] result_limit;
  logic           [  TIMER_W-1:0] delivery_limit;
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
      .delivery_limit (delivery_limit),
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

  // Lock detector outputs
  logic lock_measure;
  logic lock_good;
  logic lock_prior_bad;
  logic lock_ready;
  logic lock_loss;

  // Sequencer
  scv_ctrl_seq #(
      .TIMER_W(TIMER_W)
  ) u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .enable         (enable),
      .sample_gap     (sample_gap),
      .starving       (starving),
      .resync_change  (resync_change),
      .state_limit    (state_limit),
      .excursion_limit(excursion_limit),
      .presync_cmd    (presync_cmd),
      .presync_valid  (presync_valid),
      .presync_result (presync_result),
      .presync_match  (presync_match),
      .framer_cmd     (framer_cmd),
      .boundary       (boundary),
      .postsync_result(postsync_result),
      .snapshot       (snapshot),
      .straddle       (straddle),
      .straddle_again (straddle_again),
      .int_search     (int_search),
      .chest_flush    (chest_flush),
      .lock_measure   (lock_measure),
      .lock_ready     (lock_ready),
      .lock_loss      (lock_loss),
      .state          (state_q),
      .mode           (mode_q),
      .guard          (guard_q),
      .locked         (locked_q),
      .attempt        (attempt_q),
      .attempts       (attempts_q),
      .relocks        (relocks_q),
      .int_offset     (acq_int_q),
      .search_go      (search_go),
      .retry_go       (retry_go),
      .acq_start      (acq_start),
      .clear_all      (clear_all_q),
      .clear_acq      (clear_acq_q),
      .coarse_req     (coarse_req_q),
      .coarse_frac    (coarse_frac_q),
      .freq_req       (freq_req_q),
      .freq_frac      (freq_frac_q),
      .track_req      (track_req_q),
      .track_cpe      (track_cpe_q),
      .time_req       (time_req_q),
      .time_tracking  (time_tracking_q),
      .time_slope     (time_slope_q),
      .preload_req    (preload_req_q),
      .preload_slope  (preload_slope_q),
      .preload_steep  (preload_steep_q),
      .handover_req   (handover_req_q),
      .handover_tuner (handover_tuner_q),
      .handover_full  (handover_full_q),
      .handover_int   (shift_int_q)
  );

  // The tag of a new window is valid the cycle after the snapshot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= 1'b0;
    end else begin
      frame_q <= snapshot;
    end
  end

  assign fill_start = frame_q && boundary_tag.flags.restart;
  assign int_wide   = (attempt_q != '0);

  // Steps of our own in the NCO, tuner word or rate. The handover at lock
  // moves no frequency, and the loops' own updates are small.
  logic own_step;
  assign own_step = coarse_req_q || freq_req_q || preload_req_q
                  || (handover_req_q && (shift_int_q != '0 || handover_tuner_q))
                  || (state_q == SEQ_SETTLE);

  // Lock and loss detection
  scv_ctrl_lock #(
      .TIMER_W(TIMER_W)
  ) u_lock (
      .clk           (clk),
      .rst_n         (rst_n),
      .track         (state_q == SEQ_TRACK),
      .locked        (locked_q),
      .start         (fill_start),
      .start_count   (boundary_tag.count),
      .lock_symbols  (cfg.lock_symbols),
      .loss_symbols  (cfg.loss_symbols),
      .result_limit  (result_limit),
      .delivery_limit(delivery_limit),
      .period        (period_now),
      .presync_match (presync_match),
      .own_step      (own_step),
      .delivered     (delivered),
      .result        (postsync_result),
      .measure       (lock_measure),
      .pilots_good   (lock_good),
      .prior_bad     (lock_prior_bad),
      .lock_ready    (lock_ready),
      .loss          (lock_loss)
  );

  // Delivery verdicts
  logic deliver_clear;
  logic window_bad;
  logic [VERDICT_W-1:0] window_bad_index;

  assign deliver_clear = search_go || retry_go || !enable;

  scv_ctrl_deliver u_deliver (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (deliver_clear),
      .restart          (fill_start),
      .restart_count    (boundary_tag.count),
      .frame            (frame_q),
      .frame_index      (boundary_tag.count[VERDICT_W-1:0]),
      .judge            (lock_measure),
      .judge_count      (postsync_result.count),
      .judge_good       (lock_good),
      .judge_prior_bad  (lock_prior_bad),
      .judge_jumped     (postsync_result.jumped),
      .judge_slope_valid(postsync_result.slope_valid),
      .judge_slope      (postsync_result.slope),
      .judge_cpe        (postsync_result.cpe_combined),
      .judge_straddle   (straddle),
      .judge_again      (straddle_again),
      .veto             (window_bad),
      .veto_index       (window_bad_index),
      .locked           (locked_q),
      .read             (verdict_read),
      .read_count       (verdict_count),
      .delivered        (delivered),
      .deliver_ok       (deliver_ok)
  );

  // Acquisition time
  scv_ctrl_acq_count #(
      .TIMER_W(TIMER_W)
  ) u_acq_count (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (acq_start),
      .finish (delivered),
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
      .preload_steep   (preload_steep_q),
      .handover_req    (handover_req_q),
      .handover_tuner  (handover_tuner_q),
      .handover_full   (handover_full_q),
      .handover_int    (shift_int_q),
      .searching       (state_q == SEQ_SEARCH && !cfg.blind),
      .retry           (attempt_q),
      .result          (postsync_result),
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
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (state_q == SEQ_COARSE),
      .active          (state_q == SEQ_FILL || state_q == SEQ_TRACK),
      .boundary        (boundary),
      .boundary_tag    (boundary_tag),
      .mode            (mode_q),
      .guard           (guard_q),
      .chest_result    (chest_result),
      .move_valid      (move_valid),
      .move_samples    (move_samples),
      .window_bad      (window_bad),
      .window_bad_index(window_bad_index)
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

  // Status
  always_comb begin
    status.state        = state_q;
    status.locked       = locked_q;
    status.mode         = mode_q;
    status.guard        = guard_q;
    status.int_offset   = acq_int_q;
    status.acq_symbols  = acq_symbols;
    status.attempts     = attempts_q;
    status.relocks      = relocks_q;
    status.tps_empty    = tps_empty;
    status.tps_overflow = tps_overflow;
  end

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
`endif

endmodule
