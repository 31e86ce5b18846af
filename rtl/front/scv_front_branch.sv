// DC removal, impulse blanker and I/Q imbalance correction for one branch
//
// Each sample runs through a fixed pipeline and the next one arrives at least
// 16 cycles later, so every adaptive loop has closed before it is used again.
// The blanker compares each sample's L1 magnitude with blank_factor/2 times a
// tracked envelope, and zeroes a run around every confirmed sample above it,
// so the samples pass through a fixed delay line that gives the look-ahead
// for blank_pre. At zero IF the imaginary part is corrected by an
// adaptive phase term (I leaking into Q) and an adaptive gain term, and one
// multiplier is shared by all products of a sample.
module scv_front_branch
  import scv_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    // Only the front fields of the configuration are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  scv_cfg_t                   cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       enable,
    input  logic                       in_valid,
    input  logic      [     ADC_W-1:0] in_i,
    input  logic      [     ADC_W-1:0] in_q,
    input  logic                       in_clip,
    output logic                       out_valid,
    output scv_cplx_t                  out_value,
    output logic                       out_blank,
    output logic                       out_clip,
    output logic                       power_valid,
    output logic      [2*SAMPLE_W-1:0] power_square_re,
    output logic      [2*SAMPLE_W-1:0] power_square_im
);

  localparam int unsigned STAGES = 14;
  localparam int unsigned MIN_SPACING = 16;
  // The DC loop starts at a gain of 2^-12 and halves its gain each time the
  // sample count since enable doubles, from 2^13 samples on, down to
  // 2^-(17 - dc_trim). Until the last gear this is close to a running mean,
  // the best a data-blind estimate can do against the content of the carriers
  // next to 0 Hz.
  localparam int unsigned DC_SHIFT = 17;
  localparam int unsigned DC_FAST_SHIFT = 12;
  localparam int unsigned DC_GEARS = DC_SHIFT - DC_FAST_SHIFT;
  localparam int unsigned DC_COUNT_W = DC_SHIFT + 1;
  localparam int unsigned ENV_SHIFT = 10;
  localparam int unsigned IQ_FRAC = 15;
  localparam int unsigned PHASE_MU_SHIFT = 8;
  localparam int unsigned GAIN_MU_SHIFT = 9;
  localparam int unsigned DIFF_W = SAMPLE_W + 1;
  localparam int unsigned MAG_W = SAMPLE_W + 1;
  localparam int unsigned DC_ACC_W = SAMPLE_W + DC_SHIFT + 1;
  localparam int unsigned ENV_ACC_W = MAG_W + ENV_SHIFT;
  localparam int unsigned THRESHOLD_W = MAG_W + 4;
  localparam int unsigned PRODUCT_W = 2 * SAMPLE_W;
  localparam int unsigned COEF_ACC_W = 32;
  localparam int unsigned ADC_SHIFT = SAMPLE_W - ADC_W;
  localparam int unsigned THRESHOLD_FLOOR = 1 << (ADC_SHIFT + 2);
  // A run starts only where a second sample above the threshold follows
  // within BLANK_SPAN samples, which keeps false runs rare at low IF.
  localparam int unsigned BLANK_SPAN = 3;
  localparam int unsigned BLANK_RUN_W = $bits(cfg.blank_pre);
  localparam int unsigned BLANK_PRE_MAX = (1 << BLANK_RUN_W) - 1;
  localparam int unsigned LINE_DELAY = BLANK_PRE_MAX + BLANK_SPAN;
  localparam int unsigned RUN_COUNT_W = BLANK_RUN_W + 1;
  localparam int unsigned LINE_LENGTH = LINE_DELAY + 1;
  localparam int unsigned FILL_W = $clog2(LINE_LENGTH + 1);

  typedef logic signed [SAMPLE_W-1:0] sample_value_t;

  localparam logic signed [PRODUCT_W:0] SAMPLE_MAX = (PRODUCT_W + 1)'(2 ** (SAMPLE_W - 1) - 1);
  localparam logic signed [PRODUCT_W:0] SAMPLE_MIN = -(PRODUCT_W + 1)'(2 ** (SAMPLE_W - 1));

  function automatic sample_value_t saturate(logic signed [PRODUCT_W:0] value);
    if (value > SAMPLE_MAX) begin
      return sample_value_t'(SAMPLE_MAX);
    end else if (value < SAMPLE_MIN) begin
      return sample_value_t'(SAMPLE_MIN);
    end
    return sample_value_t'(value);
  endfunction

  function automatic logic signed [COEF_ACC_W-1:0] add_saturate(logic signed [COEF_ACC_W-1:0] acc,
                                                                logic signed [COEF_ACC_W-1:0] step);
    logic signed [COEF_ACC_W:0] sum;
    sum = {acc[COEF_ACC_W-1], acc} + {step[COEF_ACC_W-1], step};
    if (sum[COEF_ACC_W] != sum[COEF_ACC_W-1]) begin
      return {sum[COEF_ACC_W], {(COEF_ACC_W - 1) {~sum[COEF_ACC_W]}}};
    end
    return sum[COEF_ACC_W-1:0];
  endfunction

  // Stage valids
  logic [STAGES:1] stage_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-1:1], in_valid};
    end
  end

  // Adaptive state
  logic signed   [   DC_ACC_W-1:0] dc_acc_re;
  logic signed   [   DC_ACC_W-1:0] dc_acc_im;
  logic          [ DC_COUNT_W-1:0] dc_settle_count;
  logic                            dc_settled;
  logic          [            2:0] dc_gear;
  logic          [            2:0] dc_gear_count;
  logic          [            2:0] dc_gear_last;
  logic          [  ENV_ACC_W-1:0] env_acc;
  logic signed   [ COEF_ACC_W-1:0] phase_acc;
  logic signed   [ COEF_ACC_W-1:0] gain_acc;
  sample_value_t                   dc_re;
  sample_value_t                   dc_im;
  logic          [      MAG_W-1:0] envelope;
  logic          [THRESHOLD_W-1:0] threshold;
  logic          [THRESHOLD_W-1:0] threshold_raw;
  logic                            envelope_primed;
  sample_value_t                   phase_coef;
  sample_value_t                   gain_coef;
  logic                            iq_active;

  assign dc_settled    = dc_settle_count[DC_COUNT_W-1];
  assign dc_re         = sample_value_t'(dc_acc_re >>> DC_SHIFT);
  assign dc_im         = sample_value_t'(dc_acc_im >>> DC_SHIFT);
  assign envelope      = env_acc[ENV_ACC_W-1-:MAG_W];
  assign phase_coef    = phase_acc[COEF_ACC_W-1-:SAMPLE_W];
  assign gain_coef     = gain_acc[COEF_ACC_W-1-:SAMPLE_W];
  assign iq_active     = cfg.input_zif && cfg.iq_enable;
  assign threshold_raw = (THRESHOLD_W'(envelope) * THRESHOLD_W'(cfg.blank_factor)) >> 1;

  // DC gear: 0 below 2^13 samples, one more per doubling, DC_GEARS from 2^17 on,
  // and never past the last gear that dc_trim leaves
  assign dc_gear_last  = (cfg.dc_trim > 3'(DC_GEARS)) ? '0 : 3'(DC_GEARS) - cfg.dc_trim;

  always_comb begin
    dc_gear_count = 3'(DC_GEARS);
    for (int g = DC_GEARS - 1; g >= 0; g--) begin
      if ((dc_settle_count >> (DC_FAST_SHIFT + 1 + g)) == '0) begin
        dc_gear_count = 3'(g);
      end
    end
    dc_gear = (dc_gear_count > dc_gear_last) ? dc_gear_last : dc_gear_count;
  end

  // Stage 1: ADC word to sample scale, DC offset removed
  logic signed [DIFF_W-1:0] diff_re_1;
  logic signed [DIFF_W-1:0] diff_im_1;
  logic                     clip_1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      diff_re_1 <= DIFF_W'(signed'({in_i, ADC_SHIFT'(0)})) - DIFF_W'(dc_re);
      diff_im_1 <= cfg.input_zif ? DIFF_W'(signed'({in_q, ADC_SHIFT'(0)})) - DIFF_W'(dc_im) : '0;
      clip_1    <= in_clip;
    end
  end

  // Stage 2: saturate
  sample_value_t y_re_2;
  sample_value_t y_im_2;

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      y_re_2 <= saturate((PRODUCT_W + 1)'(diff_re_1));
      y_im_2 <= saturate((PRODUCT_W + 1)'(diff_im_1));
    end
  end

  // Stages 3 and 4: L1 magnitude
  logic [SAMPLE_W-1:0] abs_re_3;
  logic [SAMPLE_W-1:0] abs_im_3;
  logic [MAG_W-1:0]    mag_4;

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      abs_re_3 <= y_re_2[SAMPLE_W-1] ? SAMPLE_W'(-y_re_2) : SAMPLE_W'(y_re_2);
      abs_im_3 <= y_im_2[SAMPLE_W-1] ? SAMPLE_W'(-y_im_2) : SAMPLE_W'(y_im_2);
    end
    if (stage_valid[3]) begin
      mag_4 <= MAG_W'(abs_re_3) + MAG_W'(abs_im_3);
    end
  end

  // Stage 5: threshold compare, delay line
  typedef struct packed {
    sample_value_t re;
    sample_value_t im;
    logic          clip;
  } line_entry_t;

  logic                       over_5;
  logic        [   MAG_W-1:0] env_in_5;
  logic        [LINE_DELAY:0] over_line;
  line_entry_t [LINE_DELAY:0] sample_line;
  logic        [  FILL_W-1:0] line_fill;
  logic                       line_full;

  assign over_5 = (THRESHOLD_W'(mag_4) > threshold);

  always_ff @(posedge clk) begin
    if (stage_valid[4]) begin
      env_in_5    <= over_5 ? MAG_W'(threshold) : mag_4;
      sample_line <= {sample_line[LINE_DELAY-1:0], {y_re_2, y_im_2, clip_1}};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      over_line <= '0;
      line_fill <= '0;
    end else if (stage_valid[4]) begin
      over_line <= {over_line[LINE_DELAY-1:0], cfg.blank_enable && over_5};
      if (!line_full) begin
        line_fill <= line_fill + 1'b1;
      end
    end
  end

  // Run decision for the sample leaving the line. The tap sits blank_pre
  // samples ahead of it, and a sample above the threshold there is accepted
  // when one of the BLANK_SPAN samples after it is also above, or when it lies
  // within blank_post samples of the last accepted one.
  logic [BLANK_RUN_W-1:0] tap;
  logic                   tap_over;
  logic                   tap_ahead;
  logic                   accept;
  logic [RUN_COUNT_W-1:0] run_count;
  logic                   blank_5;

  assign tap = BLANK_RUN_W'(BLANK_PRE_MAX) - cfg.blank_pre;

  always_comb begin
    tap_over  = over_line[BLANK_SPAN+int'(tap)];
    tap_ahead = 1'b0;
    for (int k = 0; k < BLANK_SPAN; k++) begin
      tap_ahead |= over_line[k+int'(tap)];
    end
  end

  assign accept  = tap_over && (tap_ahead || (run_count > RUN_COUNT_W'(cfg.blank_pre)));
  assign blank_5 = cfg.blank_enable && (accept || (run_count != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_count <= '0;
    end else if (!cfg.blank_enable) begin
      run_count <= '0;
    end else if (stage_valid[5]) begin
      if (accept) begin
        run_count <= RUN_COUNT_W'(cfg.blank_pre) + RUN_COUNT_W'(cfg.blank_post);
      end else if (run_count != '0) begin
        run_count <= run_count - 1'b1;
      end
    end
  end

  // Stage 6: zero blanked samples, envelope error. The line is not reset, so
  // its entries are sent as zeros until every one has been written once.
  sample_value_t             z_re_6;
  sample_value_t             z_im_6;
  logic                      blank_6;
  logic                      clip_6;
  logic signed   [MAG_W+1:0] env_step_6;
  line_entry_t               line_out;

  assign line_full = (line_fill == FILL_W'(LINE_LENGTH));
  assign line_out  = sample_line[LINE_DELAY];

  always_ff @(posedge clk) begin
    if (stage_valid[5]) begin
      z_re_6     <= (blank_5 || !line_full) ? '0 : line_out.re;
      z_im_6     <= (blank_5 || !line_full || !cfg.input_zif) ? '0 : line_out.im;
      blank_6    <= blank_5;
      clip_6     <= line_full && line_out.clip;
      env_step_6 <= signed'((MAG_W + 2)'(env_in_5)) - signed'((MAG_W + 2)'(envelope));
    end
  end

  // One multiplier serves the five products of a sample in turn: the phase
  // term (stage 6), the gain term (8), the cross term (10) and the two
  // squares (11, 12), which also feed the AGC measurement.
  sample_value_t                 im1_8;
  sample_value_t                 im2_10;
  logic                          blank_10;
  logic                          clip_10;
  sample_value_t                 multiplier_a;
  sample_value_t                 multiplier_b;
  logic signed   [PRODUCT_W-1:0] product;
  logic                          multiply;

  assign multiply = stage_valid[6] || stage_valid[8] || stage_valid[10] || stage_valid[11]
      || stage_valid[12];

  always_comb begin
    multiplier_a = phase_coef;
    multiplier_b = z_re_6;
    if (stage_valid[8]) begin
      multiplier_a = gain_coef;
      multiplier_b = im1_8;
    end else if (stage_valid[10]) begin
      multiplier_a = z_re_6;
      multiplier_b = im2_10;
    end else if (stage_valid[11]) begin
      multiplier_a = z_re_6;
      multiplier_b = z_re_6;
    end else if (stage_valid[12]) begin
      multiplier_a = im2_10;
      multiplier_b = im2_10;
    end
  end

  always_ff @(posedge clk) begin
    if (multiply) begin
      product <= multiplier_a * multiplier_b;
    end
  end

  // Stage 8: remove the I leak from Q
  always_ff @(posedge clk) begin
    if (stage_valid[7]) begin
      im1_8 <= saturate((PRODUCT_W + 1)'(z_im_6) - (PRODUCT_W + 1)'(product >>> IQ_FRAC));
    end
  end

  // Stage 10: corrected sample
  always_ff @(posedge clk) begin
    if (stage_valid[9]) begin
      im2_10 <= iq_active ? saturate(
          (PRODUCT_W + 1)'(im1_8) + (PRODUCT_W + 1)'(product >>> IQ_FRAC)
      ) : z_im_6;
      blank_10 <= blank_6;
      clip_10 <= clip_6;
    end
  end

  assign out_valid    = stage_valid[10];
  assign out_value.re = z_re_6;
  assign out_value.im = im2_10;
  assign out_blank    = blank_10;
  assign out_clip     = clip_10;

  // Stages 11 to 14: I/Q error terms and the squares for the AGC
  logic signed [PRODUCT_W-1:0] square_re_13;
  logic signed [  PRODUCT_W:0] power_diff_14;

  always_ff @(posedge clk) begin
    if (stage_valid[12]) begin
      square_re_13 <= product;
    end
    if (stage_valid[13]) begin
      power_diff_14 <= (PRODUCT_W + 1)'(square_re_13) - (PRODUCT_W + 1)'(product);
    end
  end

  assign power_valid     = stage_valid[13];
  assign power_square_re = PRODUCT_W'(square_re_13);
  assign power_square_im = PRODUCT_W'(product);

  // Adaptive loops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_acc_re <= '0;
      dc_acc_im <= '0;
      dc_settle_count <= '0;
      env_acc <= '0;
      threshold <= THRESHOLD_W'(THRESHOLD_FLOOR);
      envelope_primed <= 1'b0;
      phase_acc <= '0;
      gain_acc <= '0;
    end else begin
      // DC, frozen on samples above the threshold
      if (stage_valid[4] && !(cfg.blank_enable && over_5)) begin
        dc_acc_re <= dc_acc_re + ((DC_ACC_W'(diff_re_1) <<< DC_GEARS) >>> dc_gear);
        dc_acc_im <= dc_acc_im + ((DC_ACC_W'(diff_im_1) <<< DC_GEARS) >>> dc_gear);
      end

      if (!enable) begin
        dc_settle_count <= '0;
      end else if (stage_valid[4] && !dc_settled) begin
        dc_settle_count <= dc_settle_count + 1'b1;
      end

      // Envelope, preset to the AGC target after reset and while the
      // receiver is off, so the blanker starts near the right level. A
      // blanked sample pulls the envelope only up to the threshold, and the
      // threshold has a floor of 4 ADC LSB, so the envelope can always grow
      // back from a long silence.
      envelope_primed <= enable;
      if (!enable || !envelope_primed) begin
        env_acc <= ENV_ACC_W'({cfg.agc_target, 7'b0}) << ENV_SHIFT;
      end else if (stage_valid[6]) begin
        env_acc <= env_acc + ENV_ACC_W'(env_step_6);
      end
      threshold <= (threshold_raw > THRESHOLD_W'(THRESHOLD_FLOOR))
          ? threshold_raw : THRESHOLD_W'(THRESHOLD_FLOOR);

      // I/Q coefficients
      if (!iq_active) begin
        phase_acc <= '0;
        gain_acc  <= '0;
      end else begin
        if (stage_valid[11] && !blank_10) begin
          phase_acc <= add_saturate(phase_acc, COEF_ACC_W'(product >>> PHASE_MU_SHIFT));
        end
        if (stage_valid[14] && !blank_10) begin
          gain_acc <= add_saturate(gain_acc, COEF_ACC_W'(power_diff_14 >>> GAIN_MU_SHIFT));
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Checks start once the reset has been released. A flop is used instead of
  // the reset net itself, which Verilator would report as a synchronous use.
  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  a_sample_spacing :
  assert property (@(posedge clk) disable iff (!checks_on)
    in_valid |=> !in_valid [* MIN_SPACING - 1])
  else $error("scv_front_branch: samples closer than the pipeline length");

  a_low_if_real :
  assert property (@(posedge clk) disable iff (!checks_on)
    out_valid && !cfg.input_zif |-> (out_value.im == '0))
  else $error("scv_front_branch: imaginary part at low IF");

  a_blanked_zero :
  assert property (@(posedge clk) disable iff (!checks_on)
    out_valid && out_blank |-> (out_value == '0))
  else $error("scv_front_branch: blanked sample not zero");

`endif

endmodule
