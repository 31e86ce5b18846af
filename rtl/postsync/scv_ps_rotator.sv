// Pipelined CORDIC rotation of one complex value, gain-corrected and rounded
// to the cell format. The input carries FRAC fractional bits below a cell LSB.
module scv_ps_rotator
  import scv_cordic_pkg::*;
#(
    parameter int unsigned IN_W  = 20,
    parameter int unsigned FRAC  = 4,
    parameter int unsigned OUT_W = 12
) (
    input  logic                      clk,
    input  logic signed [   IN_W-1:0] in_re,
    input  logic signed [   IN_W-1:0] in_im,
    input  logic        [ANGLE_W-1:0] angle,
    output logic signed [  OUT_W-1:0] out_re,
    output logic signed [  OUT_W-1:0] out_im
);

  localparam int unsigned W = IN_W + 2;
  localparam int unsigned GAIN_FRAC = 16;
  // 0.607253 in Q16, the inverse CORDIC gain for 18 stages
  localparam logic [GAIN_FRAC:0] INV_GAIN = 17'd39797;
  localparam int unsigned PROD_W = W + GAIN_FRAC + 2;
  localparam logic [ANGLE_W-1:0] QUARTER = ANGLE_W'(1) << (ANGLE_W - 2);

  logic signed [      W-1:0] x_q[CORDIC_STAGES+1];
  logic signed [      W-1:0] y_q[CORDIC_STAGES+1];
  logic signed [ANGLE_W-1:0] z_q[CORDIC_STAGES+1];

  // Quadrant pre-rotation
  always_ff @(posedge clk) begin
    if (!angle[ANGLE_W-1] && (angle >= QUARTER)) begin
      x_q[0] <= -W'(in_im);
      y_q[0] <= W'(in_re);
      z_q[0] <= angle - QUARTER;
    end else if (angle[ANGLE_W-1] && (angle < (ANGLE_W'(0) - QUARTER))) begin
      x_q[0] <= W'(in_im);
      y_q[0] <= -W'(in_re);
      z_q[0] <= angle + QUARTER;
    end else begin
      x_q[0] <= W'(in_re);
      y_q[0] <= W'(in_im);
      z_q[0] <= angle;
    end
  end

  // Micro-rotations
  for (genvar i = 0; i < CORDIC_STAGES; i++) begin : g_stage
    always_ff @(posedge clk) begin
      if (!z_q[i][ANGLE_W-1]) begin
        x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
        y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
        z_q[i+1] <= z_q[i] - ATAN_TABLE[i];
      end else begin
        x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
        y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
        z_q[i+1] <= z_q[i] + ATAN_TABLE[i];
      end
    end
  end

  // Gain correction
  logic signed [PROD_W-1:0] re_prod;
  logic signed [PROD_W-1:0] im_prod;

  always_ff @(posedge clk) begin
    re_prod <= PROD_W'(x_q[CORDIC_STAGES]) * $signed({1'b0, INV_GAIN});
    im_prod <= PROD_W'(y_q[CORDIC_STAGES]) * $signed({1'b0, INV_GAIN});
  end

  // Round and saturate
  localparam int unsigned DROP = GAIN_FRAC + FRAC;
  localparam logic signed [PROD_W-1:0] ROUND = PROD_W'(1) <<< (DROP - 1);
  localparam logic signed [PROD_W-DROP-1:0] OUT_MAX = (PROD_W - DROP)'((1 << (OUT_W - 1)) - 1);
  localparam logic signed [PROD_W-DROP-1:0] OUT_MIN = -(PROD_W - DROP)'(1 << (OUT_W - 1));

  // Rounding is registered on its own, the saturation follows. The bits
  // below DROP only carry the rounding.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PROD_W-1:0] re_rounded;
  logic signed [PROD_W-1:0] im_rounded;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    re_rounded <= re_prod + ROUND;
    im_rounded <= im_prod + ROUND;
  end

  function automatic logic signed [OUT_W-1:0] saturate(logic signed [PROD_W-DROP-1:0] scaled);
    if (scaled > OUT_MAX) begin
      return OUT_W'(OUT_MAX);
    end else if (scaled < OUT_MIN) begin
      return OUT_W'(OUT_MIN);
    end
    return OUT_W'(scaled);
  endfunction

  always_ff @(posedge clk) begin
    out_re <= saturate(re_rounded[PROD_W-1:DROP]);
    out_im <= saturate(im_rounded[PROD_W-1:DROP]);
  end

endmodule
