// Adaptive complex notch for one narrowband co-channel carrier.
//
// The notch is e[n] = x[n] - a (x[n-1] - rho e[n-1]) with a = exp(j theta), and theta
// steps along the sign of the gradient of |e|^2, which is sign(Im(conj(e) x)). It locks
// when it removes 1/16 of the input level, which catches a CW down to about 6 dB below
// the wanted signal, and only a locked notch passes its own output on.
module scv_r2c_notch
  import scv_pkg::*;
  import scv_sine_pkg::SINE_ADDR_W;
  import scv_sine_pkg::SINE_W;
  import scv_sine_pkg::SINE_QUARTER;
#(
    parameter int unsigned POLE_SHIFT   = 7,
    parameter int unsigned STEP_ACQUIRE = 1 << 12,
    parameter int unsigned STEP_TRACK   = 1 << 4,
    parameter int unsigned LEVEL_SHIFT  = 8
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      enable,
    input  logic      in_valid,
    input  scv_cplx_t in_value,
    input  logic      in_blank,
    output logic      out_valid,
    output scv_cplx_t out_value,
    output logic      out_blank,
    output logic      locked
);

  localparam int unsigned FRAC = 2;
  localparam int unsigned E_W = SAMPLE_W + 1 + FRAC;
  localparam int unsigned U_W = E_W + 1;
  localparam int unsigned PHASE_IDX_W = SINE_ADDR_W + 2;
  localparam int unsigned TRIG_W = SINE_W + 1;
  localparam int unsigned PROD_W = U_W + TRIG_W;
  localparam int unsigned ACC_W = PROD_W + 1;
  localparam int unsigned MAG_W = SAMPLE_W + 1;
  localparam int unsigned LEVEL_W = MAG_W + LEVEL_SHIFT;
  localparam logic signed [ACC_W-1:0] ROUND = ACC_W'(1) << (SINE_W - 2);
  localparam int unsigned SETTLE_W = LEVEL_SHIFT + 2;

  // Timeline after each input sample, one bit per cycle
  localparam int unsigned T_SIN = 0;
  localparam int unsigned T_COS = 1;
  localparam int unsigned T_COS_DATA = 2;
  localparam int unsigned T_FINE0 = 3;
  localparam int unsigned T_FINE1 = 4;
  localparam int unsigned T_MUL0 = 7;
  localparam int unsigned T_MUL1 = 8;
  localparam int unsigned T_MUL2 = 9;
  localparam int unsigned T_MUL3 = 10;
  localparam int unsigned T_ROUND = 13;
  localparam int unsigned T_ERROR = 14;
  localparam int unsigned T_MUL4 = 15;
  localparam int unsigned T_MUL5 = 16;
  localparam int unsigned T_GRAD = 18;
  // The next sample can start before this step lands, so the loop may run one
  // sample late, which is harmless at these step sizes
  localparam int unsigned T_STEP = 19;
  localparam int unsigned TICKS = 20;
  localparam int unsigned SPACING = 16;

  // Fine angle: theta minus the table point, in 2^-29 rad (3217 / 2^9 is 2 pi)
  localparam int unsigned FINE_W = U_W;
  localparam int unsigned FINE_SHIFT = 29;
  localparam logic signed [15:0] TWO_PI_Q9 = 16'sd3217;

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

  // Sample and notch state
  scv_cplx_t                  x;
  logic                       x_blank;
  logic signed [     E_W-1:0] prev_x_re;
  logic signed [     E_W-1:0] prev_x_im;
  logic signed [     E_W-1:0] prev_e_re;
  logic signed [     E_W-1:0] prev_e_im;
  logic signed [     E_W-1:0] e_re;
  logic signed [     E_W-1:0] e_im;
  logic        [   NCO_W-1:0] theta;
  logic                       grad_negative;
  logic                       grad_zero;

  logic signed [SAMPLE_W-1:0] x_re;
  logic signed [SAMPLE_W-1:0] x_im;

  assign x_re = x.re;
  assign x_im = x.im;

  // The gradient products run after the next sample may have arrived, so they use a copy
  logic signed [SAMPLE_W-1:0] grad_x_re;
  logic signed [SAMPLE_W-1:0] grad_x_im;

  always_ff @(posedge clk) begin
    if (tick[T_ERROR]) begin
      grad_x_re <= x_re;
      grad_x_im <= x_im;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      x       <= in_value;
      x_blank <= in_blank;
    end
  end

  // u = x[n-1] - rho e[n-1]
  logic signed [U_W-1:0] diff_re;
  logic signed [U_W-1:0] diff_im;
  logic signed [U_W-1:0] u_re;
  logic signed [U_W-1:0] u_im;

  always_ff @(posedge clk) begin
    if (tick[T_SIN]) begin
      diff_re <= U_W'(prev_x_re) - U_W'(prev_e_re);
      diff_im <= U_W'(prev_x_im) - U_W'(prev_e_im);
    end
    if (tick[T_COS]) begin
      u_re <= diff_re + U_W'(prev_e_re >>> POLE_SHIFT);
      u_im <= diff_im + U_W'(prev_e_im >>> POLE_SHIFT);
    end
  end

  // exp(j theta) from the quarter-wave table
  logic        [PHASE_IDX_W-1:0] lookup_phase;
  logic        [SINE_ADDR_W-1:0] rom_addr;
  logic        [     SINE_W-1:0] rom_data;
  logic                          rom_negate;
  logic signed [     SINE_W-1:0] sin_value;
  logic signed [     SINE_W-1:0] cos_value;
  logic signed [     TRIG_W-1:0] sin_fine;
  logic signed [     TRIG_W-1:0] cos_fine;
  logic signed [     FINE_W-1:0] theta_fine;

  // Theta is held per sample, because the loop may step it before the sample is done
  logic        [      NCO_W-1:0] theta_used;

  always_ff @(posedge clk) begin
    if (tick[T_SIN]) begin
      theta_used <= theta;
    end
  end

  assign lookup_phase = tick[T_SIN] ? theta[NCO_W-1-:PHASE_IDX_W]
                                    : theta_used[NCO_W-1-:PHASE_IDX_W] + PHASE_IDX_W'(1 << SINE_ADDR_W);
  assign rom_addr = lookup_phase[SINE_ADDR_W] ? ~lookup_phase[SINE_ADDR_W-1:0]
                                              : lookup_phase[SINE_ADDR_W-1:0];

  scv_rom #(
      .DEPTH   (1 << SINE_ADDR_W),
      .WIDTH   (SINE_W),
      .CONTENTS(SINE_QUARTER)
  ) u_sine (
      .clk  (clk),
      .en   (tick[T_SIN] || tick[T_COS]),
      .addr (rom_addr),
      .rdata(rom_data)
  );

  always_ff @(posedge clk) begin
    rom_negate <= lookup_phase[PHASE_IDX_W-1];
    if (tick[T_COS]) begin
      sin_value <= rom_negate ? -$signed(rom_data) : $signed(rom_data);
    end
    if (tick[T_COS_DATA]) begin
      cos_value <= rom_negate ? -$signed(rom_data) : $signed(rom_data);
    end
  end

  // The table point sits half an index above the truncated phase
  logic signed [11:0] theta_rest;
  logic signed [27:0] theta_scaled;

  assign theta_rest   = {!theta_used[NCO_W-PHASE_IDX_W-1], theta_used[NCO_W-PHASE_IDX_W-2:0]};
  assign theta_scaled = 28'(theta_rest) * 28'(TWO_PI_Q9);

  always_ff @(posedge clk) begin
    theta_fine <= FINE_W'(theta_scaled >>> 4);
  end

  // Shared multiplier: angle corrections, a u in four products, then the gradient in two
  logic signed [U_W-1:0]    operand_data;
  logic signed [TRIG_W-1:0] operand_coef;
  logic signed [PROD_W-1:0] product;
  logic signed [ACC_W-1:0]  acc_re;
  logic signed [ACC_W-1:0]  acc_im;
  logic signed [PROD_W-1:0] grad_first;

  always_ff @(posedge clk) begin
    case (1'b1)
      tick[T_FINE0]: begin
        operand_data <= theta_fine;
        operand_coef <= TRIG_W'(cos_value);
      end
      tick[T_FINE1]: begin
        operand_data <= theta_fine;
        operand_coef <= TRIG_W'(sin_value);
      end
      tick[T_MUL0]: begin
        operand_data <= u_re;
        operand_coef <= cos_fine;
      end
      tick[T_MUL1]: begin
        operand_data <= u_im;
        operand_coef <= sin_fine;
      end
      tick[T_MUL2]: begin
        operand_data <= u_re;
        operand_coef <= sin_fine;
      end
      tick[T_MUL3]: begin
        operand_data <= u_im;
        operand_coef <= cos_fine;
      end
      tick[T_MUL4]: begin
        operand_data <= U_W'(e_re);
        operand_coef <= TRIG_W'(grad_x_im);
      end
      tick[T_MUL5]: begin
        operand_data <= U_W'(e_im);
        operand_coef <= TRIG_W'(grad_x_re);
      end
      default: ;
    endcase
    product <= PROD_W'(operand_data) * PROD_W'(operand_coef);
  end

  always_ff @(posedge clk) begin
    case (1'b1)
      tick[T_MUL0+2]: acc_re <= ACC_W'(product);
      tick[T_MUL1+2]: acc_re <= acc_re - ACC_W'(product);
      tick[T_MUL2+2]: acc_im <= ACC_W'(product);
      tick[T_MUL3+2]: acc_im <= acc_im + ACC_W'(product);
      tick[T_ROUND]: begin
        acc_re <= acc_re + ROUND;
        acc_im <= acc_im + ROUND;
      end
      default: ;
    endcase
  end

  // First-order correction: sin(t + d) = sin t + d cos t, cos(t + d) = cos t - d sin t.
  // The correction is truncated, which biases the angle by under 2e-5 rad.
  always_ff @(posedge clk) begin
    if (tick[T_FINE0+2]) begin
      sin_fine <= TRIG_W'(sin_value) + TRIG_W'(product >>> FINE_SHIFT);
    end
    if (tick[T_FINE1+2]) begin
      cos_fine <= TRIG_W'(cos_value) - TRIG_W'(product >>> FINE_SHIFT);
    end
  end

  // Notch output and gradient sign
  always_ff @(posedge clk) begin
    if (tick[T_ERROR]) begin
      e_re <= (E_W'(x_re) <<< FRAC) - E_W'(acc_re >>> (SINE_W - 1));
      e_im <= (E_W'(x_im) <<< FRAC) - E_W'(acc_im >>> (SINE_W - 1));
    end
    if (tick[T_MUL4+2]) begin
      grad_first <= product;
    end
    if (tick[T_GRAD]) begin
      grad_negative <= grad_first < product;
      grad_zero     <= grad_first == product;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_x_re <= '0;
      prev_x_im <= '0;
      prev_e_re <= '0;
      prev_e_im <= '0;
      theta     <= '0;
    end else if (!enable) begin
      prev_x_re <= '0;
      prev_x_im <= '0;
      prev_e_re <= '0;
      prev_e_im <= '0;
      theta     <= '0;
    end else begin
      if (tick[T_ERROR+1]) begin
        prev_x_re <= E_W'(x_re) <<< FRAC;
        prev_x_im <= E_W'(x_im) <<< FRAC;
        prev_e_re <= e_re;
        prev_e_im <= e_im;
      end
      if (tick[T_STEP] && !grad_zero) begin
        if (grad_negative) begin
          theta <= theta + NCO_W'(locked ? STEP_TRACK : STEP_ACQUIRE);
        end else begin
          theta <= theta - NCO_W'(locked ? STEP_TRACK : STEP_ACQUIRE);
        end
      end
    end
  end

  // Level of input and notch output, and the lock decision
  logic        [  MAG_W-1:0] mag_in;
  logic        [  MAG_W-1:0] mag_out;
  logic        [LEVEL_W-1:0] level_in;
  logic        [LEVEL_W-1:0] level_out;
  logic signed [  LEVEL_W:0] delta_in;
  logic signed [  LEVEL_W:0] delta_out;
  logic        [LEVEL_W+1:0] lock_high;
  logic        [LEVEL_W+1:0] lock_low;
  logic        [ SETTLE_W:0] settle_count;

  function automatic logic [MAG_W-1:0] magnitude(logic signed [SAMPLE_W-1:0] re,
                                                 logic signed [SAMPLE_W-1:0] im);
    logic [SAMPLE_W-1:0] abs_re;
    logic [SAMPLE_W-1:0] abs_im;
    abs_re = re[SAMPLE_W-1] ? $unsigned(-re) : $unsigned(re);
    abs_im = im[SAMPLE_W-1] ? $unsigned(-im) : $unsigned(im);
    return MAG_W'(abs_re) + MAG_W'(abs_im);
  endfunction

  // Saturate when the bits above the sample width disagree with its sign
  function automatic logic signed [SAMPLE_W-1:0] saturate(logic [E_W-FRAC-1:0] whole);
    if (whole[E_W-FRAC-1:SAMPLE_W-1] == '0 || whole[E_W-FRAC-1:SAMPLE_W-1] == '1) begin
      return whole[SAMPLE_W-1:0];
    end
    return whole[E_W-FRAC-1] ? {1'b1, {(SAMPLE_W - 1) {1'b0}}} : {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  endfunction

  scv_cplx_t e_sample;

  assign e_sample.re = saturate(e_re[E_W-1:FRAC]);
  assign e_sample.im = saturate(e_im[E_W-1:FRAC]);

  always_ff @(posedge clk) begin
    if (tick[T_ERROR+1]) begin
      mag_in  <= magnitude(x.re, x.im);
      mag_out <= magnitude(e_sample.re, e_sample.im);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_in  <= '0;
      delta_out <= '0;
      level_in  <= '0;
      level_out <= '0;
      lock_high <= '0;
      lock_low  <= '0;
      settle_count <= '0;
      locked    <= 1'b0;
    end else if (!enable) begin
      delta_in  <= '0;
      delta_out <= '0;
      level_in  <= '0;
      level_out <= '0;
      lock_high <= '0;
      lock_low  <= '0;
      settle_count <= '0;
      locked    <= 1'b0;
    end else begin
      if (tick[T_ERROR+2]) begin
        delta_in <= $signed({1'b0, LEVEL_W'(mag_in)}) - $signed({1'b0, level_in >> LEVEL_SHIFT});
        delta_out <= $signed({1'b0, LEVEL_W'(mag_out)}) - $signed({1'b0, level_out >> LEVEL_SHIFT});
      end
      if (tick[T_ERROR+3]) begin
        level_in  <= LEVEL_W'($signed({1'b0, level_in}) + delta_in);
        level_out <= LEVEL_W'($signed({1'b0, level_out}) + delta_out);
        if (!settle_count[SETTLE_W]) begin
          settle_count <= settle_count + 1'b1;
        end
      end
      lock_high <= (LEVEL_W + 2)'(level_out) + (LEVEL_W + 2)'(level_out >> 4);
      lock_low <= (LEVEL_W + 2)'(level_out) + (LEVEL_W + 2)'(level_out >> 5);
      // Both levels start from zero, so no lock until they have run four time constants
      locked    <= settle_count[SETTLE_W] && (locked ? ((LEVEL_W + 2)'(level_in) > lock_low)
                                                    : ((LEVEL_W + 2)'(level_in) > lock_high));
    end
  end

  // Output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= tick[T_ERROR+1] && enable;
    end
  end

  always_ff @(posedge clk) begin
    if (tick[T_ERROR+1]) begin
      out_value <= locked ? e_sample : x;
      out_blank <= x_blank;
    end
  end

`ifndef SYNTHESIS
  // Samples at least SPACING cycles apart
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid [* SPACING - 1])
  else $error("scv_r2c_notch: input samples closer than %0d cycles", SPACING);
`endif

endmodule
