// Three cascaded adaptive complex notches for narrowband co-channel carriers, on one datapath.
//
// Notch k computes e[n] = x[n] - a (x[n-1] - rho e[n-1]) with a = exp(j theta), and theta
// steps along the sign of Im(conj(e) x). A notch that removes a share of its input level
// set by register (1/16 after reset) slows its step and must keep removing more than the
// release share for LOCK_HOLD samples before it locks; it releases only after RELEASE_HOLD
// samples below that share. Only a locked notch passes e on. Every input sample starts
// the same schedule: the three errors in the first three cycles, then on two shared
// multipliers the gradients, the fine angle corrections and the products a u that the
// next sample needs.
module scv_r2c_notch
  import scv_pkg::*;
  import scv_sine_pkg::SINE_ADDR_W;
  import scv_sine_pkg::SINE_W;
  import scv_sine_pkg::SINE_QUARTER;
#(
    parameter  int unsigned POLE_SHIFT   = 8,
    parameter  int unsigned STEP_ACQUIRE = 1 << 12,
    parameter  int unsigned STEP_TRACK   = 1 << 4,
    parameter  int unsigned LEVEL_SHIFT  = 8,
    parameter  int unsigned LOCK_HOLD    = 1 << 11,
    parameter  int unsigned RELEASE_HOLD = 1 << 12,
    localparam int unsigned NOTCHES      = 3
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               enable,
    input  logic                               in_valid,
    input  scv_cplx_t                          in_value,
    input  logic                               in_blank,
    output logic                               out_valid,
    output scv_cplx_t                          out_value,
    output logic                               out_blank,
    input  logic      [        3:0]            lock_shift,
    input  logic      [        3:0]            release_shift,
    output logic      [NOTCHES-1:0]            locked,
    output logic      [NOTCHES-1:0][NCO_W-1:0] angle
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
  localparam int unsigned HOLD_W = $clog2(LOCK_HOLD > RELEASE_HOLD ? LOCK_HOLD : RELEASE_HOLD);

  // Schedule after each input sample, notch k at the given tick plus k (or 2k)
  localparam int unsigned T_ERROR = 0;
  localparam int unsigned T_GRAD = 1;
  localparam int unsigned T_LOOKUP = 0;
  localparam int unsigned T_FINE = 5;
  localparam int unsigned T_ROTATE = 8;
  localparam int unsigned TICKS = 16;
  localparam int unsigned SPACING = 16;

  // Fine angle: theta minus the table point, in 2^-29 rad (3217 / 2^9 is 2 pi)
  localparam int unsigned FINE_W = U_W;
  localparam int unsigned FINE_SHIFT = 29;
  localparam logic signed [15:0] TWO_PI_Q9 = 16'sd3217;

  typedef struct packed {
    logic signed [E_W-1:0] re;
    logic signed [E_W-1:0] im;
  } wide_t;

  typedef struct packed {
    logic signed [U_W-1:0] re;
    logic signed [U_W-1:0] im;
  } diff_t;

  typedef struct packed {
    logic signed [TRIG_W-1:0] cos;
    logic signed [TRIG_W-1:0] sin;
  } trig_t;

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

  // Saturate when the bits above the sample width disagree with its sign
  function automatic logic signed [SAMPLE_W-1:0] saturate(logic [E_W-FRAC-1:0] whole);
    if (whole[E_W-FRAC-1:SAMPLE_W-1] == '0 || whole[E_W-FRAC-1:SAMPLE_W-1] == '1) begin
      return whole[SAMPLE_W-1:0];
    end
    return whole[E_W-FRAC-1] ? {1'b1, {(SAMPLE_W - 1) {1'b0}}} : {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  endfunction

  function automatic scv_cplx_t error_sample(wide_t error);
    scv_cplx_t value;
    value.re = saturate(error.re[E_W-1:FRAC]);
    value.im = saturate(error.im[E_W-1:FRAC]);
    return value;
  endfunction

  function automatic logic [MAG_W-1:0] magnitude(scv_cplx_t value);
    logic [SAMPLE_W-1:0] abs_re;
    logic [SAMPLE_W-1:0] abs_im;
    abs_re = value.re[SAMPLE_W-1] ? $unsigned(-value.re) : $unsigned(value.re);
    abs_im = value.im[SAMPLE_W-1] ? $unsigned(-value.im) : $unsigned(value.im);
    return MAG_W'(abs_re) + MAG_W'(abs_im);
  endfunction

  // Per-notch state
  wide_t                     rotated      [NOTCHES];
  logic        [  NCO_W-1:0] theta        [NOTCHES];
  logic        [LEVEL_W-1:0] level_in     [NOTCHES];
  logic        [LEVEL_W-1:0] level_out    [NOTCHES];
  logic        [ SETTLE_W:0] settle_count [NOTCHES];
  logic        [NOTCHES-1:0] pending;
  logic        [ HOLD_W-1:0] hold_count   [NOTCHES];

  // Per-notch values of the current sample
  diff_t                     u            [NOTCHES];
  logic signed [ FINE_W-1:0] theta_fine   [NOTCHES];
  trig_t                     coarse       [NOTCHES];
  trig_t                     fine         [NOTCHES];

  // Notch k of the schedule at each step, one-hot over the notches
  logic        [NOTCHES-1:0] at_error;
  logic        [NOTCHES-1:0] at_grad;
  logic        [NOTCHES-1:0] at_level;
  logic        [NOTCHES-1:0] at_compare;
  logic        [NOTCHES-1:0] at_update;
  logic        [NOTCHES-1:0] at_sine;
  logic        [NOTCHES-1:0] at_cosine;
  logic        [NOTCHES-1:0] at_fine;
  logic        [NOTCHES-1:0] at_fine_done;
  logic        [NOTCHES-1:0] at_rotate_re;
  logic        [NOTCHES-1:0] at_rotate_im;
  logic        [NOTCHES-1:0] at_partial;
  logic        [NOTCHES-1:0] at_rotated;

  for (genvar k = 0; k < NOTCHES; k++) begin : g_schedule
    assign at_error[k]     = tick[T_ERROR+k];
    assign at_grad[k]      = tick[T_GRAD+k];
    assign at_level[k]     = tick[T_GRAD+k+1];
    assign at_compare[k]   = tick[T_GRAD+k+2];
    assign at_update[k]    = tick[T_GRAD+k+3];
    assign at_sine[k]      = tick[T_LOOKUP+2*k];
    assign at_cosine[k]    = tick[T_LOOKUP+2*k+1];
    assign at_fine[k]      = tick[T_FINE+k];
    assign at_fine_done[k] = tick[T_FINE+k+2];
    assign at_rotate_re[k] = tick[T_ROTATE+2*k];
    assign at_rotate_im[k] = tick[T_ROTATE+2*k+1];
    assign at_partial[k]   = tick[T_ROTATE+2*k+2];
    assign at_rotated[k]   = tick[T_ROTATE+2*k+3];
  end

  // Error chain: chain_x and chain_error hold notch k in the tick after its error
  scv_cplx_t x_in;
  logic      x_blank;
  scv_cplx_t chain_x;
  wide_t     chain_error;
  logic      chain_locked;
  scv_cplx_t passed;
  scv_cplx_t chain_in;
  wide_t     chain_rotated;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      x_in    <= in_value;
      x_blank <= in_blank;
    end
  end

  // Input of notch k + 1: the error of a locked notch k, otherwise its input
  always_comb begin
    chain_locked  = 1'b0;
    chain_rotated = '0;
    for (int k = 0; k < NOTCHES; k++) begin
      if (tick[T_ERROR+k+1]) begin
        chain_locked = locked[k];
      end
      if (at_error[k]) begin
        chain_rotated = rotated[k];
      end
    end
    passed   = chain_locked ? error_sample(chain_error) : chain_x;
    chain_in = at_error[0] ? x_in : passed;
  end

  always_ff @(posedge clk) begin
    if (at_error != '0) begin
      chain_x        <= chain_in;
      chain_error.re <= (E_W'(chain_in.re) <<< FRAC) - chain_rotated.re;
      chain_error.im <= (E_W'(chain_in.im) <<< FRAC) - chain_rotated.im;
    end
  end

  // u = x[n] - rho e[n], taken by the next sample
  diff_t u_next;

  assign u_next.re = (U_W'(chain_x.re) <<< FRAC) - U_W'(chain_error.re)
                   + U_W'(chain_error.re >>> POLE_SHIFT);
  assign u_next.im = (U_W'(chain_x.im) <<< FRAC) - U_W'(chain_error.im)
                   + U_W'(chain_error.im >>> POLE_SHIFT);

  always_ff @(posedge clk) begin
    for (int k = 0; k < NOTCHES; k++) begin
      if (at_grad[k]) begin
        u[k] <= u_next;
      end
    end
  end

  // exp(j theta) from the quarter-wave table, sine then cosine
  logic        [      NCO_W-1:0] theta_sel;
  logic        [PHASE_IDX_W-1:0] cosine_phase;
  logic        [PHASE_IDX_W-1:0] lookup_phase;
  logic        [SINE_ADDR_W-1:0] rom_addr;
  logic        [     SINE_W-1:0] rom_data;
  logic                          rom_negate;
  logic signed [     TRIG_W-1:0] rom_value;

  always_comb begin
    theta_sel = '0;
    for (int k = 0; k < NOTCHES; k++) begin
      if (at_sine[k]) begin
        theta_sel = theta[k];
      end
    end
  end

  assign lookup_phase = (at_sine != '0) ? theta_sel[NCO_W-1-:PHASE_IDX_W] : cosine_phase;
  assign rom_addr = lookup_phase[SINE_ADDR_W] ? ~lookup_phase[SINE_ADDR_W-1:0]
                                              : lookup_phase[SINE_ADDR_W-1:0];

  scv_rom #(
      .DEPTH   (1 << SINE_ADDR_W),
      .WIDTH   (SINE_W),
      .CONTENTS(SINE_QUARTER)
  ) u_sine (
      .clk  (clk),
      .en   ((at_sine | at_cosine) != '0),
      .addr (rom_addr),
      .rdata(rom_data)
  );

  assign rom_value = TRIG_W'(rom_negate ? -$signed(rom_data) : $signed(rom_data));

  // The table point sits half an index above the truncated phase
  logic signed [11:0] theta_rest;
  logic signed [27:0] theta_scaled;

  assign theta_rest   = {!theta_sel[NCO_W-PHASE_IDX_W-1], theta_sel[NCO_W-PHASE_IDX_W-2:0]};
  assign theta_scaled = 28'(theta_rest) * 28'(TWO_PI_Q9);

  always_ff @(posedge clk) begin
    rom_negate   <= lookup_phase[PHASE_IDX_W-1];
    cosine_phase <= theta_sel[NCO_W-1-:PHASE_IDX_W] + PHASE_IDX_W'(1 << SINE_ADDR_W);
    for (int k = 0; k < NOTCHES; k++) begin
      if (at_sine[k]) begin
        theta_fine[k] <= FINE_W'(theta_scaled >>> 4);
      end
      if (at_cosine[k]) begin
        coarse[k].sin <= rom_value;
      end
      if (tick[T_LOOKUP+2*k+2]) begin
        coarse[k].cos <= rom_value;
      end
    end
  end

  // Two shared multipliers: gradients, fine angle corrections, then a u
  logic signed [   U_W-1:0] data_a;
  logic signed [TRIG_W-1:0] coef_a;
  logic signed [   U_W-1:0] data_b;
  logic signed [TRIG_W-1:0] coef_b;
  logic signed [PROD_W-1:0] product_a;
  logic signed [PROD_W-1:0] product_b;

  always_ff @(posedge clk) begin
    if (at_grad != '0) begin
      data_a <= U_W'(chain_error.re);
      coef_a <= TRIG_W'(chain_x.im);
      data_b <= U_W'(chain_error.im);
      coef_b <= TRIG_W'(chain_x.re);
    end
    for (int k = 0; k < NOTCHES; k++) begin
      if (at_fine[k]) begin
        data_a <= theta_fine[k];
        coef_a <= coarse[k].cos;
        data_b <= theta_fine[k];
        coef_b <= coarse[k].sin;
      end
      if (at_rotate_re[k]) begin
        data_a <= u[k].re;
        coef_a <= fine[k].cos;
        data_b <= u[k].re;
        coef_b <= fine[k].sin;
      end
      if (at_rotate_im[k]) begin
        data_a <= u[k].im;
        coef_a <= fine[k].sin;
        data_b <= u[k].im;
        coef_b <= fine[k].cos;
      end
    end
    product_a <= PROD_W'(data_a) * PROD_W'(coef_a);
    product_b <= PROD_W'(data_b) * PROD_W'(coef_b);
  end

  // First-order correction: sin(t + d) = sin t + d cos t, cos(t + d) = cos t - d sin t.
  // The correction is truncated, which biases the angle by under 2e-5 rad.
  trig_t coarse_sel;
  trig_t fine_next;

  always_comb begin
    coarse_sel = '0;
    for (int k = 0; k < NOTCHES; k++) begin
      if (at_fine_done[k]) begin
        coarse_sel = coarse[k];
      end
    end
  end

  assign fine_next.sin = coarse_sel.sin + TRIG_W'(product_a >>> FINE_SHIFT);
  assign fine_next.cos = coarse_sel.cos - TRIG_W'(product_b >>> FINE_SHIFT);

  always_ff @(posedge clk) begin
    for (int k = 0; k < NOTCHES; k++) begin
      if (at_fine_done[k]) begin
        fine[k] <= fine_next;
      end
    end
  end

  // a u for the next sample: re = u.re cos - u.im sin, im = u.re sin + u.im cos
  logic signed [ACC_W-1:0] partial_re;
  logic signed [ACC_W-1:0] partial_im;
  wide_t                   rotated_next;

  always_ff @(posedge clk) begin
    if (at_partial != '0) begin
      partial_re <= ACC_W'(product_a) + ROUND;
      partial_im <= ACC_W'(product_b) + ROUND;
    end
  end

  assign rotated_next.re = E_W'((partial_re - ACC_W'(product_a)) >>> (SINE_W - 1));
  assign rotated_next.im = E_W'((partial_im + ACC_W'(product_b)) >>> (SINE_W - 1));

  // Level, gradient sign and lock of notch k, one step per tick
  logic               grad_negative;
  logic               grad_zero;
  logic [  MAG_W-1:0] mag_in;
  logic [  MAG_W-1:0] mag_out;
  logic [LEVEL_W-1:0] level_in_sel;
  logic [LEVEL_W-1:0] level_out_sel;
  logic [LEVEL_W-1:0] level_in_next;
  logic [LEVEL_W-1:0] level_out_next;
  logic [LEVEL_W-1:0] level_in_held;
  logic [LEVEL_W-1:0] level_out_held;
  logic [LEVEL_W+1:0] lock_high;
  logic [LEVEL_W+1:0] lock_low;
  logic               above_lock;
  logic               above_release;
  logic [  NCO_W-1:0] theta_step_sel;
  logic [  NCO_W-1:0] theta_next;
  logic               step_slow;
  logic               compare_settled;

  always_comb begin
    level_in_sel    = '0;
    level_out_sel   = '0;
    theta_step_sel  = '0;
    step_slow       = 1'b0;
    compare_settled = 1'b0;
    for (int k = 0; k < NOTCHES; k++) begin
      if (at_level[k]) begin
        level_in_sel  = level_in[k];
        level_out_sel = level_out[k];
      end
      if (at_compare[k]) begin
        compare_settled = settle_count[k][SETTLE_W];
      end
      if (at_update[k]) begin
        theta_step_sel = theta[k];
        step_slow      = locked[k] || pending[k];
      end
    end
  end

  // level += |x| - level / 2^LEVEL_SHIFT, modulo the level width as the delta form wraps
  assign level_in_next = level_in_sel + LEVEL_W'(mag_in) - (level_in_sel >> LEVEL_SHIFT);
  assign level_out_next = level_out_sel + LEVEL_W'(mag_out) - (level_out_sel >> LEVEL_SHIFT);

  // Shares of the input level that the notch removes
  assign lock_high = (LEVEL_W + 2)'(level_out_held) + (LEVEL_W + 2)'(level_out_held >> lock_shift);
  assign lock_low = (LEVEL_W + 2)'(level_out_held) + (LEVEL_W + 2)'(level_out_held >> release_shift);

  assign theta_next = grad_negative ? theta_step_sel + NCO_W'(step_slow ? STEP_TRACK : STEP_ACQUIRE)
                                    : theta_step_sel - NCO_W'(step_slow ? STEP_TRACK : STEP_ACQUIRE);

  always_ff @(posedge clk) begin
    if (at_grad != '0) begin
      mag_in  <= magnitude(chain_x);
      mag_out <= magnitude(error_sample(chain_error));
    end
    if (at_level != '0) begin
      level_in_held  <= level_in_next;
      level_out_held <= level_out_next;
    end
    if (at_compare != '0) begin
      grad_negative <= product_a < product_b;
      grad_zero     <= product_a == product_b;
      above_lock    <= compare_settled && ((LEVEL_W + 2)'(level_in_held) > lock_high);
      above_release <= compare_settled && ((LEVEL_W + 2)'(level_in_held) > lock_low);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotated      <= '{default: '0};
      theta        <= '{default: '0};
      level_in     <= '{default: '0};
      level_out    <= '{default: '0};
      settle_count <= '{default: '0};
      locked       <= '0;
      pending      <= '0;
      hold_count   <= '{default: '0};
    end else if (!enable) begin
      rotated      <= '{default: '0};
      theta        <= '{default: '0};
      level_in     <= '{default: '0};
      level_out    <= '{default: '0};
      settle_count <= '{default: '0};
      locked       <= '0;
      pending      <= '0;
      hold_count   <= '{default: '0};
    end else begin
      for (int k = 0; k < NOTCHES; k++) begin
        if (at_rotated[k]) begin
          rotated[k] <= rotated_next;
        end
        // A later notch starts measuring only once the one before it has locked. While
        // that one is still searching, both see the same carrier, and both would lock on it.
        if (at_level[k] && k > 0 && !locked[k-1]) begin
          level_in[k]     <= '0;
          level_out[k]    <= '0;
          settle_count[k] <= '0;
        end else if (at_level[k]) begin
          level_in[k]  <= level_in_next;
          level_out[k] <= level_out_next;
          if (!settle_count[k][SETTLE_W]) begin
            settle_count[k] <= settle_count[k] + 1'b1;
          end
        end
        // A wide acquisition step carries theta off the carrier within one level time
        // constant, so a first crossing of the lock share may come from a carrier already
        // left behind. The notch then holds its step small and waits for the share to
        // stay above the release share. Both levels start from zero, so no share counts
        // until they have run four time constants.
        if (at_update[k]) begin
          if (k > 0 && !locked[k-1]) begin
            locked[k]     <= 1'b0;
            pending[k]    <= 1'b0;
            hold_count[k] <= '0;
          end else if (locked[k]) begin
            if (above_release) begin
              hold_count[k] <= '0;
            end else if (32'(hold_count[k]) == RELEASE_HOLD - 1) begin
              locked[k]     <= 1'b0;
              hold_count[k] <= '0;
            end else begin
              hold_count[k] <= hold_count[k] + 1'b1;
            end
          end else if (pending[k]) begin
            if (!above_release) begin
              pending[k]    <= 1'b0;
              hold_count[k] <= '0;
            end else if (32'(hold_count[k]) == LOCK_HOLD - 1) begin
              locked[k]     <= 1'b1;
              pending[k]    <= 1'b0;
              hold_count[k] <= '0;
            end else begin
              hold_count[k] <= hold_count[k] + 1'b1;
            end
          end else if (above_lock) begin
            pending[k]    <= 1'b1;
            hold_count[k] <= '0;
          end
        end
        if (at_update[k] && !grad_zero) begin
          theta[k] <= theta_next;
        end
      end
    end
  end

  for (genvar k = 0; k < NOTCHES; k++) begin : g_angle
    assign angle[k] = theta[k];
  end

  // Output of the last notch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= tick[T_ERROR+NOTCHES] && enable;
    end
  end

  always_ff @(posedge clk) begin
    if (tick[T_ERROR+NOTCHES]) begin
      out_value <= passed;
      out_blank <= x_blank;
    end
  end

`ifndef SYNTHESIS
  // The schedule holds for samples at least SPACING cycles apart
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid [* SPACING - 1])
  else $error("scv_r2c_notch: input samples closer than %0d cycles", SPACING);

  // One sample in the schedule at a time
  a_one_sample :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tick))
  else $error("scv_r2c_notch: two samples in the schedule");

  // A notch is searching, pending or locked
  a_pending_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) (pending & locked) == '0)
  else $error("scv_r2c_notch: notch pending and locked at once");

  // A later notch drops out at its first update after the one before it unlocks
  for (genvar k = 1; k < NOTCHES; k++) begin : g_cascade
    a_cascade :
    assert property (@(posedge clk) disable iff (!rst_n)
      (locked[k] || pending[k]) |-> (locked[k-1] || at_update[k]))
    else $error("scv_r2c_notch: notch %0d active behind an unlocked one", k);
  end
`endif

endmodule
