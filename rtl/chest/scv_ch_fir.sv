// Frequency interpolator for one branch: real coefficients over the taps of
// the pilot grid, one multiply per stage, then a three-level adder tree.
module scv_ch_fir
  import scv_pkg::*;
  import scv_fi_coeff_pkg::*;
(
    input  logic                                     clk,
    input  scv_chan_val_t [FI_TAPS-1:0]              taps,
    input  logic          [FI_TAPS-1:0][COEFF_W-1:0] coeff,
    output scv_chan_val_t                            h
);

  localparam int unsigned PROD_W = CHAN_W + COEFF_W;
  localparam int unsigned SUM_W = PROD_W + 3;

  logic signed [PROD_W-1:0] prod_re[FI_TAPS];
  logic signed [PROD_W-1:0] prod_im[FI_TAPS];

  // Products
  always_ff @(posedge clk) begin
    for (int i = 0; i < FI_TAPS; i++) begin
      prod_re[i] <= taps[i].re * $signed(coeff[i]);
      prod_im[i] <= taps[i].im * $signed(coeff[i]);
    end
  end

  // Adder tree
  logic signed [SUM_W-1:0] pair_re  [FI_TAPS/2];
  logic signed [SUM_W-1:0] pair_im  [FI_TAPS/2];
  logic signed [SUM_W-1:0] quad_re  [FI_TAPS/4];
  logic signed [SUM_W-1:0] quad_im  [FI_TAPS/4];
  logic signed [SUM_W-1:0] total_re;
  logic signed [SUM_W-1:0] total_im;

  always_ff @(posedge clk) begin
    for (int i = 0; i < FI_TAPS / 2; i++) begin
      pair_re[i] <= SUM_W'(prod_re[2*i]) + SUM_W'(prod_re[2*i+1]);
      pair_im[i] <= SUM_W'(prod_im[2*i]) + SUM_W'(prod_im[2*i+1]);
    end
    for (int i = 0; i < FI_TAPS / 4; i++) begin
      quad_re[i] <= pair_re[2*i] + pair_re[2*i+1];
      quad_im[i] <= pair_im[2*i] + pair_im[2*i+1];
    end
    total_re <= quad_re[0] + quad_re[1] + (SUM_W'(1) <<< (COEFF_FRAC - 1));
    total_im <= quad_im[0] + quad_im[1] + (SUM_W'(1) <<< (COEFF_FRAC - 1));
  end

  // Scale and saturate
  // The fraction below COEFF_FRAC was consumed by the rounding constant
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [CHAN_W-1:0] saturate(logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-COEFF_FRAC-1:0] scaled;
    scaled = value[SUM_W-1:COEFF_FRAC];
    if (scaled > (SUM_W - COEFF_FRAC)'((1 << (CHAN_W - 1)) - 1)) begin
      return CHAN_W'((1 << (CHAN_W - 1)) - 1);
    end else if (scaled < -(SUM_W - COEFF_FRAC)'(1 << (CHAN_W - 1))) begin
      return -CHAN_W'(1 << (CHAN_W - 1));
    end
    return CHAN_W'(scaled);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    h.re <= saturate(total_re);
    h.im <= saturate(total_im);
  end

endmodule
