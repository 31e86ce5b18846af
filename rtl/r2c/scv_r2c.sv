// Real-to-complex conversion, channel filtering and CW rejection for one branch.
//
// The sample is mixed to zero frequency (a quarter turn per sample at low IF, plus
// nco_freq), decimated by 2 in a halfband and passed through the channel filter,
// which interpolates by 2 again so the output stream is complex at the ADC rate.
// Three cascaded adaptive notches follow, then a slow level normalization. Each
// output carries the blank flag and mixing phase of the ADC sample it is centred on.
module scv_r2c
  import scv_pkg::*;
  import scv_r2c_tables_pkg::*;
#(
    parameter type sample_t = scv_sample_t
) (
    input  logic                             clk,
    // The reset also disables the concurrent assertions, which Verilator sees
    // as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only the input format, notch and level fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  scv_cfg_t                         cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             enable,
    input  logic signed    [      NCO_W-1:0] nco_freq,
    input  logic                             in_valid,
    // The mixer sets the phase field, so the incoming one is unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  sample_t                          in_sample,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             out_valid,
    output sample_t                          out_sample,
    output scv_notch_rep_t [NUM_NOTCHES-1:0] notch_rep
);

  localparam int unsigned PHASE_GAP = 16;
  localparam int unsigned NOTCH_POLE_SHIFT = 8;
  localparam logic [NOTCH_RADIUS_W-1:0] POLE_RADIUS = NOTCH_RADIUS_W'(
      (1 << NOTCH_RADIUS_W) - (1 << (NOTCH_RADIUS_W - NOTCH_POLE_SHIFT))
  );

  // Mixer
  logic                      mix_valid;
  scv_cplx_t                 mix_value;
  logic                      mix_blank;
  logic signed [PHASE_W-1:0] mix_phase;

  scv_r2c_mixer u_mixer (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .input_zif(cfg.input_zif),
      .nco_freq (nco_freq),
      .in_valid (in_valid && enable),
      .in_value (in_sample.value),
      .in_blank (in_sample.blank),
      .out_valid(mix_valid),
      .out_value(mix_value),
      .out_blank(mix_blank),
      .out_phase(mix_phase)
  );

  // Blank flags at the output. The halfband keeps the odd mixer samples, which
  // takes one sample off the sum of the two centre delays.
  logic                      line_blank;
  logic signed [PHASE_W-1:0] line_phase;

  scv_r2c_blank #(
      .DELAY(HB_SPAN / 2 + CF_SPAN - 1),
      .DEPTH(128)
  ) u_blank (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (mix_valid),
      .in_blank (mix_blank),
      .in_phase (mix_phase),
      .out_taken(out_valid),
      .out_blank(line_blank),
      .out_phase(line_phase)
  );

  // Halfband decimation
  logic      half_valid;
  scv_cplx_t half_value;
  logic      half_blank;

  scv_r2c_fir #(
      .STEPS   (HB_STEPS),
      .SPAN    (HB_SPAN),
      .STRIDE  (2),
      .DECIMATE(2),
      .DEPTH   (128),
      .COEF0   (HB_COEF)
  ) u_halfband (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (mix_valid),
      .in_value (mix_value),
      .in_blank (mix_blank),
      .out_valid(half_valid),
      .out_value(half_value),
      .out_blank(half_blank)
  );

  // Channel filter, both polyphase outputs
  logic      chan_valid;
  scv_cplx_t chan_value;
  logic      chan_blank;

  scv_r2c_fir #(
      .STEPS    (CF_STEPS),
      .SPAN     (CF_SPAN),
      .STRIDE   (1),
      .DECIMATE (1),
      .DEPTH    (128),
      .TWO_PHASE(1'b1),
      .PHASE_GAP(PHASE_GAP),
      .COEF0    (CF_COEF0),
      .COEF1    (CF_COEF1)
  ) u_channel (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .in_valid (half_valid),
      .in_value (half_value),
      .in_blank (half_blank),
      .out_valid(chan_valid),
      .out_value(chan_value),
      .out_blank(chan_blank)
  );

  // Notch cascade, skipped entirely while notches are disabled
  logic                                   notch_enable;
  logic                                   notch_valid;
  scv_cplx_t                              notch_value;
  logic                                   notch_blank;
  logic      [NUM_NOTCHES-1:0]            notch_locked;
  logic      [NUM_NOTCHES-1:0][NCO_W-1:0] notch_angle;

  assign notch_enable = enable && cfg.notch_enable;

  scv_r2c_notch #(
      .POLE_SHIFT(NOTCH_POLE_SHIFT)
  ) u_notch (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (notch_enable),
      .in_valid     (chan_valid && notch_enable),
      .in_value     (chan_value),
      .in_blank     (chan_blank),
      .out_valid    (notch_valid),
      .out_value    (notch_value),
      .out_blank    (notch_blank),
      .lock_shift   (cfg.notch_lock_shift),
      .release_shift(cfg.notch_release_shift),
      .locked       (notch_locked),
      .angle        (notch_angle)
  );

  // Notch report at the resampled rate, where one sample spans two of ours
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notch_rep <= '0;
    end else begin
      for (int k = 0; k < NUM_NOTCHES; k++) begin
        notch_rep[k].locked <= notch_locked[k];
        notch_rep[k].freq   <= notch_angle[k] << 1;
        notch_rep[k].radius <= POLE_RADIUS;
      end
    end
  end

  // Level normalization
  logic      level_in_valid;
  scv_cplx_t level_in_value;
  logic      level_in_blank;
  scv_cplx_t level_value;

  assign level_in_valid = cfg.notch_enable ? notch_valid : chan_valid;
  assign level_in_value = cfg.notch_enable ? notch_value : chan_value;
  assign level_in_blank = cfg.notch_enable ? notch_blank : chan_blank;

  scv_r2c_level u_level (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .target   (cfg.level_target),
      .in_valid (level_in_valid && enable),
      .in_value (level_in_value),
      .in_blank (level_in_blank),
      .out_valid(out_valid),
      .out_value(level_value)
  );

  always_comb begin
    out_sample       = '0;
    out_sample.value = level_value;
    out_sample.blank = line_blank;
    out_sample.phase = line_phase;
  end

`ifndef SYNTHESIS
  // Output spacing seen by the resampler
  a_out_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |=> !out_valid [* PHASE_GAP - 1])
  else $error("scv_r2c: output samples closer than %0d cycles", PHASE_GAP);

  a_locked_off :
  assert property (@(posedge clk) disable iff (!rst_n) !notch_enable |=> (notch_locked == '0))
  else $error("scv_r2c: notch reports lock while disabled");
`endif

endmodule
