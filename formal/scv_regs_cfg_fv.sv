// Proof harness: the active configuration changes only on the boundary strobe
module scv_regs_cfg_fv
  import scv_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      psel,
    input logic                                      penable,
    input logic                                      pwrite,
    input logic              [  APB_ADDR_W-1:0]      paddr,
    input logic              [  APB_DATA_W-1:0]      pwdata,
    input logic              [APB_DATA_W/8-1:0]      pstrb,
    input logic              [             2:0]      pprot,
    input logic                                      boundary,
    input logic              [             1:0]      busy_modes,
    input scv_ctrl_status_t                          ctrl_status,
    input scv_events_t                               events,
    input logic                                      adc_in_reset,
    input logic              [NUM_BRANCHES-1:0]      clip,
    input logic              [NUM_BRANCHES-1:0]      agc_saturated,
    input logic              [NUM_BRANCHES-1:0][2:0] notch_locked,
    input logic              [            31:0]      sym_cycles,
    input logic                                      sym_cycles_valid,
    input logic                                      sym_delivered,
    input scv_mer_result_t                           mer,
    input scv_chest_result_t                         chest_result,
    input logic              [  APB_DATA_W-1:0]      tps_word,
    input logic                                      ps_tbl_req_ready,
    input logic                                      ps_tbl_rsp_valid,
    input scv_tbl_rsp_t                              ps_tbl_rsp,
    input logic                                      di_tbl_req_ready,
    input logic                                      di_tbl_rsp_valid,
    input scv_tbl_rsp_t                              di_tbl_rsp
);

  scv_cfg_t                      cfg;
  logic                          rx_enable;
  logic                          resync;
  logic                          pready;
  logic                          pslverr;
  logic                          irq;
  logic                          tps_pop;
  logic                          ps_tbl_req_valid;
  logic                          di_tbl_req_valid;
  scv_tbl_req_t                  ps_tbl_req;
  scv_tbl_req_t                  di_tbl_req;
  logic         [APB_DATA_W-1:0] prdata;

  scv_regs #(
      .tbl_req_t(scv_tbl_req_t),
      .tbl_rsp_t(scv_tbl_rsp_t)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .pready          (pready),
      .prdata          (prdata),
      .pslverr         (pslverr),
      .cfg             (cfg),
      .rx_enable       (rx_enable),
      .resync          (resync),
      .boundary        (boundary),
      .busy_modes      (busy_modes),
      .ctrl_status     (ctrl_status),
      .events          (events),
      .adc_in_reset    (adc_in_reset),
      .clip            (clip),
      .agc_saturated   (agc_saturated),
      .notch_locked    (notch_locked),
      .sym_cycles      (sym_cycles),
      .sym_cycles_valid(sym_cycles_valid),
      .sym_delivered   (sym_delivered),
      .mer             (mer),
      .chest_result    (chest_result),
      .tps_pop         (tps_pop),
      .tps_word        (tps_word),
      .ps_tbl_req_valid(ps_tbl_req_valid),
      .ps_tbl_req_ready(ps_tbl_req_ready),
      .ps_tbl_req      (ps_tbl_req),
      .ps_tbl_rsp_valid(ps_tbl_rsp_valid),
      .ps_tbl_rsp      (ps_tbl_rsp),
      .di_tbl_req_valid(di_tbl_req_valid),
      .di_tbl_req_ready(di_tbl_req_ready),
      .di_tbl_req      (di_tbl_req),
      .di_tbl_rsp_valid(di_tbl_rsp_valid),
      .di_tbl_rsp      (di_tbl_rsp),
      .irq             (irq)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Previous cycle
  scv_cfg_t cfg_q;
  logic     boundary_q;
  logic     live_q;

  always_ff @(posedge clk) begin
    cfg_q      <= cfg;
    boundary_q <= boundary;
    live_q     <= started_q && rst_n;
  end

  // Every field holds unless the strobe came in the previous cycle
  always_ff @(posedge clk) begin
    if (live_q && rst_n && !boundary_q) begin
      assert (cfg.blind == cfg_q.blind);
      assert (cfg.parity == cfg_q.parity);
      assert (cfg.mode == cfg_q.mode);
      assert (cfg.guard == cfg_q.guard);
      assert (cfg.input_zif == cfg_q.input_zif);
      assert (cfg.afc_tuner == cfg_q.afc_tuner);
      assert (cfg.constel == cfg_q.constel);
      assert (cfg.alpha == cfg_q.alpha);
      assert (cfg.soft4 == cfg_q.soft4);
      assert (cfg.iq_enable == cfg_q.iq_enable);
      assert (cfg.blank_enable == cfg_q.blank_enable);
      assert (cfg.blank_factor == cfg_q.blank_factor);
      assert (cfg.notch_enable == cfg_q.notch_enable);
      assert (cfg.notch_lock_shift == cfg_q.notch_lock_shift);
      assert (cfg.notch_release_shift == cfg_q.notch_release_shift);
      assert (cfg.level_target == cfg_q.level_target);
      assert (cfg.agc_target == cfg_q.agc_target);
      assert (cfg.agc_shift == cfg_q.agc_shift);
      assert (cfg.data_cells_2k == cfg_q.data_cells_2k);
      assert (cfg.data_cells_8k == cfg_q.data_cells_8k);
      assert (cfg.fi_auto == cfg_q.fi_auto);
      assert (cfg.fi_set == cfg_q.fi_set);
      assert (cfg.noise_shift == cfg_q.noise_shift);
      assert (cfg.spread_thr0 == cfg_q.spread_thr0);
      assert (cfg.spread_thr1 == cfg_q.spread_thr1);
      assert (cfg.spread_thr2 == cfg_q.spread_thr2);
      assert (cfg.afc_kp == cfg_q.afc_kp);
      assert (cfg.afc_ki == cfg_q.afc_ki);
      assert (cfg.tim_kp == cfg_q.tim_kp);
      assert (cfg.tim_ki == cfg_q.tim_ki);
      assert (cfg.tuner_settle == cfg_q.tuner_settle);
      assert (cfg.starve_timeout == cfg_q.starve_timeout);
      assert (cfg.lock_symbols == cfg_q.lock_symbols);
      assert (cfg.loss_symbols == cfg_q.loss_symbols);
    end
  end

  // The strobe must be able to change the configuration
  always_ff @(posedge clk) begin
    if (live_q && rst_n) begin
      cover (boundary_q && cfg.mode != cfg_q.mode);
      cover (boundary_q && cfg.loss_symbols != cfg_q.loss_symbols);
      cover (boundary_q && cfg.level_target != cfg_q.level_target);
    end
  end

endmodule
