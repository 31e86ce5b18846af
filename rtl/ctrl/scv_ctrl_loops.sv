// Frequency and timing loop filters on one shared add/shift datapath
//
// Each request (coarse step, loop update, rate preload, handover, reset) runs a
// short program of scv_ctrl_loops_pkg on the register file of
// scv_ctrl_loops_alu. The acquisition loops are PI filters behind a
// first-order IIR pre-filter. Frequency tracking on the CPE is a second-order
// loop on the derotator, geared from wide to the configured gains over the
// first symbols and back to wide when the CPE grows. The rate takes two
// one-shot corrections after each acquisition, the preload and a second shot
// from the first slope read at the preloaded rate, before the timing loop
// follows the slope.
module scv_ctrl_loops
  import scv_pkg::*;
  import scv_ctrl_loops_pkg::*;
(
    input logic             clk,
    // rst_n also feeds the assertions' disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input scv_mode_e        mode,
    input scv_guard_e       guard,
    input logic       [3:0] afc_kp,
    input logic       [3:0] afc_ki,
    input logic       [3:0] tim_kp,
    input logic       [3:0] tim_ki,

    // Requests, one-cycle pulses; a later request of the same kind replaces a pending one
    input logic                        clear_all,
    input logic                        clear_acq,
    input logic                        coarse_req,
    input logic signed [  PHASE_W-1:0] coarse_frac,
    input logic                        freq_req,
    input logic signed [  PHASE_W-1:0] freq_frac,
    input logic                        track_req,
    input logic signed [  PHASE_W-1:0] track_cpe,
    input logic                        time_req,
    input logic                        time_tracking,
    input logic signed [  PHASE_W-1:0] time_slope,
    input logic                        preload_req,
    input logic signed [  PHASE_W-1:0] preload_slope,
    input logic                        preload_steep,
    input logic                        handover_req,
    input logic                        handover_tuner,
    input logic                        handover_full,
    input logic signed [INT_OFS_W-1:0] handover_int,

    // Searches of a known mode and their attempt count, for the retry rates
    input logic       searching,
    input logic [1:0] retry,

    // Only the valid bit and the symbol count are read
    /* verilator lint_off UNUSEDSIGNAL */
    input scv_postsync_result_t result,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic signed [  NCO_W-1:0] nco_freq,
    output logic signed [  NCO_W-1:0] derot_freq,
    output logic signed [  NCO_W-1:0] afc_word,
    output logic        [ RATE_W-1:0] resamp_rate,
    output logic                      resamp_rate_load,
    output logic signed [PHASE_W-1:0] timing_drift,
    output logic signed [  NCO_W-1:0] freq_total,
    output logic signed [ RATE_W-1:0] rate_offset
);

  localparam int ACQ_WIDEN = 2;
  // The rate preload leaves a few ppm where the slope saturates or the pilots
  // sit unevenly, so the timing integrator runs this much wider until lock
  localparam int TIM_ACQ_WIDEN = 4;
  localparam logic signed [LOOP_W-1:0] RATE_NOMINAL = LOOP_W'(64'h8000_0000) <<< FRAC;
  // 150 ppm of the nominal rate word, the rate step of a retried search
  localparam logic signed [LOOP_W-1:0] RATE_RETRY = LOOP_W'(64'd322123) <<< FRAC;

  typedef enum logic [1:0] {
    RETRY_NOMINAL,
    RETRY_PLUS,
    RETRY_MINUS
  } retry_step_e;

  // Tracking gears from wide to the configured gains. The widest gear is
  // close to dead-beat for a frequency step and learns a drift within a few
  // symbols, the last runs AFC_KP and AFC_KI.
  localparam int unsigned GEAR_W = 2;
  localparam logic [GEAR_W-1:0] GEAR_LAST = 2'd3;
  // Tracking starts one gear below the widest, because presync has already
  // brought the frequency close and the widest gear rings on acquisition
  // noise. Its first gear leaves the drift integrator alone, because the
  // offset left by presync is a step that the proportional path removes,
  // and a drift estimate charged by it would outlast the narrower gears.
  localparam logic [GEAR_W-1:0] GEAR_START = 2'd1;
  localparam int unsigned GEAR_SYMBOLS = 4;
  localparam logic [3:0][3:0] KP_WIDEN = {4'd0, 4'd1, 4'd3, 4'd4};
  localparam logic [3:0][3:0] KI_WIDEN = {4'd0, 4'd2, 4'd6, 4'd7};
  localparam logic [3:0][3:0] PRE_GEAR = {4'(PRE_SHIFT), 4'd1, 4'd1, 4'd0};

  // Tracking limits in CPE LSB (2^-16 turn). A CPE above WIDEN_LIMIT (0.1
  // rad) puts the tracking loop back into its widest gear.
  localparam int WIDEN_LIMIT = 1024;
  localparam int HOLD_LIMIT = 4096;

  // Tracking gear
  logic [GEAR_W-1:0] gear_q;
  logic [       2:0] gear_count_q;
  logic [       3:0] track_kp;
  logic [       3:0] track_ki;
  logic [       3:0] track_pre;

  assign track_kp  = (afc_kp > KP_WIDEN[gear_q]) ? afc_kp - KP_WIDEN[gear_q] : '0;
  assign track_ki  = (afc_ki > KI_WIDEN[gear_q]) ? afc_ki - KI_WIDEN[gear_q] : '0;
  assign track_pre = PRE_GEAR[gear_q];

  // Pending requests
  logic                        pend_clear_all_q;
  logic                        pend_clear_acq_q;
  logic                        pend_coarse_q;
  logic                        pend_freq_q;
  logic                        pend_track_q;
  logic                        pend_time_q;
  logic                        pend_preload_q;
  logic                        pend_retry_q;
  logic                        pend_handover_q;
  logic                        pend_tuner_q;
  logic                        pend_full_q;
  logic                        pend_shot_end_q;
  logic                        time_tracking_q;
  logic                        tracking_q;
  logic                        searching_q;
  retry_step_e                 retry_step_q;
  logic signed [  PHASE_W-1:0] coarse_value_q;
  logic signed [  PHASE_W-1:0] freq_value_q;
  logic signed [  PHASE_W-1:0] track_value_q;
  logic signed [  PHASE_W-1:0] time_value_q;
  logic signed [  PHASE_W-1:0] preload_value_q;
  logic signed [INT_OFS_W-1:0] int_value_q;

  // Rate shots of an acquisition. After the preload the next slope still
  // reads the old rate, because the window it closes was framed before the
  // preload, so the second shot waits for a result two symbols on. The
  // result after either shot is stale in the same way and only ends the
  // prediction the shot left in the ramp.
  logic                        shot_armed_q;
  logic                        shot_whole_q;
  logic        [SYM_CNT_W-1:0] shot_count_q;
  logic                        predict_q;
  logic        [SYM_CNT_W-1:0] predict_count_q;
  logic        [SYM_CNT_W-1:0] result_count_q;
  logic        [SYM_CNT_W-1:0] time_count_q;
  logic        [SYM_CNT_W-1:0] time_age;
  logic        [SYM_CNT_W-1:0] predict_age;
  logic                        time_stale;
  logic                        stale_next_q;

  assign time_age = result_count_q - shot_count_q;
  assign predict_age = result.count - predict_count_q;
  // A slope of the result that took a shot, or of the one after it, still
  // reads the rate before the shot
  assign time_stale = preload_req || stale_next_q || (shot_armed_q && time_age <= SYM_CNT_W'(1));

  // Gains of the shift amounts
  logic   [3:0] fft_bits;
  logic   [3:0] afc_kp_acq;
  logic   [3:0] afc_ki_acq;
  logic   [3:0] tim_kp_used;
  logic   [3:0] tim_ki_used;
  gains_t       gains;

  assign fft_bits = 4'(fft_log2(mode));
  assign afc_kp_acq = (afc_kp > 4'(ACQ_WIDEN)) ? afc_kp - 4'(ACQ_WIDEN) : '0;
  assign afc_ki_acq = (afc_ki > 4'(ACQ_WIDEN)) ? afc_ki - 4'(ACQ_WIDEN) : '0;
  assign tim_kp_used = time_tracking_q ? tim_kp
                     : ((tim_kp > 4'(ACQ_WIDEN)) ? tim_kp - 4'(ACQ_WIDEN) : '0);
  assign tim_ki_used = time_tracking_q ? tim_ki
                     : ((tim_ki > 4'(TIM_ACQ_WIDEN)) ? tim_ki - 4'(TIM_ACQ_WIDEN) : '0);

  assign gains = '{
          log2n: fft_bits,
          guard: guard,
          acq_kp: afc_kp_acq,
          acq_ki: afc_ki_acq,
          trk_kp: track_kp,
          trk_ki: track_ki,
          trk_pre: track_pre,
          tim_kp: tim_kp_used,
          tim_ki: tim_ki_used
      };

  // Program sequencer
  prog_e                    prog_q;
  logic        [STEP_W-1:0] step_q;
  logic                     issue_q;
  logic                     active_q;
  prog_e                    next_prog;
  logic signed [LOOP_W-1:0] next_input;
  logic signed [LOOP_W-1:0] input_q;

  // A new search of a retried attempt starts from a stepped rate
  logic                     retry_start;
  retry_step_e              retry_step;

  assign retry_start = searching && !searching_q && retry != '0;
  // Retry 1 and 2 try both signs, and while the count stays at 3 the searches
  // cycle through nominal, +150 and -150 ppm, so a signal near the nominal
  // rate that returns after a run of failed searches is still found
  always_comb begin
    retry_step = RETRY_PLUS;
    if (retry == 2'd2) begin
      retry_step = RETRY_MINUS;
    end else if (retry == 2'd3) begin
      case (retry_step_q)
        RETRY_MINUS: retry_step = RETRY_NOMINAL;
        RETRY_NOMINAL: retry_step = RETRY_PLUS;
        default: retry_step = RETRY_MINUS;
      endcase
    end
  end

  always_comb begin
    next_prog  = PROG_NONE;
    next_input = '0;
    if (pend_clear_all_q) begin
      next_prog  = PROG_CLEAR_ALL;
      next_input = RATE_NOMINAL;
    end else if (pend_clear_acq_q) begin
      next_prog = PROG_CLEAR_ACQ;
    end else if (pend_retry_q) begin
      next_prog = PROG_RETRY_RATE;
      case (retry_step_q)
        RETRY_PLUS: next_input = RATE_NOMINAL + RATE_RETRY;
        RETRY_MINUS: next_input = RATE_NOMINAL - RATE_RETRY;
        default: next_input = RATE_NOMINAL;
      endcase
    end else if (pend_handover_q) begin
      next_prog  = !pend_full_q ? PROG_SHIFT : (pend_tuner_q ? PROG_HANDOVER_TUNER : PROG_HANDOVER);
      next_input = LOOP_W'(int_value_q);
    end else if (pend_coarse_q) begin
      next_prog  = PROG_COARSE;
      next_input = LOOP_W'(coarse_value_q);
    end else if (pend_preload_q) begin
      next_prog  = PROG_PRELOAD;
      next_input = LOOP_W'(preload_value_q);
    end else if (pend_shot_end_q) begin
      next_prog = PROG_SHOT_END;
    end else if (pend_track_q && !tracking_q) begin
      next_prog = PROG_ABSORB;
    end else if (pend_freq_q && !tracking_q) begin
      next_prog  = PROG_FREQ;
      next_input = LOOP_W'(freq_value_q);
    end else if (pend_track_q) begin
      next_prog  = PROG_TRACK;
      next_input = LOOP_W'(track_value_q);
    end else if (pend_time_q) begin
      // After a preload from a fine pair the shot takes half the drift, for
      // the reason the sequencer's later preloads do
      next_prog = shot_armed_q ? PROG_RATE_SHOT : PROG_TIME;
      next_input = (shot_armed_q && !shot_whole_q) ? LOOP_W'(time_value_q) >>> 1
                                                   : LOOP_W'(time_value_q);
    end
  end

  // A CPE above HOLD_LIMIT is a frequency step, not a drift, so it moves the
  // derotator without charging the drift integrator, which would then ring
  // for many symbols
  logic track_hold_q;
  logic track_start_q;
  op_t  current_op;

  always_comb begin
    current_op = program_op(prog_q, step_q);
    if (prog_q == PROG_TRACK && current_op.dest == R_D_INT && (track_hold_q || track_start_q)) begin
      current_op.y = R_ZERO;
    end
  end

  logic start_prog;
  assign start_prog = !active_q && (next_prog != PROG_NONE);

  // CPE magnitude of a tracking request, for the gear
  logic signed [PHASE_W-1:0] track_abs;
  assign track_abs = (track_cpe < 0) ? -track_cpe : track_cpe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_clear_all_q <= 1'b1;
      pend_clear_acq_q <= 1'b0;
      pend_coarse_q    <= 1'b0;
      pend_freq_q      <= 1'b0;
      pend_track_q     <= 1'b0;
      pend_time_q      <= 1'b0;
      pend_preload_q   <= 1'b0;
      pend_retry_q     <= 1'b0;
      pend_handover_q  <= 1'b0;
      pend_tuner_q     <= 1'b0;
      pend_full_q      <= 1'b0;
      pend_shot_end_q  <= 1'b0;
      time_tracking_q  <= 1'b0;
      tracking_q       <= 1'b0;
      searching_q      <= 1'b0;
      track_hold_q     <= 1'b0;
      track_start_q    <= 1'b0;
      retry_step_q     <= RETRY_NOMINAL;
      gear_q           <= '0;
      gear_count_q     <= '0;
      coarse_value_q   <= '0;
      freq_value_q     <= '0;
      track_value_q    <= '0;
      time_value_q     <= '0;
      preload_value_q  <= '0;
      int_value_q      <= '0;
      shot_armed_q     <= 1'b0;
      shot_whole_q     <= 1'b0;
      shot_count_q     <= '0;
      predict_q        <= 1'b0;
      predict_count_q  <= '0;
      result_count_q   <= '0;
      time_count_q     <= '0;
      stale_next_q     <= 1'b0;
      prog_q           <= PROG_NONE;
      step_q           <= '0;
      issue_q          <= 1'b0;
      active_q         <= 1'b0;
      input_q          <= '0;
    end else begin
      searching_q <= searching;

      // Take the next program; a clear drops every other pending request
      if (start_prog) begin
        prog_q   <= next_prog;
        input_q  <= next_input;
        step_q   <= '0;
        issue_q  <= 1'b1;
        active_q <= 1'b1;
        case (next_prog)
          PROG_CLEAR_ALL:      pend_clear_all_q <= 1'b0;
          PROG_CLEAR_ACQ:      pend_clear_acq_q <= 1'b0;
          PROG_RETRY_RATE:     pend_retry_q <= 1'b0;
          PROG_HANDOVER:       pend_handover_q <= 1'b0;
          PROG_HANDOVER_TUNER: pend_handover_q <= 1'b0;
          PROG_SHIFT:          pend_handover_q <= 1'b0;
          PROG_COARSE:         pend_coarse_q <= 1'b0;
          PROG_PRELOAD:        pend_preload_q <= 1'b0;
          PROG_SHOT_END:       pend_shot_end_q <= 1'b0;
          PROG_FREQ:           pend_freq_q <= 1'b0;
          PROG_ABSORB: begin
            tracking_q    <= 1'b1;
            pend_freq_q   <= 1'b0;
            gear_q        <= GEAR_START;
            track_start_q <= 1'b1;
            gear_count_q  <= '0;
          end
          PROG_TRACK:          pend_track_q <= 1'b0;
          PROG_TIME:           pend_time_q <= 1'b0;
          PROG_RATE_SHOT: begin
            pend_time_q     <= 1'b0;
            shot_armed_q    <= 1'b0;
            predict_q       <= 1'b1;
            predict_count_q <= time_count_q;
          end
          default:             active_q <= 1'b0;
        endcase
      end else if (active_q) begin
        // One operation every two cycles, so a result is written before the next reads it
        issue_q <= !issue_q;
        if (issue_q) begin
          if (current_op.last) begin
            active_q <= 1'b0;
            prog_q   <= PROG_NONE;
          end else begin
            step_q <= step_q + 1'b1;
          end
        end
      end

      // The gear narrows after each GEAR_SYMBOLS tracking updates and goes
      // back to the widest when the CPE grows, so a step or drift is followed
      if (start_prog && next_prog == PROG_TRACK) begin
        if (gear_q != GEAR_LAST) begin
          gear_count_q <= gear_count_q + 1'b1;
          if (32'(gear_count_q) == GEAR_SYMBOLS - 1) begin
            gear_q        <= gear_q + 1'b1;
            track_start_q <= 1'b0;
            gear_count_q  <= '0;
          end
        end
      end

      // The first result after a shot ends the ramp prediction of the shot
      // whatever its slope, and its own slope, if it comes the next cycle, is
      // dropped
      if (result.valid) begin
        result_count_q <= result.count;
        stale_next_q   <= 1'b0;
        if (predict_q && predict_age != '0) begin
          predict_q       <= 1'b0;
          pend_shot_end_q <= 1'b1;
          stale_next_q    <= (predict_age == SYM_CNT_W'(1));
        end
      end

      if (coarse_req) begin
        pend_coarse_q  <= 1'b1;
        coarse_value_q <= coarse_frac;
      end
      if (freq_req) begin
        pend_freq_q  <= 1'b1;
        freq_value_q <= freq_frac;
      end
      if (track_req) begin
        pend_track_q  <= 1'b1;
        track_value_q <= track_cpe;
        track_hold_q  <= track_abs > PHASE_W'(HOLD_LIMIT);
        if (track_abs > PHASE_W'(WIDEN_LIMIT)) begin
          gear_q        <= '0;
          track_start_q <= 1'b0;
          gear_count_q  <= '0;
        end
      end
      if (time_req) begin
        stale_next_q <= 1'b0;
        if (!time_stale) begin
          pend_time_q     <= 1'b1;
          time_value_q    <= time_slope;
          time_count_q    <= result_count_q;
          time_tracking_q <= time_tracking;
        end
      end
      if (preload_req) begin
        pend_time_q     <= 1'b0;
        pend_preload_q  <= 1'b1;
        preload_value_q <= preload_slope;
        shot_armed_q    <= 1'b1;
        shot_whole_q    <= preload_steep;
        shot_count_q    <= result_count_q;
        predict_q       <= 1'b1;
        predict_count_q <= result_count_q;
      end
      if (retry_start) begin
        pend_retry_q <= 1'b1;
        retry_step_q <= retry_step;
        shot_armed_q <= 1'b0;
        predict_q    <= 1'b0;
      end
      if (handover_req) begin
        pend_handover_q <= 1'b1;
        pend_tuner_q    <= handover_tuner;
        pend_full_q     <= handover_full;
        int_value_q     <= handover_int;
      end
      if (clear_acq || clear_all) begin
        pend_coarse_q    <= 1'b0;
        pend_freq_q      <= 1'b0;
        pend_track_q     <= 1'b0;
        pend_time_q      <= 1'b0;
        pend_preload_q   <= 1'b0;
        pend_shot_end_q  <= 1'b0;
        pend_handover_q  <= 1'b0;
        pend_clear_acq_q <= 1'b1;
        tracking_q       <= 1'b0;
        gear_q           <= '0;
        gear_count_q     <= '0;
        shot_armed_q     <= 1'b0;
        predict_q        <= 1'b0;
        stale_next_q     <= 1'b0;
        if (clear_all) begin
          pend_clear_all_q <= 1'b1;
          pend_retry_q     <= 1'b0;
        end
        // A clear also stops the program in flight
        active_q <= 1'b0;
        prog_q   <= PROG_NONE;
        issue_q  <= 1'b0;
      end
    end
  end

  // Datapath
  scv_ctrl_loops_alu u_alu (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue           (active_q && issue_q),
      .op              (current_op),
      .operand         (input_q),
      .gains           (gains),
      .nco_freq        (nco_freq),
      .derot_freq      (derot_freq),
      .afc_word        (afc_word),
      .resamp_rate     (resamp_rate),
      .resamp_rate_load(resamp_rate_load),
      .timing_drift    (timing_drift),
      .freq_total      (freq_total),
      .rate_offset     (rate_offset)
  );

`ifndef SYNTHESIS
  // Assertions
  a_program_ends :
  assert property (@(posedge clk) disable iff (!rst_n) active_q |-> 32'(step_q) < LONGEST_PROGRAM);

  a_shot_after_preload :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_prog && next_prog == PROG_RATE_SHOT |-> shot_armed_q);

  a_shot_waits_two_symbols :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_prog && next_prog == PROG_RATE_SHOT |-> time_count_q - shot_count_q >= SYM_CNT_W'(2));

  a_shot_end_after_shot :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(pend_shot_end_q) |-> $past(predict_q));
`endif

endmodule
