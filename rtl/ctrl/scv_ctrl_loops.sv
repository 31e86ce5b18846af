// Frequency and timing loop filters on one shared add/shift datapath
//
// Each request (coarse step, loop update, rate preload, handover, reset) runs a
// short program of operations dest = x +/- (y shifted), two cycles each, on a
// small register file held with FRAC extra fraction bits. The acquisition
// loops are PI filters behind a first-order IIR pre-filter. Frequency tracking
// on the CPE is a second-order loop on the derotator, geared from wide to the
// configured gains over the first symbols and back to wide when the CPE grows.
// We also tell the sequencer when the loops have settled after acquisition.
module scv_ctrl_loops
  import scv_pkg::*;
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
    input logic                        handover_req,
    input logic                        handover_tuner,
    input logic                        handover_full,
    input logic signed [INT_OFS_W-1:0] handover_int,

    // Search attempts, for the rate preload of a retry
    input logic       searching,
    input logic [1:0] retry,

    // Judgement of each postsync result
    // Only the CPE, the slope and their valid bits are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  scv_postsync_result_t result,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                 settled,

    output logic signed [  NCO_W-1:0] nco_freq,
    output logic signed [  NCO_W-1:0] derot_freq,
    output logic signed [  NCO_W-1:0] afc_word,
    output logic        [ RATE_W-1:0] resamp_rate,
    output logic                      resamp_rate_load,
    output logic signed [PHASE_W-1:0] timing_drift,
    output logic signed [  NCO_W-1:0] freq_total,
    output logic signed [ RATE_W-1:0] rate_offset
);

  localparam int unsigned LOOP_W = 48;
  localparam int unsigned FRAC = 8;
  localparam int unsigned SHIFT_W = 7;
  localparam int PRE_SHIFT = 2;
  localparam int ACQ_WIDEN = 2;
  // The rate preload leaves a few ppm where the slope saturates or the pilots
  // sit unevenly, so the timing integrator runs this much wider until lock
  localparam int TIM_ACQ_WIDEN = 4;
  localparam int DRIFT_SHIFT = 5;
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

  // Judgement limits in CPE and slope LSB (2^-16 turn). A CPE above
  // WIDEN_LIMIT (0.1 rad) puts the tracking loop back into its widest gear.
  localparam int WIDEN_LIMIT = 1024;
  localparam int HOLD_LIMIT = 4096;
  localparam int SETTLE_CPE = 2048;
  localparam int SETTLE_SLOPE = 2048;
  localparam int unsigned SETTLE_RESULTS = 2;

  // Register file
  typedef enum logic [3:0] {
    R_ZERO,
    R_IN,
    R_TMP,
    R_NCO_BASE,
    R_NCO_OUT,
    R_F_PRE,
    R_F_INT,
    R_DEROT,
    R_AFC,
    R_RATE_BASE,
    R_RATE_OUT,
    R_T_PRE,
    R_T_INT,
    R_D_PRE,
    R_D_INT,
    R_D_STEP
  } reg_e;

  localparam int unsigned NUM_REGS = 16;

  // Shift selections, resolved against the mode, the gains and the gear
  typedef enum logic [4:0] {
    SH_NONE,
    SH_FRAC,
    SH_PRE,
    SH_COARSE,
    SH_INT,
    SH_FACQ_KI,
    SH_FACQ_KP,
    SH_T_KI,
    SH_T_KP,
    SH_PRELOAD,
    SH_HALF,
    SH_QUARTER,
    SH_GUARD,
    SH_D_PRE,
    SH_D_KI,
    SH_D_KP,
    SH_D_OUT
  } shift_e;

  typedef struct packed {
    reg_e   dest;
    reg_e   x;
    reg_e   y;
    shift_e shift;
    logic   subtract;
    logic   last;
  } op_t;

  typedef enum logic [3:0] {
    PROG_NONE,
    PROG_CLEAR_ALL,
    PROG_CLEAR_ACQ,
    PROG_HANDOVER,
    PROG_HANDOVER_TUNER,
    PROG_SHIFT,
    PROG_COARSE,
    PROG_PRELOAD,
    PROG_RETRY_RATE,
    PROG_FREQ,
    PROG_ABSORB,
    PROG_TRACK,
    PROG_TIME
  } prog_e;

  localparam int unsigned STEP_W = 4;
  localparam int unsigned LONGEST_PROGRAM = 13;

  function automatic op_t make_op(reg_e dest, reg_e x, reg_e y, shift_e shift, logic subtract,
                                  logic last);
    op_t op;
    op.dest     = dest;
    op.x        = x;
    op.y        = y;
    op.shift    = shift;
    op.subtract = subtract;
    op.last     = last;
    return op;
  endfunction

  // Programs
  function automatic op_t program_op(prog_e prog, logic [STEP_W-1:0] step);
    op_t op;
    op = make_op(R_TMP, R_ZERO, R_ZERO, SH_NONE, 1'b0, 1'b1);
    case (prog)
      PROG_CLEAR_ALL, PROG_CLEAR_ACQ: begin
        case (int'(step))
          0: op = make_op(R_NCO_BASE, R_ZERO, R_ZERO, SH_NONE, 1'b0, 1'b0);
          1: op = make_op(R_NCO_OUT, R_ZERO, R_ZERO, SH_NONE, 1'b0, 1'b0);
          2: op = make_op(R_F_PRE, R_ZERO, R_ZERO, SH_NONE, 1'b0, 1'b0);
          3: op = make_op(R_F_INT, R_ZERO, R_ZERO, SH_NONE, 1'b0, 1'b0);
          4: op = make_op(R_DEROT, R_ZERO, R_ZERO, SH_NONE, 1'b0, 1'b0);
          5: op = make_op(R_D_PRE, R_ZERO, R_ZERO, SH_NONE, 1'b0, 1'b0);
          6: op = make_op(R_D_INT, R_ZERO, R_ZERO, SH_NONE, 1'b0, 1'b0);
          7: op = make_op(R_D_STEP, R_ZERO, R_ZERO, SH_NONE, 1'b0, 1'b0);
          8: op = make_op(R_T_PRE, R_ZERO, R_ZERO, SH_NONE, 1'b0, 1'b0);
          9: op = make_op(R_T_INT, R_ZERO, R_ZERO, SH_NONE, 1'b0, prog == PROG_CLEAR_ACQ);
          10: op = make_op(R_AFC, R_ZERO, R_ZERO, SH_NONE, 1'b0, 1'b0);
          11: op = make_op(R_RATE_BASE, R_ZERO, R_IN, SH_NONE, 1'b0, 1'b0);
          default: op = make_op(R_RATE_OUT, R_ZERO, R_IN, SH_NONE, 1'b0, 1'b1);
        endcase
      end
      PROG_COARSE: begin
        case (int'(step))
          0: op = make_op(R_NCO_BASE, R_NCO_BASE, R_IN, SH_COARSE, 1'b0, 1'b0);
          default: op = make_op(R_NCO_OUT, R_NCO_OUT, R_IN, SH_COARSE, 1'b0, 1'b1);
        endcase
      end
      PROG_FREQ: begin
        case (int'(step))
          0: op = make_op(R_TMP, R_F_PRE, R_IN, SH_FRAC, 1'b1, 1'b0);
          1: op = make_op(R_F_PRE, R_F_PRE, R_TMP, SH_PRE, 1'b1, 1'b0);
          2: op = make_op(R_F_INT, R_F_INT, R_F_PRE, SH_FACQ_KI, 1'b0, 1'b0);
          3: op = make_op(R_TMP, R_NCO_BASE, R_F_INT, SH_NONE, 1'b0, 1'b0);
          default: op = make_op(R_NCO_OUT, R_TMP, R_F_PRE, SH_FACQ_KP, 1'b0, 1'b1);
        endcase
      end
      // The acquisition loop hands its whole output to the base word, so the
      // NCO does not move when the CPE takes over
      PROG_ABSORB: begin
        case (int'(step))
          0: op = make_op(R_NCO_BASE, R_NCO_OUT, R_ZERO, SH_NONE, 1'b0, 1'b0);
          1: op = make_op(R_F_INT, R_ZERO, R_ZERO, SH_NONE, 1'b0, 1'b0);
          default: op = make_op(R_F_PRE, R_ZERO, R_ZERO, SH_NONE, 1'b0, 1'b1);
        endcase
      end
      // A CPE of one turn per symbol is 1/(1 + guard) carrier, so the input is
      // scaled by 1 - 2^-(5 - guard) first. The drift integrator takes that
      // error as it is. The CPE of a symbol also holds about three quarters of
      // the last derotator step, which landed near the start of its window, so
      // that part is taken off before the proportional path. Without it the
      // loop rings at wide gains.
      PROG_TRACK: begin
        case (int'(step))
          0: op = make_op(R_TMP, R_ZERO, R_IN, SH_FRAC, 1'b0, 1'b0);
          1: op = make_op(R_TMP, R_TMP, R_IN, SH_GUARD, 1'b1, 1'b0);
          2: op = make_op(R_D_INT, R_D_INT, R_TMP, SH_D_KI, 1'b0, 1'b0);
          3: op = make_op(R_TMP, R_TMP, R_D_STEP, SH_HALF, 1'b1, 1'b0);
          4: op = make_op(R_TMP, R_TMP, R_D_STEP, SH_QUARTER, 1'b1, 1'b0);
          5: op = make_op(R_TMP, R_TMP, R_D_PRE, SH_NONE, 1'b1, 1'b0);
          6: op = make_op(R_D_PRE, R_D_PRE, R_TMP, SH_D_PRE, 1'b0, 1'b0);
          7: op = make_op(R_D_STEP, R_D_INT, R_D_PRE, SH_D_KP, 1'b0, 1'b0);
          default: op = make_op(R_DEROT, R_DEROT, R_D_STEP, SH_D_OUT, 1'b0, 1'b1);
        endcase
      end
      PROG_TIME: begin
        case (int'(step))
          0: op = make_op(R_TMP, R_T_PRE, R_IN, SH_FRAC, 1'b1, 1'b0);
          1: op = make_op(R_T_PRE, R_T_PRE, R_TMP, SH_PRE, 1'b1, 1'b0);
          2: op = make_op(R_T_INT, R_T_INT, R_T_PRE, SH_T_KI, 1'b0, 1'b0);
          3: op = make_op(R_TMP, R_RATE_BASE, R_T_INT, SH_NONE, 1'b1, 1'b0);
          default: op = make_op(R_RATE_OUT, R_TMP, R_T_PRE, SH_T_KP, 1'b1, 1'b1);
        endcase
      end
      PROG_PRELOAD: begin
        case (int'(step))
          0: op = make_op(R_RATE_BASE, R_RATE_BASE, R_IN, SH_PRELOAD, 1'b1, 1'b0);
          default: op = make_op(R_RATE_OUT, R_RATE_BASE, R_ZERO, SH_NONE, 1'b0, 1'b1);
        endcase
      end
      PROG_RETRY_RATE: begin
        case (int'(step))
          0: op = make_op(R_RATE_BASE, R_ZERO, R_IN, SH_NONE, 1'b0, 1'b0);
          1: op = make_op(R_T_PRE, R_ZERO, R_ZERO, SH_NONE, 1'b0, 1'b0);
          2: op = make_op(R_T_INT, R_ZERO, R_ZERO, SH_NONE, 1'b0, 1'b0);
          default: op = make_op(R_RATE_OUT, R_RATE_BASE, R_ZERO, SH_NONE, 1'b0, 1'b1);
        endcase
      end
      PROG_SHIFT: begin
        case (int'(step))
          0: op = make_op(R_NCO_BASE, R_NCO_BASE, R_IN, SH_INT, 1'b0, 1'b0);
          default: op = make_op(R_NCO_OUT, R_NCO_OUT, R_IN, SH_INT, 1'b0, 1'b1);
        endcase
      end
      // The base word takes the whole NCO output, proportional part included,
      // so the handover itself moves no frequency
      PROG_HANDOVER, PROG_HANDOVER_TUNER: begin
        case (int'(step))
          0: op = make_op(R_NCO_OUT, R_NCO_OUT, R_IN, SH_INT, 1'b0, 1'b0);
          1: op = make_op(R_NCO_BASE, R_NCO_OUT, R_ZERO, SH_NONE, 1'b0, 1'b0);
          2: op = make_op(R_F_INT, R_ZERO, R_ZERO, SH_NONE, 1'b0, 1'b0);
          3: op = make_op(R_F_PRE, R_ZERO, R_ZERO, SH_NONE, 1'b0, 1'b0);
          4: op = make_op(R_RATE_BASE, R_RATE_BASE, R_T_INT, SH_NONE, 1'b1, 1'b0);
          5: op = make_op(R_T_INT, R_ZERO, R_ZERO, SH_NONE, 1'b0, 1'b0);
          6: op = make_op(R_AFC, R_AFC, R_NCO_BASE, SH_NONE, 1'b0, 1'b0);
          7: op = make_op(R_NCO_BASE, R_NCO_BASE, R_NCO_BASE, SH_NONE, 1'b1, 1'b0);
          default: op = make_op(R_NCO_OUT, R_NCO_BASE, R_ZERO, SH_NONE, 1'b0, 1'b1);
        endcase
        // The digital handover skips the two tuner steps
        if (prog == PROG_HANDOVER && (int'(step) == 6 || int'(step) == 7)) begin
          op = make_op(R_TMP, R_ZERO, R_ZERO, SH_NONE, 1'b0, 1'b0);
        end
      end
      default: op = make_op(R_TMP, R_ZERO, R_ZERO, SH_NONE, 1'b0, 1'b1);
    endcase
    return op;
  endfunction

  // Tracking gear
  logic [GEAR_W-1:0] gear_q;
  logic [       2:0] gear_count_q;
  logic [       3:0] track_kp;
  logic [       3:0] track_ki;
  logic [       3:0] track_pre;

  assign track_kp  = (afc_kp > KP_WIDEN[gear_q]) ? afc_kp - KP_WIDEN[gear_q] : '0;
  assign track_ki  = (afc_ki > KI_WIDEN[gear_q]) ? afc_ki - KI_WIDEN[gear_q] : '0;
  assign track_pre = PRE_GEAR[gear_q];

  // Shift amounts, positive to the left
  // Inputs convert by powers of two. One carrier is 2^23/N NCO LSB, a CPE of
  // one turn per symbol is about 2^24/N derotator LSB (we ignore the guard),
  // and a pilot phase slope of one turn per symbol is taken as 2^32/N rate
  // LSB, which assumes the two phase vectors sit about N/2.4 carriers apart.
  // Loop terms act on the pre-filter, which holds its input with FRAC fraction
  // bits, and a gain of k is a further right shift by k. The rate terms are
  // subtracted, because a positive slope asks for a lower rate word.
  logic [3:0] fft_bits;
  logic [3:0] afc_kp_acq;
  logic [3:0] afc_ki_acq;
  logic [3:0] tim_kp_used;
  logic [3:0] tim_ki_used;

  assign fft_bits   = 4'(fft_log2(mode));
  assign afc_kp_acq = (afc_kp > 4'(ACQ_WIDEN)) ? afc_kp - 4'(ACQ_WIDEN) : '0;
  assign afc_ki_acq = (afc_ki > 4'(ACQ_WIDEN)) ? afc_ki - 4'(ACQ_WIDEN) : '0;

  typedef struct packed {
    logic [3:0] log2n;
    logic [1:0] guard;
    logic [3:0] acq_kp;
    logic [3:0] acq_ki;
    logic [3:0] trk_kp;
    logic [3:0] trk_ki;
    logic [3:0] trk_pre;
    logic [3:0] tim_kp;
    logic [3:0] tim_ki;
  } gains_t;

  gains_t gains;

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

  function automatic logic signed [SHIFT_W-1:0] shift_amount(shift_e kind, gains_t g);
    // Integer arithmetic, the results fit in SHIFT_W
    /* verilator lint_off UNUSEDSIGNAL */
    int amount;
    /* verilator lint_on UNUSEDSIGNAL */
    case (kind)
      SH_FRAC:    amount = FRAC;
      SH_PRE:     amount = -PRE_SHIFT;
      SH_COARSE:  amount = FRAC + 7 - int'(g.log2n);
      SH_INT:     amount = FRAC + 23 - int'(g.log2n);
      SH_FACQ_KI: amount = 7 - int'(g.log2n) - int'(g.acq_ki);
      SH_FACQ_KP: amount = 7 - int'(g.log2n) - int'(g.acq_kp);
      SH_T_KI:    amount = 16 - int'(g.log2n) - int'(g.tim_ki);
      SH_T_KP:    amount = 16 - int'(g.log2n) - int'(g.tim_kp);
      SH_PRELOAD: amount = FRAC + 16 - int'(g.log2n);
      SH_HALF:    amount = -1;
      SH_QUARTER: amount = -2;
      SH_GUARD:   amount = FRAC - 5 + int'(g.guard);
      SH_D_PRE:   amount = -int'(g.trk_pre);
      SH_D_KI:    amount = -int'(g.trk_ki);
      SH_D_KP:    amount = -int'(g.trk_kp);
      SH_D_OUT:   amount = 8 - int'(g.log2n);
      default:    amount = 0;
    endcase
    return SHIFT_W'(amount);
  endfunction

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

  // Program sequencer
  prog_e                       prog_q;
  logic        [   STEP_W-1:0] step_q;
  logic                        issue_q;
  logic                        active_q;
  prog_e                       next_prog;
  logic signed [   LOOP_W-1:0] next_input;

  logic signed [   LOOP_W-1:0] regs_q           [NUM_REGS];
  logic signed [   LOOP_W-1:0] input_q;

  // Operand stage registers
  logic                        exec_q;
  reg_e                        exec_dest_q;
  logic                        exec_sub_q;
  logic signed [   LOOP_W-1:0] x_q;
  logic signed [   LOOP_W-1:0] y_q;

  // A new search of a retried attempt starts from a stepped rate
  logic                        retry_start;
  retry_step_e                 retry_step;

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
    end else if (pend_track_q && !tracking_q) begin
      next_prog = PROG_ABSORB;
    end else if (pend_freq_q && !tracking_q) begin
      next_prog  = PROG_FREQ;
      next_input = LOOP_W'(freq_value_q);
    end else if (pend_track_q) begin
      next_prog  = PROG_TRACK;
      next_input = LOOP_W'(track_value_q);
    end else if (pend_time_q) begin
      next_prog  = PROG_TIME;
      next_input = LOOP_W'(time_value_q);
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
        pend_time_q     <= 1'b1;
        time_value_q    <= time_slope;
        time_tracking_q <= time_tracking;
      end
      if (preload_req) begin
        pend_preload_q  <= 1'b1;
        preload_value_q <= preload_slope;
      end
      if (retry_start) begin
        pend_retry_q <= 1'b1;
        retry_step_q <= retry_step;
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
        pend_handover_q  <= 1'b0;
        pend_clear_acq_q <= 1'b1;
        tracking_q       <= 1'b0;
        gear_q           <= '0;
        gear_count_q     <= '0;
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

  // Operand stage: select, then shift left or right
  logic signed [ LOOP_W-1:0] x_value;
  logic signed [ LOOP_W-1:0] y_value;
  logic signed [SHIFT_W-1:0] y_shift;

  always_comb begin
    x_value = (current_op.x == R_IN) ? input_q : regs_q[current_op.x];
    y_value = (current_op.y == R_IN) ? input_q : regs_q[current_op.y];
    if (current_op.x == R_ZERO) x_value = '0;
    if (current_op.y == R_ZERO) y_value = '0;
    y_shift = shift_amount(current_op.shift, gains);
  end

  assign tim_kp_used = time_tracking_q ? tim_kp
                     : ((tim_kp > 4'(ACQ_WIDEN)) ? tim_kp - 4'(ACQ_WIDEN) : '0);
  assign tim_ki_used = time_tracking_q ? tim_ki
                     : ((tim_ki > 4'(TIM_ACQ_WIDEN)) ? tim_ki - 4'(TIM_ACQ_WIDEN) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_q      <= 1'b0;
      exec_dest_q <= R_TMP;
      exec_sub_q  <= 1'b0;
      x_q         <= '0;
      y_q         <= '0;
    end else begin
      exec_q      <= active_q && issue_q;
      exec_dest_q <= current_op.dest;
      exec_sub_q  <= current_op.subtract;
      x_q         <= x_value;
      y_q         <= y_shift[SHIFT_W-1] ? (y_value >>> (-y_shift)) : (y_value <<< y_shift);
    end
  end

  // Add stage and write back
  logic signed [LOOP_W-1:0] sum;
  assign sum = exec_sub_q ? x_q - y_q : x_q + y_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < NUM_REGS; r++) begin
        regs_q[r] <= '0;
      end
      regs_q[R_RATE_BASE] <= RATE_NOMINAL;
      regs_q[R_RATE_OUT]  <= RATE_NOMINAL;
      resamp_rate_load    <= 1'b0;
    end else begin
      resamp_rate_load <= 1'b0;
      if (exec_q && exec_dest_q != R_ZERO && exec_dest_q != R_IN) begin
        regs_q[exec_dest_q] <= sum;
        if (exec_dest_q == R_RATE_OUT) begin
          resamp_rate_load <= 1'b1;
        end
      end
    end
  end

  // Output words
  assign nco_freq = regs_q[R_NCO_OUT][FRAC+:NCO_W];
  assign derot_freq = regs_q[R_DEROT][FRAC+:NCO_W];
  assign afc_word = regs_q[R_AFC][FRAC+:NCO_W];
  assign resamp_rate = regs_q[R_RATE_OUT][FRAC+:RATE_W];
  assign timing_drift = regs_q[R_T_PRE][FRAC+DRIFT_SHIFT+:PHASE_W];

  // Status sums, one add per stage; a derotator LSB is half an NCO LSB
  // The fraction and the top guard bits are dropped at the outputs
  logic signed [LOOP_W-1:0] freq_partial_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [LOOP_W-1:0] freq_sum_q;
  logic signed [LOOP_W-1:0] rate_offset_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_partial_q <= '0;
      freq_sum_q     <= '0;
      rate_offset_q  <= '0;
    end else begin
      freq_partial_q <= regs_q[R_NCO_OUT] + regs_q[R_AFC];
      freq_sum_q     <= freq_partial_q + (regs_q[R_DEROT] >>> 1);
      rate_offset_q  <= regs_q[R_RATE_OUT] - RATE_NOMINAL;
    end
  end

  assign freq_total  = freq_sum_q[FRAC+:NCO_W];
  assign rate_offset = rate_offset_q[FRAC+:RATE_W];

  // Result judgement
  // Settling needs two results in a row with a small CPE while the timing
  // is settled, which it is once a slope was small or the rate preload was
  // taken, because the preload removes the measured error in one step. The
  // timing part is decided a cycle after the result, when a preload request
  // for that result has arrived. Settled then holds until a clear, the
  // integer shift or the tuner handover.
  localparam int unsigned JUDGE_W = PHASE_W + 2;

  logic                      judge_q;
  logic                      cpe_ok_q;
  logic                      slope_ok_q;
  logic                      timing_ok_q;
  logic                      timing_ok;
  logic        [        1:0] settle_count_q;
  logic signed [JUDGE_W-1:0] cpe_mean;
  logic        [JUDGE_W-1:0] cpe_abs;
  logic        [JUDGE_W-1:0] slope_abs;

  assign cpe_mean = (JUDGE_W'(signed'(result.cpe[0])) + JUDGE_W'(signed'(result.cpe[NUM_BRANCHES-1])))
                  >>> 1;
  assign cpe_abs = (cpe_mean < 0) ? JUDGE_W'(-cpe_mean) : JUDGE_W'(cpe_mean);
  assign slope_abs = (result.slope < 0) ? JUDGE_W'(-JUDGE_W'(result.slope))
                                        : JUDGE_W'(JUDGE_W'(result.slope));
  assign timing_ok = timing_ok_q || slope_ok_q || preload_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judge_q        <= 1'b0;
      cpe_ok_q       <= 1'b0;
      slope_ok_q     <= 1'b0;
      timing_ok_q    <= 1'b0;
      settle_count_q <= '0;
    end else begin
      judge_q    <= result.valid;
      cpe_ok_q   <= result.slope_valid && cpe_abs < JUDGE_W'(SETTLE_CPE);
      slope_ok_q <= result.slope_valid && slope_abs < JUDGE_W'(SETTLE_SLOPE);
      if (judge_q && !settled) begin
        timing_ok_q    <= timing_ok;
        settle_count_q <= (cpe_ok_q && timing_ok) ? settle_count_q + 1'b1 : '0;
      end
      if (clear_acq || clear_all || (handover_req && (handover_tuner || !handover_full))) begin
        timing_ok_q    <= 1'b0;
        settle_count_q <= '0;
      end
    end
  end

  assign settled = (32'(settle_count_q) >= SETTLE_RESULTS);





`ifndef SYNTHESIS
  // Assertions
  a_write_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) exec_q |-> !$past(exec_q));

  a_program_ends :
  assert property (@(posedge clk) disable iff (!rst_n) active_q |-> 32'(step_q) < LONGEST_PROGRAM);

  a_settled_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled && !clear_acq && !clear_all && !handover_req |=> settled);
`endif

endmodule
