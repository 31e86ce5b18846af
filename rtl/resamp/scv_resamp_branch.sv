// Cubic Farrow interpolator and derotator for one branch.
//
// Six taps x[n-2] .. x[n+3] feed the four polynomial sums v_i, which use symmetric
// coefficient pairs so each step is one pre-add and one multiply. Horner's rule in
// m = mu - 1/2 then gives the sample at n + mu, which is rotated by the phase the
// shared control supplies. The stages overlap, so a new job may start every 16 cycles.
// Blanked taps of the slots that the control assigns to a job leave with its output,
// each with its mixing phase plus the derotator phase of the job.
module scv_resamp_branch
  import scv_pkg::*;
  import scv_resamp_tables_pkg::*;
  import scv_sine_pkg::SINE_W;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                enable,
    input  logic                                shift,
    input  scv_cplx_t                           in_value,
    input  logic                                in_blank,
    input  logic signed      [     PHASE_W-1:0] in_phase,
    input  logic                                job_start,
    input  logic signed      [            15:0] job_m,
    input  logic             [ BLANK_SLOTS-1:0] job_slots,
    input  logic             [BLANK_FRAC_W-1:0] job_frac,
    input  logic             [     PHASE_W-1:0] job_turn,
    input  logic signed      [      SINE_W-1:0] rot_cos,
    input  logic signed      [      SINE_W-1:0] rot_sin,
    output logic                                out_valid,
    output scv_cplx_t                           out_value,
    output logic                                out_blank,
    output scv_blank_slots_t                    out_instants
);

  localparam int unsigned PAIRS = FARROW_TAPS / 2;
  localparam int unsigned V_FRAC = 2;
  localparam int unsigned V_W = SAMPLE_W + 3 + V_FRAC;
  localparam int unsigned SUM_W = SAMPLE_W + 1;
  localparam int unsigned PROD_W = SUM_W + FARROW_COEF_W;
  localparam int unsigned ACC_W = PROD_W + 2;
  localparam int unsigned M_FRAC = 16;
  localparam int unsigned H_PROD_W = V_W + 16;
  localparam int unsigned ROT_PROD_W = SAMPLE_W + SINE_W;
  localparam int unsigned ROT_ACC_W = ROT_PROD_W + 1;
  localparam int unsigned Y_W = V_W - V_FRAC;
  localparam int unsigned ROT_W = ROT_ACC_W - (SINE_W - 1);

  // Timeline of a job, tick[t] is high t + 1 cycles after job_start
  localparam int unsigned T_H0 = 13;
  localparam int unsigned T_H1 = 14;
  localparam int unsigned T_H2 = 15;
  localparam int unsigned T_H3 = 16;
  localparam int unsigned T_H4 = 17;
  localparam int unsigned T_H5 = 18;
  localparam int unsigned T_Y = 19;
  localparam int unsigned T_D0 = 20;
  localparam int unsigned T_D1 = 21;
  localparam int unsigned T_D2 = 22;
  localparam int unsigned T_OUT = 23;
  localparam int unsigned TICKS = 24;

  // Tap line, index 5 newest
  logic signed [   SAMPLE_W-1:0] tap_re    [    FARROW_TAPS];
  logic signed [   SAMPLE_W-1:0] tap_im    [    FARROW_TAPS];
  logic        [FARROW_TAPS-1:2] tap_blank;
  logic        [    PHASE_W-1:0] tap_phase [2:FARROW_TAPS-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_re    <= '{default: '0};
      tap_im    <= '{default: '0};
      tap_blank <= '0;
      tap_phase <= '{default: '0};
    end else if (!enable) begin
      tap_re    <= '{default: '0};
      tap_im    <= '{default: '0};
      tap_blank <= '0;
      tap_phase <= '{default: '0};
    end else if (shift) begin
      for (int t = 2; t < FARROW_TAPS - 1; t++) begin
        tap_phase[t] <= tap_phase[t+1];
      end
      tap_phase[FARROW_TAPS-1] <= in_phase;
      for (int t = 0; t < FARROW_TAPS - 1; t++) begin
        tap_re[t] <= tap_re[t+1];
        tap_im[t] <= tap_im[t+1];
      end
      tap_re[FARROW_TAPS-1] <= in_value.re;
      tap_im[FARROW_TAPS-1] <= in_value.im;
      tap_blank             <= {in_blank, tap_blank[FARROW_TAPS-1:3]};
    end
  end

  // Job control: the polynomial sums run power 3 down to 0, three pairs each
  logic [TICKS-1:0] tick;
  logic             v_active;
  logic [      1:0] v_power;
  logic [      1:0] v_pair;
  logic             v_pair_last;

  assign v_pair_last = (v_pair == 2'(PAIRS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick     <= '0;
      v_active <= 1'b0;
      v_power  <= '0;
      v_pair   <= '0;
    end else if (!enable) begin
      tick     <= '0;
      v_active <= 1'b0;
      v_power  <= '0;
      v_pair   <= '0;
    end else begin
      tick <= {tick[TICKS-2:0], job_start};
      if (job_start) begin
        v_active <= 1'b1;
        v_power  <= 2'(FARROW_DEGREE);
        v_pair   <= '0;
      end else if (v_active) begin
        v_active <= !(v_pair_last && v_power == '0);
        v_pair   <= v_pair_last ? '0 : v_pair + 1'b1;
        v_power  <= v_power - 2'(v_pair_last);
      end
    end
  end

  // Job parameters move along with the stages
  logic signed      [      15:0] m_v;
  logic signed      [      15:0] m_h;
  logic                          blank_v;
  logic                          blank_h;
  scv_blank_slots_t              instants_v;
  scv_blank_slots_t              instants_h;
  logic signed      [SINE_W-1:0] cos_h;
  logic signed      [SINE_W-1:0] sin_h;

  always_ff @(posedge clk) begin
    if (job_start) begin
      m_v             <= job_m;
      blank_v         <= tap_blank[2] || tap_blank[3];
      instants_v.frac <= job_frac;
      for (int s = 0; s < BLANK_SLOTS; s++) begin
        instants_v.hit[s]   <= tap_blank[2+s] && job_slots[s];
        instants_v.phase[s] <= tap_phase[2+s] + job_turn;
      end
    end
    if (tick[T_H0]) begin
      m_h        <= m_v;
      blank_h    <= blank_v;
      instants_h <= instants_v;
      cos_h      <= rot_cos;
      sin_h      <= rot_sin;
    end
  end

  // Polynomial sums
  logic        [              2:0] v_near;
  logic        [              2:0] v_far;
  logic        [              3:0] v_coef;
  logic signed [        SUM_W-1:0] sum_re;
  logic signed [        SUM_W-1:0] sum_im;
  logic signed [FARROW_COEF_W-1:0] coef;
  logic                            sum_first;
  logic                            sum_last;
  logic        [              1:0] sum_power;
  logic                            sum_valid;

  assign v_near = 3'(v_pair);
  assign v_far  = 3'(FARROW_TAPS - 1) - 3'(v_pair);
  assign v_coef = 4'(v_power) * 4'(PAIRS) + 4'(v_pair);

  logic signed [SAMPLE_W-1:0] near_re;
  logic signed [SAMPLE_W-1:0] near_im;
  logic signed [SAMPLE_W-1:0] far_re;
  logic signed [SAMPLE_W-1:0] far_im;

  assign near_re = tap_re[v_near];
  assign near_im = tap_im[v_near];
  assign far_re  = tap_re[v_far];
  assign far_im  = tap_im[v_far];

  always_ff @(posedge clk) begin
    if (v_power[0]) begin
      sum_re <= SUM_W'(near_re) - SUM_W'(far_re);
      sum_im <= SUM_W'(near_im) - SUM_W'(far_im);
    end else begin
      sum_re <= SUM_W'(near_re) + SUM_W'(far_re);
      sum_im <= SUM_W'(near_im) + SUM_W'(far_im);
    end
    coef      <= FARROW_COEF[v_coef];
    sum_first <= (v_pair == 2'd0);
    sum_last  <= v_pair_last;
    sum_power <= v_power;
  end

  logic signed [PROD_W-1:0] prod_re;
  logic signed [PROD_W-1:0] prod_im;
  logic                     prod_first;
  logic                     prod_last;
  logic        [       1:0] prod_power;
  logic                     prod_valid;

  always_ff @(posedge clk) begin
    prod_re    <= PROD_W'(sum_re) * PROD_W'(coef);
    prod_im    <= PROD_W'(sum_im) * PROD_W'(coef);
    prod_first <= sum_first;
    prod_last  <= sum_last;
    prod_power <= sum_power;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid  <= 1'b0;
      prod_valid <= 1'b0;
    end else if (!enable) begin
      sum_valid  <= 1'b0;
      prod_valid <= 1'b0;
    end else begin
      sum_valid  <= v_active;
      prod_valid <= sum_valid;
    end
  end

  logic signed [ACC_W-1:0] acc_re;
  logic signed [ACC_W-1:0] acc_im;
  logic signed [ACC_W-1:0] acc_next_re;
  logic signed [ACC_W-1:0] acc_next_im;
  logic signed [  V_W-1:0] v_re        [FARROW_DEGREE+1];
  logic signed [  V_W-1:0] v_im        [FARROW_DEGREE+1];

  assign acc_next_re = (prod_first ? '0 : acc_re) + ACC_W'(prod_re);
  assign acc_next_im = (prod_first ? '0 : acc_im) + ACC_W'(prod_im);

  always_ff @(posedge clk) begin
    if (prod_valid) begin
      acc_re <= acc_next_re;
      acc_im <= acc_next_im;
    end
    if (prod_valid && prod_last) begin
      v_re[prod_power] <= V_W'(acc_next_re >>> (FARROW_COEF_FRAC - V_FRAC));
      v_im[prod_power] <= V_W'(acc_next_im >>> (FARROW_COEF_FRAC - V_FRAC));
    end
  end

  // Horner steps in m: h = ((v3 m + v2) m + v1) m + v0
  logic signed [H_PROD_W-1:0] prod2_re;
  logic signed [H_PROD_W-1:0] prod2_im;
  logic signed [     V_W-1:0] h_re;
  logic signed [     V_W-1:0] h_im;
  logic signed [     V_W-1:0] h_operand_re;
  logic signed [     V_W-1:0] h_operand_im;
  logic signed [     V_W-1:0] h_addend_re;
  logic signed [     V_W-1:0] h_addend_im;

  logic signed [        15:0] h_m;

  assign h_m          = tick[T_H0] ? m_v : m_h;
  assign h_operand_re = tick[T_H0] ? v_re[3] : h_re;
  assign h_operand_im = tick[T_H0] ? v_im[3] : h_im;

  always_comb begin
    h_addend_re = v_re[0];
    h_addend_im = v_im[0];
    if (tick[T_H1]) begin
      h_addend_re = v_re[2];
      h_addend_im = v_im[2];
    end else if (tick[T_H3]) begin
      h_addend_re = v_re[1];
      h_addend_im = v_im[1];
    end
  end

  always_ff @(posedge clk) begin
    if (tick[T_H1] || tick[T_H3] || tick[T_H5]) begin
      h_re <= V_W'(prod2_re >>> M_FRAC) + h_addend_re;
      h_im <= V_W'(prod2_im >>> M_FRAC) + h_addend_im;
    end
  end

  // Round the interpolated sample to the sample width
  // Saturate when the bits above the sample width disagree with its sign
  function automatic logic signed [SAMPLE_W-1:0] saturate_y(logic [Y_W-1:0] value);
    if (value[Y_W-1:SAMPLE_W-1] == '0 || value[Y_W-1:SAMPLE_W-1] == '1) begin
      return value[SAMPLE_W-1:0];
    end
    return value[Y_W-1] ? {1'b1, {(SAMPLE_W - 1) {1'b0}}} : {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  endfunction

  // Saturate when the bits above the sample width disagree with its sign
  function automatic logic signed [SAMPLE_W-1:0] saturate_rot(logic [ROT_W-1:0] value);
    if (value[ROT_W-1:SAMPLE_W-1] == '0 || value[ROT_W-1:SAMPLE_W-1] == '1) begin
      return value[SAMPLE_W-1:0];
    end
    return value[ROT_W-1] ? {1'b1, {(SAMPLE_W - 1) {1'b0}}} : {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  endfunction

  logic signed [SAMPLE_W-1:0] y_re;
  logic signed [SAMPLE_W-1:0] y_im;

  always_ff @(posedge clk) begin
    if (tick[T_Y]) begin
      y_re <= saturate_y(Y_W'((h_re + V_W'(1 << (V_FRAC - 1))) >>> V_FRAC));
      y_im <= saturate_y(Y_W'((h_im + V_W'(1 << (V_FRAC - 1))) >>> V_FRAC));
    end
  end

  // Horner steps and the derotation share one multiplier per component
  logic signed [   V_W-1:0] mul_data_re;
  logic signed [   V_W-1:0] mul_data_im;
  logic signed [SINE_W-1:0] mul_coef_re;
  logic signed [SINE_W-1:0] mul_coef_im;

  always_comb begin
    mul_data_re = h_operand_re;
    mul_data_im = h_operand_im;
    mul_coef_re = h_m;
    mul_coef_im = h_m;
    if (tick[T_D0]) begin
      mul_data_re = V_W'(y_re);
      mul_data_im = V_W'(y_im);
      mul_coef_re = cos_h;
      mul_coef_im = cos_h;
    end else if (tick[T_D1]) begin
      mul_data_re = V_W'(y_im);
      mul_data_im = V_W'(y_re);
      mul_coef_re = sin_h;
      mul_coef_im = sin_h;
    end
  end

  always_ff @(posedge clk) begin
    if (tick[T_H0] || tick[T_H2] || tick[T_H4] || tick[T_D0] || tick[T_D1]) begin
      prod2_re <= H_PROD_W'(mul_data_re) * H_PROD_W'(mul_coef_re);
      prod2_im <= H_PROD_W'(mul_data_im) * H_PROD_W'(mul_coef_im);
    end
  end

  // Derotation by exp(-j phase): (re cos + im sin) + j (im cos - re sin)
  logic signed [ROT_ACC_W-1:0] rot_acc_re;
  logic signed [ROT_ACC_W-1:0] rot_acc_im;
  localparam logic signed [ROT_ACC_W-1:0] ROT_ROUND = ROT_ACC_W'(1) << (SINE_W - 2);

  always_ff @(posedge clk) begin
    if (tick[T_D1]) begin
      rot_acc_re <= ROT_ACC_W'(prod2_re) + ROT_ROUND;
      rot_acc_im <= ROT_ACC_W'(prod2_im) + ROT_ROUND;
    end else if (tick[T_D2]) begin
      rot_acc_re <= rot_acc_re + ROT_ACC_W'(prod2_re);
      rot_acc_im <= rot_acc_im - ROT_ACC_W'(prod2_im);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= tick[T_OUT] && enable;
    end
  end

  always_ff @(posedge clk) begin
    if (tick[T_OUT]) begin
      out_value.re <= saturate_rot(ROT_W'(rot_acc_re >>> (SINE_W - 1)));
      out_value.im <= saturate_rot(ROT_W'(rot_acc_im >>> (SINE_W - 1)));
      out_blank    <= blank_h;
      out_instants <= instants_h;
    end
  end

`ifndef SYNTHESIS
  // Jobs at least 16 cycles apart, so no stage is shared by two jobs
  a_job_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |=> !job_start [* 15])
  else $error("scv_resamp_branch: jobs closer than 16 cycles");

  // The sum and product stages carry only steps of a running job
  a_sum_follows_step :
  assert property (@(posedge clk) disable iff (!rst_n) sum_valid |-> $past(v_active))
  else $error("scv_resamp_branch: polynomial sum without a step");

  a_prod_follows_sum :
  assert property (@(posedge clk) disable iff (!rst_n) prod_valid |-> $past(sum_valid))
  else $error("scv_resamp_branch: product without a sum");

  a_job_after_shift :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> $past(shift))
  else $error("scv_resamp_branch: job without a new tap");
`endif

endmodule
