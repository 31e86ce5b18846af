// Phase slope and common-phase jump of a symbol from its pilot angles
//
// The half-band slope wraps at half a turn, which an 8K symbol reaches at
// about 117 ppm of clock offset. The quarter bands are a quarter band apart,
// so their weighted differences reach twice as far and pick the turn to add,
// and the result saturates at the PHASE_W range. The span adds the three
// quarter steps, which gives the turn from the lowest to the highest quarter
// without a wrap up to about two samples of drift. A frequency step inside a
// window spoils that symbol and the pilots that chest would interpolate from
// it, so we also flag a symbol whose combined CPE moves by more than
// JUMP_FLOOR plus three times the running mean of such moves.
module scv_ps_phase
  import scv_pkg::*;
  import scv_cordic_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Branch CPEs, the whole band, then the upper and lower half and the four quarters
    input logic [NUM_BRANCHES+6:0][ANGLE_W-1:0] angles,

    // judge: the angles are final, judge_ok: they compare with the previous
    // symbol; close: the symbol's result leaves, close_ok: it compared
    input logic judge,
    input logic judge_ok,
    input logic close,
    input logic close_ok,

    output logic signed [PHASE_W-1:0] slope,
    output logic signed [PHASE_W+1:0] span,
    output logic                      jumped
);

  // Phase slope
  localparam int unsigned WIDE_W = ANGLE_W + 3;
  localparam logic signed [WIDE_W-1:0] TURN = WIDE_W'(1) <<< ANGLE_W;
  localparam logic signed [WIDE_W-1:0] SLOPE_MAX = (WIDE_W'(1) <<< (ANGLE_W - 1)) - 1;

  logic signed [ANGLE_W-1:0] slope_half;
  logic signed [ANGLE_W-1:0] slope_d10;
  logic signed [ANGLE_W-1:0] slope_d21;
  logic signed [ANGLE_W-1:0] slope_d32;
  logic signed [ WIDE_W-1:0] slope_quarters;
  logic signed [ WIDE_W-1:0] slope_gap;
  logic signed [ WIDE_W-1:0] slope_unwrapped;
  logic signed [ WIDE_W-1:0] slope_clamped;
  logic signed [ WIDE_W-1:0] span_sum;

  assign slope_half = angles[NUM_BRANCHES+1] - angles[NUM_BRANCHES+2];
  assign slope_d10  = angles[NUM_BRANCHES+4] - angles[NUM_BRANCHES+3];
  assign slope_d21  = angles[NUM_BRANCHES+5] - angles[NUM_BRANCHES+4];
  assign slope_d32  = angles[NUM_BRANCHES+6] - angles[NUM_BRANCHES+5];

  always_ff @(posedge clk) begin
    slope_quarters <= (WIDE_W'(slope_d10) + (WIDE_W'(slope_d21) <<< 1) + WIDE_W'(slope_d32)) >>> 1;
    slope_gap <= slope_quarters - WIDE_W'(slope_half);
    if (slope_gap > (TURN >>> 1)) begin
      slope_unwrapped <= WIDE_W'(slope_half) + TURN;
    end else if (slope_gap < -(TURN >>> 1)) begin
      slope_unwrapped <= WIDE_W'(slope_half) - TURN;
    end else begin
      slope_unwrapped <= WIDE_W'(slope_half);
    end
    if (slope_unwrapped > SLOPE_MAX) begin
      slope_clamped <= SLOPE_MAX;
    end else if (slope_unwrapped < -SLOPE_MAX) begin
      slope_clamped <= -SLOPE_MAX;
    end else begin
      slope_clamped <= slope_unwrapped;
    end
    slope <= PHASE_W'(slope_clamped >>> (ANGLE_W - PHASE_W));
    span_sum <= WIDE_W'(slope_d10) + WIDE_W'(slope_d21) + WIDE_W'(slope_d32);
    span <= (PHASE_W + 2)'(span_sum >>> (ANGLE_W - PHASE_W));
  end

  // Common-phase jump
  // The whole-band angle is final several vectors before judge, so the chain
  // below has settled by then. It weighs each branch by its pilot power, so a
  // branch without signal does not turn it.
  localparam int unsigned JUDGE_W = PHASE_W + 2;
  localparam int JUMP_FLOOR = 256;
  localparam int JUMP_START = 512;

  logic signed [PHASE_W-1:0] cpe_q;
  logic signed [PHASE_W-1:0] cpe_prev_q;
  logic                      cpe_prev_ok_q;
  logic        [JUDGE_W-1:0] jump_q;
  logic        [JUDGE_W-1:0] jump_mean_q;
  logic        [JUDGE_W+1:0] jump_limit_q;
  logic signed [PHASE_W-1:0] jump_diff;
  logic        [JUDGE_W-1:0] jump_seen;

  assign jump_diff = cpe_q - cpe_prev_q;

  // A jumped symbol moves the running mean as if it had just reached the
  // limit, so the loop's own corrections in the next symbols are not all
  // taken for further jumps
  assign jump_seen = jumped ? JUDGE_W'(jump_limit_q) : jump_q;

  always_ff @(posedge clk) begin
    cpe_q <= PHASE_W'(angles[NUM_BRANCHES] >> (ANGLE_W - PHASE_W));
    jump_q <= (jump_diff < 0) ? -JUDGE_W'(jump_diff) : JUDGE_W'(jump_diff);
    jump_limit_q <= (JUDGE_W + 2)'(JUMP_FLOOR) + ((JUDGE_W + 2)'(jump_mean_q) << 1)
                  + (JUDGE_W + 2)'(jump_mean_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jumped        <= 1'b0;
      cpe_prev_q    <= '0;
      cpe_prev_ok_q <= 1'b0;
      jump_mean_q   <= JUDGE_W'(JUMP_START);
    end else begin
      if (judge) begin
        jumped <= judge_ok && cpe_prev_ok_q && ((JUDGE_W + 2)'(jump_q) > jump_limit_q);
      end
      if (close) begin
        cpe_prev_q    <= cpe_q;
        cpe_prev_ok_q <= close_ok;
        if (!close_ok || !cpe_prev_ok_q) begin
          jump_mean_q <= JUDGE_W'(JUMP_START);
        end else begin
          jump_mean_q <= jump_mean_q + JUDGE_W'((signed'(jump_seen) - signed'(jump_mean_q)) >>> 2);
        end
      end
    end
  end

endmodule
