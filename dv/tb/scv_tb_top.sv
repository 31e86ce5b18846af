// Top-level testbench of scv_demod

`timescale 1ps / 1ps

module scv_tb_top;
  import scv_pkg::*;
  import scv_tb_pkg::*;

  // The ADC clock is exactly 23 processing cycles and is offset from the
  // processing edges, so the two domains never sample on the same timestep.
  localparam int CLK_HALF   = CLK_PERIOD / 2;
  localparam int ADC_HALF   = CLK_PER_ADC * CLK_HALF;

  logic clk;
  logic clk_adc;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  initial begin
    clk_adc = 1'b0;
    #(ADC_OFFSET);
    forever #(ADC_HALF) clk_adc = ~clk_adc;
  end

  scv_adc_if  adc_if (.clk_adc(clk_adc));
  scv_apb_if  apb_if (.clk(clk));
  scv_axis_if hp_if  (.clk(clk));
  scv_axis_if lp_if  (.clk(clk));
  scv_axis_if mon_if (.clk(clk));

  assign hp_if.rst_n  = apb_if.rst_n;
  assign lp_if.rst_n  = apb_if.rst_n;
  assign mon_if.rst_n = apb_if.rst_n;

  logic [AXIS_SOFT_W-1:0]      hp_tdata;
  logic [AXIS_SOFT_USER_W-1:0] hp_tuser;
  logic [AXIS_SOFT_W-1:0]      lp_tdata;
  logic [AXIS_SOFT_USER_W-1:0] lp_tuser;
  logic [AXIS_MON_W-1:0]       mon_tdata;
  logic [AXIS_MON_USER_W-1:0]  mon_tuser;
  logic                        irq;

  assign hp_if.tdata  = 32'(hp_tdata);
  assign hp_if.tuser  = 32'(hp_tuser);
  assign lp_if.tdata  = 32'(lp_tdata);
  assign lp_if.tuser  = 32'(lp_tuser);
  assign mon_if.tdata = 32'(mon_tdata);
  assign mon_if.tuser = 32'(mon_tuser);
  assign apb_if.irq   = irq;

  scv_demod dut (
    .clk_adc          (clk_adc),
    .rst_adc_n        (adc_if.rst_n),
    .adc_i            (adc_if.adc_i),
    .adc_q            (adc_if.adc_q),
    .clk              (clk),
    .rst_n            (apb_if.rst_n),
    .psel             (apb_if.psel),
    .penable          (apb_if.penable),
    .pwrite           (apb_if.pwrite),
    .paddr            (apb_if.paddr),
    .pwdata           (apb_if.pwdata),
    .pstrb            (apb_if.pstrb),
    .pprot            (apb_if.pprot),
    .pready           (apb_if.pready),
    .prdata           (apb_if.prdata),
    .pslverr          (apb_if.pslverr),
    .agc_word         (adc_if.agc_word),
    .afc_word         (adc_if.afc_word),
    .m_axis_hp_tvalid (hp_if.tvalid),
    .m_axis_hp_tready (hp_if.tready),
    .m_axis_hp_tdata  (hp_tdata),
    .m_axis_hp_tuser  (hp_tuser),
    .m_axis_hp_tlast  (hp_if.tlast),
    .m_axis_lp_tvalid (lp_if.tvalid),
    .m_axis_lp_tready (lp_if.tready),
    .m_axis_lp_tdata  (lp_tdata),
    .m_axis_lp_tuser  (lp_tuser),
    .m_axis_lp_tlast  (lp_if.tlast),
    .m_axis_mon_tvalid(mon_if.tvalid),
    .m_axis_mon_tready(mon_if.tready),
    .m_axis_mon_tdata (mon_tdata),
    .m_axis_mon_tuser (mon_tuser),
    .m_axis_mon_tlast (mon_if.tlast),
    .irq              (irq)
  );

  // Design assertions sample flops that are still random before the first
  // reset reaches them, so they stay off until two edges into that reset
  initial begin
    $assertoff(0, dut);
    @(negedge apb_if.rst_n);
    repeat (2) @(posedge clk);
    $asserton(0, dut);
  end

  // Reset window: cycles since rst_n rose. Checks start with the first reset,
  // because the outputs are random before it.
  logic [2:0] release_cycles;
  logic       reset_seen;

  initial reset_seen = 1'b0;

  always @(negedge apb_if.rst_n) reset_seen <= 1'b1;

  always_ff @(posedge clk or negedge apb_if.rst_n) begin
    if (!apb_if.rst_n) release_cycles <= '0;
    else if (release_cycles != '1) release_cycles <= release_cycles + 1'b1;
  end

  // Nothing is offered or completed while the processing domain is in reset
  // and for three cycles after it is released. Those cycles hold the first
  // three rising edges after the release, so a beat or pready raised at the
  // third edge is only taken at the fourth, after the window.
  property p_quiet_in_reset;
    @(posedge clk) reset_seen && (!apb_if.rst_n || release_cycles < 3'(RESET_WINDOW)) |->
      !apb_if.pready && !hp_if.tvalid && !lp_if.tvalid && !mon_if.tvalid && !irq;
  endproperty
  a_quiet_in_reset : assert property (p_quiet_in_reset)
    else $error("cycle %0d of the reset window: pready %b, tvalid hp %b lp %b mon %b, irq %b",
                $sampled(release_cycles), $sampled(apb_if.pready), $sampled(hp_if.tvalid),
                $sampled(lp_if.tvalid), $sampled(mon_if.tvalid), $sampled(irq));

  // Reset assertion is asynchronous, so the outputs drop before the next edge
  always @(negedge apb_if.rst_n) begin
    #(CLK_PERIOD / 8);
    if (apb_if.pready !== 1'b0 || hp_if.tvalid !== 1'b0 || lp_if.tvalid !== 1'b0 ||
        mon_if.tvalid !== 1'b0 || irq !== 1'b0)
      $error("outputs set %0d ps after rst_n fell: pready %b, tvalid hp %b lp %b mon %b, irq %b",
             CLK_PERIOD / 8, apb_if.pready, hp_if.tvalid, lp_if.tvalid, mon_if.tvalid, irq);
  end

  // Tuner words are registered outputs and must be known outside reset
  property p_known_tuner_words;
    @(posedge clk) disable iff (!apb_if.rst_n) !$isunknown({adc_if.agc_word, adc_if.afc_word});
  endproperty
  a_known_tuner_words : assert property (p_known_tuner_words)
    else $error("agc_word or afc_word unknown");

  property p_known_irq;
    @(posedge clk) disable iff (!apb_if.rst_n) !$isunknown(irq);
  endproperty
  a_known_irq : assert property (p_known_irq)
    else $error("irq unknown");

  scv_env env;

  initial begin
    env = new(adc_if, apb_if, hp_if, lp_if, mon_if);
    env.run();
  end
endmodule
