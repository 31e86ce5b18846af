// Rotation of the channel values of every branch by one phase, from a
// quarter-wave sine table and one complex multiply per branch.
module scv_ch_rotate
  import scv_pkg::*;
  import scv_sine_pkg::*;
#(
    localparam int unsigned TURN_W = SINE_ADDR_W + 2
) (
    input  logic                             clk,
    // Turns, 2^TURN_W to the full circle
    input  logic          [      TURN_W-1:0] phase,
    input  scv_chan_val_t [NUM_BRANCHES-1:0] in_h,
    output scv_chan_val_t [NUM_BRANCHES-1:0] out_h
);

  localparam int unsigned PROD_W = CHAN_W + SINE_W;
  localparam int unsigned SUM_W = PROD_W + 1;

  // Table points sit half a step above the phase, a fixed offset of 2 pi / 2^(TURN_W+1)
  function automatic logic signed [SINE_W-1:0] sine(logic [TURN_W-1:0] turn);
    logic [SINE_ADDR_W-1:0] address;
    address = turn[SINE_ADDR_W] ? ~turn[SINE_ADDR_W-1:0] : turn[SINE_ADDR_W-1:0];
    return turn[TURN_W-1] ? -$signed(SINE_QUARTER[address]) : $signed(SINE_QUARTER[address]);
  endfunction

  // Table lookup
  logic signed   [      SINE_W-1:0] sin_q;
  logic signed   [      SINE_W-1:0] cos_q;
  scv_chan_val_t [NUM_BRANCHES-1:0] value_q;

  always_ff @(posedge clk) begin
    sin_q   <= sine(phase);
    cos_q   <= sine(phase + TURN_W'(1 << SINE_ADDR_W));
    value_q <= in_h;
  end

  // Products
  logic signed [NUM_BRANCHES-1:0][PROD_W-1:0] re_cos;
  logic signed [NUM_BRANCHES-1:0][PROD_W-1:0] im_sin;
  logic signed [NUM_BRANCHES-1:0][PROD_W-1:0] re_sin;
  logic signed [NUM_BRANCHES-1:0][PROD_W-1:0] im_cos;

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      re_cos[b] <= value_q[b].re * cos_q;
      im_sin[b] <= value_q[b].im * sin_q;
      re_sin[b] <= value_q[b].re * sin_q;
      im_cos[b] <= value_q[b].im * cos_q;
    end
  end

  // Sums with rounding
  logic signed [NUM_BRANCHES-1:0][SUM_W-1:0] sum_re;
  logic signed [NUM_BRANCHES-1:0][SUM_W-1:0] sum_im;

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      sum_re[b] <= SUM_W'($signed(
          re_cos[b]
      )) - SUM_W'($signed(
          im_sin[b]
      )) + SUM_W'(1 << (SINE_FRAC - 1));
      sum_im[b] <= SUM_W'($signed(
          re_sin[b]
      )) + SUM_W'($signed(
          im_cos[b]
      )) + SUM_W'(1 << (SINE_FRAC - 1));
    end
  end

  // The fraction below SINE_FRAC only feeds the rounding constant
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [CHAN_W-1:0] saturate(logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-SINE_FRAC-1:0] scaled;
    scaled = value[SUM_W-1:SINE_FRAC];
    if (scaled > (SUM_W - SINE_FRAC)'((1 << (CHAN_W - 1)) - 1)) begin
      return CHAN_W'((1 << (CHAN_W - 1)) - 1);
    end else if (scaled < -(SUM_W - SINE_FRAC)'(1 << (CHAN_W - 1))) begin
      return -CHAN_W'(1 << (CHAN_W - 1));
    end
    return CHAN_W'(scaled);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      out_h[b].re <= saturate($signed(sum_re[b]));
      out_h[b].im <= saturate($signed(sum_im[b]));
    end
  end

endmodule
