// Slow level normalization after the channel filter and notches.
//
// The output is y = g x, and g follows g += g (target - (|y.re| + |y.im|)) 2^-24.
// This first-order loop has a time constant of about 2^24 / target samples (0.28 ms
// at the 2x rate for the reset value), so it follows fading but leaves the gain
// steady across a symbol to within a fraction of a percent. The reset target of
// 3268 puts the RMS of each component near 2^11, the level that the postsync
// rescale of the FFT output assumes, and leaves 24 dB of headroom to full scale.
module scv_r2c_level
  import scv_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             enable,
    input  logic      [11:0] target,
    input  logic             in_valid,
    input  scv_cplx_t        in_value,
    input  logic             in_blank,
    output logic             out_valid,
    output scv_cplx_t        out_value
);

  localparam int unsigned GAIN_BITS = 18;
  localparam int unsigned GAIN_FRAC = 12;
  localparam int unsigned GAIN_EXTRA = 8;
  localparam int unsigned STATE_W = GAIN_BITS + GAIN_EXTRA;
  localparam int unsigned LOOP_SHIFT = 24 - GAIN_EXTRA;
  localparam int unsigned ERR_W = SAMPLE_W + 2;
  localparam int unsigned PROD_W = GAIN_BITS + ERR_W + 1;
  localparam int unsigned MAG_W = SAMPLE_W + 1;
  localparam logic [STATE_W-1:0] GAIN_ONE = STATE_W'(1) << (GAIN_FRAC + GAIN_EXTRA);
  localparam logic [STATE_W-1:0] GAIN_MIN = STATE_W'(1) << (GAIN_FRAC + GAIN_EXTRA - 6);
  localparam logic [STATE_W-1:0] GAIN_MAX = {STATE_W{1'b1}} - ((STATE_W)'(1) << GAIN_EXTRA);
  localparam logic signed [PROD_W-1:0] ROUND = PROD_W'(1) << (GAIN_FRAC - 1);

  // Timeline after each input sample
  localparam int unsigned T_MUL_RE = 0;
  localparam int unsigned T_MUL_IM = 1;
  localparam int unsigned T_ROUND_RE = 2;
  localparam int unsigned T_ROUND_IM = 3;
  localparam int unsigned T_SAT_IM = 4;
  localparam int unsigned T_OUT = 5;
  localparam int unsigned T_ERR = 6;
  localparam int unsigned T_MUL_LOOP = 7;
  localparam int unsigned T_DELTA = 9;
  localparam int unsigned T_SUM = 10;
  localparam int unsigned T_CLAMP = 11;
  localparam int unsigned TICKS = 12;

  logic [TICKS-1:0] tick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick <= '0;
    end else if (!enable) begin
      tick <= '0;
    end else begin
      tick <= {tick[TICKS-2:0], in_valid};
    end
  end

  scv_cplx_t                   x;
  logic                        x_blank;
  logic        [  STATE_W-1:0] gain;
  logic        [GAIN_BITS-1:0] gain_top;
  logic signed [    ERR_W-1:0] error;

  assign gain_top = gain[STATE_W-1-:GAIN_BITS];

  logic signed [SAMPLE_W-1:0] x_re;
  logic signed [SAMPLE_W-1:0] x_im;

  assign x_re = x.re;
  assign x_im = x.im;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      x       <= in_value;
      x_blank <= in_blank;
    end
  end

  // One multiplier: x.re g, x.im g, then g times the level error
  logic signed [ERR_W-1:0]   operand_data;
  logic signed [GAIN_BITS:0]    operand_gain;
  logic signed [PROD_W-1:0]  product;
  logic signed [PROD_W-GAIN_FRAC-1:0] rounded;

  always_ff @(posedge clk) begin
    case (1'b1)
      tick[T_MUL_RE]: operand_data <= ERR_W'(x_re);
      tick[T_MUL_IM]: operand_data <= ERR_W'(x_im);
      tick[T_MUL_LOOP]: operand_data <= error;
      default: ;
    endcase
    operand_gain <= $signed({1'b0, gain_top});
    product      <= PROD_W'(operand_data) * PROD_W'(operand_gain);
  end

  // Saturate when the bits above the sample width disagree with its sign
  function automatic logic signed [SAMPLE_W-1:0] saturate(logic [PROD_W-GAIN_FRAC-1:0] whole);
    if (whole[PROD_W-GAIN_FRAC-1:SAMPLE_W-1] == '0 || whole[PROD_W-GAIN_FRAC-1:SAMPLE_W-1] == '1) begin
      return whole[SAMPLE_W-1:0];
    end
    return whole[PROD_W-GAIN_FRAC-1] ? {1'b1, {(SAMPLE_W - 1){1'b0}}} : {1'b0, {(SAMPLE_W - 1){1'b1}}};
  endfunction

  function automatic logic [SAMPLE_W-1:0] magnitude(logic signed [SAMPLE_W-1:0] value);
    return value[SAMPLE_W-1] ? $unsigned(-value) : $unsigned(value);
  endfunction

  scv_cplx_t             y;
  logic      [MAG_W-1:0] y_mag;

  always_ff @(posedge clk) begin
    if (tick[T_ROUND_RE] || tick[T_ROUND_IM]) begin
      rounded <= (PROD_W - GAIN_FRAC)'((product + ROUND) >>> GAIN_FRAC);
    end
    if (tick[T_ROUND_IM]) begin
      y.re <= saturate(rounded);
    end
    if (tick[T_SAT_IM]) begin
      y.im <= saturate(rounded);
    end
    if (tick[T_OUT]) begin
      y_mag <= MAG_W'(magnitude(y.re)) + MAG_W'(magnitude(y.im));
    end
    if (tick[T_ERR]) begin
      error <= ERR_W'(target) - ERR_W'(y_mag);
    end
  end

  // Gain update, clamped to 1/64 .. 64. Blanked samples are zero, so they leave the gain alone.
  logic signed [STATE_W+1:0] gain_delta;
  logic signed [STATE_W+1:0] gain_sum;

  always_ff @(posedge clk) begin
    if (tick[T_DELTA]) begin
      gain_delta <= (STATE_W + 2)'(product >>> LOOP_SHIFT);
    end
    if (tick[T_SUM]) begin
      gain_sum <= $signed({2'b00, gain}) + gain_delta;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain <= GAIN_ONE;
    end else if (!enable) begin
      gain <= GAIN_ONE;
    end else if (tick[T_CLAMP] && !x_blank) begin
      if (gain_sum < $signed({2'b00, GAIN_MIN})) begin
        gain <= GAIN_MIN;
      end else if (gain_sum > $signed({2'b00, GAIN_MAX})) begin
        gain <= GAIN_MAX;
      end else begin
        gain <= STATE_W'(gain_sum);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= tick[T_SAT_IM] && enable;
    end
  end

  always_ff @(posedge clk) begin
    if (tick[T_SAT_IM]) begin
      out_value.re <= y.re;
      out_value.im <= saturate(rounded);
    end
  end

`ifndef SYNTHESIS
  // Samples at least TICKS cycles apart
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid [* TICKS - 1])
  else $error("scv_r2c_level: input samples closer than %0d cycles", TICKS);
`endif

endmodule
