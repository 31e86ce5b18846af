// Radix-4 butterfly with block scaling and twiddle multiply, nine cycles
//
// Four operands and the twiddles of outputs 1 to 3 enter together. In radix-2
// mode the unit computes the two 2-point butterflies (op0, op2) and (op1, op3),
// and the engine feeds unit twiddles. The sums are scaled down by 2^shift
// before the twiddle multiply, so the caller picks the shift from the headroom
// of the pass input. A butterfly enters at most every second cycle, so six
// multipliers form the twelve partial products over two cycles.
module scv_fft_bfly
  import scv_pkg::*;
  import scv_fft_twiddle_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_valid,
    input  scv_fft_word_t [3:0] operand,
    input  scv_fft_word_t [3:1] twiddle,
    input  logic                radix2,
    input  logic                inverse,
    input  logic          [1:0] shift,
    output logic                out_valid,
    output scv_fft_word_t [3:0] result
);

  // Odd, because the engine writes results in the cycles between its reads
  localparam int unsigned LATENCY = 9;
  localparam int unsigned MULTIPLIERS = 6;
  localparam int unsigned SUM1_W = FFT_W + 1;
  localparam int unsigned SUM2_W = FFT_W + 2;
  localparam int unsigned ROUND_W = FFT_W + 3;
  localparam int unsigned PROD_W = 2 * FFT_W;
  localparam int unsigned ACC_W = PROD_W + 1;

  typedef struct packed {
    logic signed [SUM1_W-1:0] re;
    logic signed [SUM1_W-1:0] im;
  } sum1_t;

  typedef struct packed {
    logic signed [SUM2_W-1:0] re;
    logic signed [SUM2_W-1:0] im;
  } sum2_t;

  typedef struct packed {
    logic signed [ROUND_W-1:0] re;
    logic signed [ROUND_W-1:0] im;
  } round_t;

  typedef struct packed {
    logic signed [PROD_W-1:0] re_re;
    logic signed [PROD_W-1:0] im_im;
    logic signed [PROD_W-1:0] re_im;
    logic signed [PROD_W-1:0] im_re;
  } prod_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] re;
    logic signed [ACC_W-1:0] im;
  } acc_t;

  function automatic logic signed [FFT_W-1:0] saturate(logic signed [ROUND_W-1:0] value);
    if (value > ROUND_W'((1 << (FFT_W - 1)) - 1)) begin
      return FFT_W'((1 << (FFT_W - 1)) - 1);
    end else if (value < -ROUND_W'(1 << (FFT_W - 1))) begin
      return FFT_W'(-(1 << (FFT_W - 1)));
    end
    return FFT_W'(value);
  endfunction

  // Stage valids
  logic [LATENCY:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-1:1], in_valid};
    end
  end

  assign out_valid = valid_q[LATENCY];

  // Mode bits travel with the data
  logic            radix2_q;
  logic            inverse_q;
  logic [3:1][1:0] shift_q;

  always_ff @(posedge clk) begin
    radix2_q  <= radix2;
    inverse_q <= inverse;
    shift_q   <= {shift_q[2:1], shift};
  end

  // Stage 1: sums and differences of operand pairs
  sum1_t         [3:0] pair_q;
  scv_fft_word_t [3:1] twiddle_q1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      pair_q[0].re <= SUM1_W'(operand[0].re) + SUM1_W'(operand[2].re);
      pair_q[0].im <= SUM1_W'(operand[0].im) + SUM1_W'(operand[2].im);
      pair_q[1].re <= SUM1_W'(operand[0].re) - SUM1_W'(operand[2].re);
      pair_q[1].im <= SUM1_W'(operand[0].im) - SUM1_W'(operand[2].im);
      pair_q[2].re <= SUM1_W'(operand[1].re) + SUM1_W'(operand[3].re);
      pair_q[2].im <= SUM1_W'(operand[1].im) + SUM1_W'(operand[3].im);
      pair_q[3].re <= SUM1_W'(operand[1].re) - SUM1_W'(operand[3].re);
      pair_q[3].im <= SUM1_W'(operand[1].im) - SUM1_W'(operand[3].im);
      twiddle_q1   <= twiddle;
    end
  end

  // Stage 2: second radix-4 level, or the radix-2 results in output order
  sum2_t         [3:0] sum_q;
  scv_fft_word_t [3:1] twiddle_q2;
  sum2_t               rot_minus;
  sum2_t               rot_plus;

  always_comb begin
    // (a - c) - j(b - d) and (a - c) + j(b - d)
    rot_minus.re = SUM2_W'(pair_q[1].re) + SUM2_W'(pair_q[3].im);
    rot_minus.im = SUM2_W'(pair_q[1].im) - SUM2_W'(pair_q[3].re);
    rot_plus.re  = SUM2_W'(pair_q[1].re) - SUM2_W'(pair_q[3].im);
    rot_plus.im  = SUM2_W'(pair_q[1].im) + SUM2_W'(pair_q[3].re);
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      twiddle_q2 <= twiddle_q1;
      if (radix2_q) begin
        sum_q[0].re <= SUM2_W'(pair_q[0].re);
        sum_q[0].im <= SUM2_W'(pair_q[0].im);
        sum_q[1].re <= SUM2_W'(pair_q[2].re);
        sum_q[1].im <= SUM2_W'(pair_q[2].im);
        sum_q[2].re <= SUM2_W'(pair_q[1].re);
        sum_q[2].im <= SUM2_W'(pair_q[1].im);
        sum_q[3].re <= SUM2_W'(pair_q[3].re);
        sum_q[3].im <= SUM2_W'(pair_q[3].im);
      end else begin
        sum_q[0].re <= SUM2_W'(pair_q[0].re) + SUM2_W'(pair_q[2].re);
        sum_q[0].im <= SUM2_W'(pair_q[0].im) + SUM2_W'(pair_q[2].im);
        sum_q[2].re <= SUM2_W'(pair_q[0].re) - SUM2_W'(pair_q[2].re);
        sum_q[2].im <= SUM2_W'(pair_q[0].im) - SUM2_W'(pair_q[2].im);
        sum_q[1]    <= inverse_q ? rot_plus : rot_minus;
        sum_q[3]    <= inverse_q ? rot_minus : rot_plus;
      end
    end
  end

  // Stage 3: rounding offset for the block shift
  round_t        [        3:0] rounded_q;
  scv_fft_word_t [        3:1] twiddle_q3;
  logic          [ROUND_W-1:0] round_bit;

  assign round_bit = (shift_q[2] == 2'd0) ? '0 : ROUND_W'(1) << (shift_q[2] - 2'd1);

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      twiddle_q3 <= twiddle_q2;
      for (int j = 0; j < 4; j++) begin
        rounded_q[j].re <= ROUND_W'(sum_q[j].re) + round_bit;
        rounded_q[j].im <= ROUND_W'(sum_q[j].im) + round_bit;
      end
    end
  end

  // Stage 4: shift and saturate to the word width
  scv_fft_word_t [3:0] scaled_q;
  scv_fft_word_t [3:1] twiddle_q4;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      twiddle_q4 <= twiddle_q3;
      for (int j = 0; j < 4; j++) begin
        scaled_q[j].re <= saturate(rounded_q[j].re >>> shift_q[3]);
        scaled_q[j].im <= saturate(rounded_q[j].im >>> shift_q[3]);
      end
    end
  end

  // Stages 5 and 6: partial products, output 1 and half of output 2 in the
  // first cycle, the rest of output 2 and output 3 in the second
  prod_t         [       3:1] product_q;
  scv_fft_word_t              through_q5;
  scv_fft_word_t              through_q6;
  logic                       second_half;
  logic signed   [ FFT_W-1:0] mul_a       [MULTIPLIERS];
  logic signed   [ FFT_W-1:0] mul_b       [MULTIPLIERS];
  logic signed   [PROD_W-1:0] mul_p       [MULTIPLIERS];

  assign second_half = valid_q[5];

  always_comb begin
    if (!second_half) begin
      mul_a = '{
          scaled_q[1].re,
          scaled_q[1].im,
          scaled_q[1].re,
          scaled_q[1].im,
          scaled_q[2].re,
          scaled_q[2].im
      };
      mul_b = '{
          twiddle_q4[1].re,
          twiddle_q4[1].im,
          twiddle_q4[1].im,
          twiddle_q4[1].re,
          twiddle_q4[2].re,
          twiddle_q4[2].im
      };
    end else begin
      mul_a = '{
          scaled_q[2].re,
          scaled_q[2].im,
          scaled_q[3].re,
          scaled_q[3].im,
          scaled_q[3].re,
          scaled_q[3].im
      };
      mul_b = '{
          twiddle_q4[2].im,
          twiddle_q4[2].re,
          twiddle_q4[3].re,
          twiddle_q4[3].im,
          twiddle_q4[3].im,
          twiddle_q4[3].re
      };
    end
    for (int m = 0; m < MULTIPLIERS; m++) begin
      mul_p[m] = mul_a[m] * mul_b[m];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      through_q5         <= scaled_q[0];
      product_q[1].re_re <= mul_p[0];
      product_q[1].im_im <= mul_p[1];
      product_q[1].re_im <= mul_p[2];
      product_q[1].im_re <= mul_p[3];
      product_q[2].re_re <= mul_p[4];
      product_q[2].im_im <= mul_p[5];
    end
    if (valid_q[5]) begin
      through_q6         <= through_q5;
      product_q[2].re_im <= mul_p[0];
      product_q[2].im_re <= mul_p[1];
      product_q[3].re_re <= mul_p[2];
      product_q[3].im_im <= mul_p[3];
      product_q[3].re_im <= mul_p[4];
      product_q[3].im_re <= mul_p[5];
    end
  end

  // Stage 7: complex product
  acc_t          [3:1] acc_q;
  scv_fft_word_t       through_q7;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      through_q7 <= through_q6;
      for (int j = 1; j < 4; j++) begin
        acc_q[j].re <= ACC_W'(product_q[j].re_re) - ACC_W'(product_q[j].im_im);
        acc_q[j].im <= ACC_W'(product_q[j].re_im) + ACC_W'(product_q[j].im_re);
      end
    end
  end

  // Stage 8: round the product back to the word width
  logic signed   [ROUND_W-1:0] product_re        [3:1];
  logic signed   [ROUND_W-1:0] product_im        [3:1];
  round_t        [        3:1] rounded_product_q;
  scv_fft_word_t               through_q8;

  always_comb begin
    for (int j = 1; j < 4; j++) begin
      product_re[j] = ROUND_W'(acc_q[j].re >>> TWIDDLE_FRAC) + ROUND_W'(acc_q[j].re[TWIDDLE_FRAC-1]);
      product_im[j] = ROUND_W'(acc_q[j].im >>> TWIDDLE_FRAC) + ROUND_W'(acc_q[j].im[TWIDDLE_FRAC-1]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[7]) begin
      through_q8 <= through_q7;
      for (int j = 1; j < 4; j++) begin
        rounded_product_q[j].re <= product_re[j];
        rounded_product_q[j].im <= product_im[j];
      end
    end
  end

  // Stage 9: saturate
  always_ff @(posedge clk) begin
    if (valid_q[8]) begin
      result[0] <= through_q8;
      for (int j = 1; j < 4; j++) begin
        result[j].re <= saturate(rounded_product_q[j].re);
        result[j].im <= saturate(rounded_product_q[j].im);
      end
    end
  end

`ifndef SYNTHESIS
  a_two_cycle_issue :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid)
  else $error("scv_fft_bfly: butterflies closer than two cycles share the multipliers");
`endif

endmodule
