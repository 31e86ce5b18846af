// ADC capture, clock crossing and per-branch conditioning
//
// The ADC domain registers both branches, flags clipped words and writes one
// crossing word per ADC clock into the asynchronous FIFO. The processing side
// pops at most once every POP_SPACING cycles and runs each branch through DC
// removal, the impulse blanker, I/Q correction and the AGC measurement.
module scv_front
  import scv_pkg::*;
#(
    parameter type word_t   = scv_afifo_word_t,
    parameter type sample_t = scv_sample_t
) (
    // ADC domain
    input logic                               clk_adc,
    input logic                               rst_adc_n,
    input logic [NUM_BRANCHES-1:0][ADC_W-1:0] adc_i,
    input logic [NUM_BRANCHES-1:0][ADC_W-1:0] adc_q,

    // Processing domain
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  scv_cfg_t                                cfg,
    input  logic                                    enable,
    output logic                                    out_valid,
    output sample_t  [NUM_BRANCHES-1:0]             out_sample,
    output logic                                    gap,
    output logic                                    adc_in_reset,
    output logic     [NUM_BRANCHES-1:0][GAIN_W-1:0] agc_word,
    output logic     [NUM_BRANCHES-1:0]             clip,
    output logic     [NUM_BRANCHES-1:0]             agc_saturated
);

  localparam int unsigned POP_SPACING = 16;
  localparam int unsigned SPACING_W = $clog2(POP_SPACING);
  localparam logic signed [ADC_W-1:0] ADC_MAX = {1'b0, {(ADC_W - 1) {1'b1}}};
  localparam logic signed [ADC_W-1:0] ADC_MIN = {1'b1, {(ADC_W - 1) {1'b0}}};

  // Reset synchronizers
  logic adc_rst_n;
  logic core_rst_n;

  scv_rst_sync u_adc_rst_sync (
      .clk      (clk_adc),
      .rst_in_n (rst_adc_n),
      .rst_out_n(adc_rst_n)
  );

  scv_rst_sync u_core_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(core_rst_n)
  );

  // Input format seen from the ADC clock. The bit is quasi-static, because a
  // change of input format makes the receiver re-synchronize anyway.
  logic zif_adc;

  scv_sync u_sync_zif (
      .clk  (clk_adc),
      .rst_n(adc_rst_n),
      .d    (cfg.input_zif),
      .q    (zif_adc)
  );

  // ADC capture and clip detection
  logic  [NUM_BRANCHES-1:0][ADC_W-1:0] capture_i;
  logic  [NUM_BRANCHES-1:0][ADC_W-1:0] capture_q;
  logic                                capture_valid;
  word_t                               write_word;
  logic                                write_valid;
  // An ADC word cannot wait. One refused during the reset handshake is lost,
  // and the gap event that follows covers it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                write_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_adc or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      capture_i     <= '0;
      capture_q     <= '0;
      capture_valid <= 1'b0;
    end else begin
      capture_i     <= adc_i;
      capture_q     <= adc_q;
      capture_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk_adc or negedge adc_rst_n) begin
    if (!adc_rst_n) begin
      write_word  <= '0;
      write_valid <= 1'b0;
    end else begin
      write_valid <= capture_valid;
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        write_word.branch[b].i <= capture_i[b];
        write_word.branch[b].q <= zif_adc ? capture_q[b] : '0;
        write_word.clip[b] <= (capture_i[b] == ADC_MAX) || (capture_i[b] == ADC_MIN)
            || (zif_adc && ((capture_q[b] == ADC_MAX) || (capture_q[b] == ADC_MIN)));
      end
    end
  end

  // Clock crossing
  logic  read_valid;
  logic  read_ready;
  word_t read_word;
  logic  fifo_restart;
  logic  adc_reset_seen;

  scv_afifo #(
      .word_t(word_t),
      .DEPTH (AFIFO_DEPTH)
  ) u_afifo (
      .wr_clk       (clk_adc),
      .wr_rst_n     (adc_rst_n),
      .wr_valid     (write_valid),
      .wr_ready     (write_ready),
      .wr_data      (write_word),
      .rd_clk       (clk),
      .rd_rst_n     (core_rst_n),
      .rd_valid     (read_valid),
      .rd_ready     (read_ready),
      .rd_data      (read_word),
      .rd_restart   (fifo_restart),
      .rd_peer_reset(adc_reset_seen)
  );

  // Pop pacing
  logic [SPACING_W-1:0] spacing_count;
  logic                 pop;

  assign read_ready = (spacing_count == SPACING_W'(POP_SPACING - 1));
  assign pop        = read_valid && read_ready;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      spacing_count <= SPACING_W'(POP_SPACING - 1);
    end else if (pop) begin
      spacing_count <= '0;
    end else if (spacing_count != SPACING_W'(POP_SPACING - 1)) begin
      spacing_count <= spacing_count + 1'b1;
    end
  end

  // Gap event. The restart that ends a processing-domain reset raises no gap,
  // because everything downstream was reset with it.
  logic own_restart_pending;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      own_restart_pending <= 1'b1;
      gap                 <= 1'b0;
      adc_in_reset        <= 1'b0;
    end else begin
      if (fifo_restart) begin
        own_restart_pending <= 1'b0;
      end
      gap          <= fifo_restart && !own_restart_pending;
      adc_in_reset <= adc_reset_seen;
    end
  end

  // Popped word
  logic  sample_valid;
  word_t sample_word;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sample_valid <= 1'b0;
    end else begin
      sample_valid <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      sample_word <= read_word;
    end
  end

  // Branch datapaths
  logic [NUM_BRANCHES-1:0] branch_valid;
  logic [NUM_BRANCHES-1:0] branch_clip;
  scv_cplx_t [NUM_BRANCHES-1:0] branch_value;
  logic [NUM_BRANCHES-1:0] branch_blank;
  logic [NUM_BRANCHES-1:0] power_valid;
  logic [NUM_BRANCHES-1:0][2*SAMPLE_W-1:0] power_square_re;
  logic [NUM_BRANCHES-1:0][2*SAMPLE_W-1:0] power_square_im;

  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_branch
    scv_front_branch u_branch (
        .clk            (clk),
        .rst_n          (core_rst_n),
        .cfg            (cfg),
        .enable         (enable),
        .in_valid       (sample_valid),
        .in_i           (sample_word.branch[b].i),
        .in_q           (sample_word.branch[b].q),
        .in_clip        (sample_word.clip[b]),
        .out_valid      (branch_valid[b]),
        .out_value      (branch_value[b]),
        .out_blank      (branch_blank[b]),
        .out_clip       (branch_clip[b]),
        .power_valid    (power_valid[b]),
        .power_square_re(power_square_re[b]),
        .power_square_im(power_square_im[b])
    );

    scv_front_agc u_agc (
        .clk         (clk),
        .rst_n       (core_rst_n),
        .cfg         (cfg),
        .enable      (enable),
        .in_valid    (power_valid[b]),
        .in_square_re(power_square_re[b]),
        .in_square_im(power_square_im[b]),
        .in_clip     (branch_clip[b]),
        .agc_word    (agc_word[b]),
        .saturated   (agc_saturated[b])
    );
  end

  // Output
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      out_valid <= 1'b0;
      clip      <= '0;
    end else begin
      out_valid <= branch_valid[0] && enable;
      clip      <= branch_valid[0] && enable ? branch_clip : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (branch_valid[0]) begin
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        out_sample[b].value <= branch_value[b];
        out_sample[b].blank <= branch_blank[b];
        out_sample[b].phase <= '0;
      end
    end
  end

`ifndef SYNTHESIS
  // Checks start once the reset has been released. A flop is used instead of
  // the reset net itself, which Verilator would report as a synchronous use.
  logic checks_on;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  a_pop_spacing :
  assert property (@(posedge clk) disable iff (!checks_on) pop |=> !pop [* POP_SPACING - 1])
  else $error("scv_front: pops closer than %0d cycles", POP_SPACING);

  a_branches_aligned :
  assert property (@(posedge clk) disable iff (!checks_on)
    branch_valid == {NUM_BRANCHES{branch_valid[0]}})
  else $error("scv_front: branch pipelines out of step");

  a_blank_is_zero :
  assert property (@(posedge clk) disable iff (!checks_on)
    out_valid |-> (out_sample[0].blank == 1'b0) || (out_sample[0].value == '0))
  else $error("scv_front: blanked sample not zeroed");

  a_clip_with_sample :
  assert property (@(posedge clk) disable iff (!checks_on) (clip != '0) |-> out_valid)
  else $error("scv_front: clip pulse without a sample");

  a_gap_pulse :
  assert property (@(posedge clk) disable iff (!checks_on) gap |=> !gap)
  else $error("scv_front: gap longer than one cycle");
`endif

endmodule
