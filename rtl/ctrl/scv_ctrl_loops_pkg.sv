// Programs and operand scaling of the loop filter datapath
package scv_ctrl_loops_pkg;

  localparam int unsigned LOOP_W = 48;
  localparam int unsigned FRAC = 8;
  localparam int unsigned SHIFT_W = 7;
  localparam int PRE_SHIFT = 2;
  localparam int unsigned STEP_W = 4;
  localparam int unsigned LONGEST_PROGRAM = 13;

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
    SH_GUARD_2,
    SH_GUARD_4,
    SH_GUARD_8,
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
    PROG_TIME,
    PROG_RATE_SHOT,
    PROG_SHOT_END
  } prog_e;

  // Gains and formats the shift amounts depend on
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

  // Programs, one operation dest = x +/- (y shifted) per step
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
          1: op = make_op(R_TMP, R_TMP, R_TMP, SH_GUARD, 1'b1, 1'b0);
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
      // Rate preload and the second rate shot. A drift of d samples per
      // symbol is a rate error of d / (N + Ng), so the drift is scaled by
      // N / (N + Ng) = 1 / (1 + x) with x = 2^(g - 5) before it goes into the
      // base word. We form (1 - x)(1 + x^2)(1 + x^4)(1 + x^8), which is
      // within x^16 of it. The symbol already framed still drifts at the old rate, so the
      // ramp predicts that drift for it, and PROG_SHOT_END takes the
      // prediction away one result later.
      PROG_PRELOAD, PROG_RATE_SHOT: begin
        case (int'(step))
          0: op = make_op(R_TMP, R_ZERO, R_IN, SH_FRAC, 1'b0, 1'b0);
          1: op = make_op(R_TMP, R_TMP, R_TMP, SH_GUARD, 1'b1, 1'b0);
          2: op = make_op(R_TMP, R_TMP, R_TMP, SH_GUARD_2, 1'b0, 1'b0);
          3: op = make_op(R_TMP, R_TMP, R_TMP, SH_GUARD_4, 1'b0, 1'b0);
          4: op = make_op(R_TMP, R_TMP, R_TMP, SH_GUARD_8, 1'b0, 1'b0);
          5: op = make_op(R_RATE_BASE, R_RATE_BASE, R_TMP, SH_PRELOAD, 1'b1, 1'b0);
          6: op = make_op(R_T_INT, R_ZERO, R_ZERO, SH_NONE, 1'b0, 1'b0);
          7: op = make_op(R_T_PRE, R_ZERO, R_IN, SH_FRAC, 1'b0, 1'b0);
          default: op = make_op(R_RATE_OUT, R_RATE_BASE, R_ZERO, SH_NONE, 1'b0, 1'b1);
        endcase
      end
      PROG_SHOT_END: op = make_op(R_T_PRE, R_ZERO, R_ZERO, SH_NONE, 1'b0, 1'b1);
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

  // Shift amounts, positive to the left
  // Inputs convert by powers of two. One carrier is 2^23/N NCO LSB, a CPE of
  // one turn per symbol is about 2^24/N derotator LSB (we ignore the guard),
  // and the timing drift of postsync, 2^-14 sample per symbol and LSB, is
  // 2^17/N rate LSB per LSB before the guard's share comes off. Loop terms act
  // on the pre-filter, which holds its input with FRAC fraction bits, and a
  // gain of k is a further right shift by k. The rate terms are subtracted,
  // because a positive drift asks for a lower rate word.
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
      SH_T_KI:    amount = 17 - int'(g.log2n) - int'(g.tim_ki);
      SH_T_KP:    amount = 17 - int'(g.log2n) - int'(g.tim_kp);
      SH_PRELOAD: amount = 17 - int'(g.log2n);
      SH_HALF:    amount = -1;
      SH_QUARTER: amount = -2;
      SH_GUARD:   amount = int'(g.guard) - 5;
      SH_GUARD_2: amount = 2 * (int'(g.guard) - 5);
      SH_GUARD_4: amount = 4 * (int'(g.guard) - 5);
      SH_GUARD_8: amount = 8 * (int'(g.guard) - 5);
      SH_D_PRE:   amount = -int'(g.trk_pre);
      SH_D_KI:    amount = -int'(g.trk_ki);
      SH_D_KP:    amount = -int'(g.trk_kp);
      SH_D_OUT:   amount = 8 - int'(g.log2n);
      default:    amount = 0;
    endcase
    return SHIFT_W'(amount);
  endfunction

endpackage
