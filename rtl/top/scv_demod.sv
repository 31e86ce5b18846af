// Two-branch diversity COFDM demodulator
module scv_demod
  import scv_pkg::*;
(
    // ADC domain
    input logic                               clk_adc,
    input logic                               rst_adc_n,
    input logic [NUM_BRANCHES-1:0][ADC_W-1:0] adc_i,
    input logic [NUM_BRANCHES-1:0][ADC_W-1:0] adc_q,

    // Processing domain
    input logic clk,
    input logic rst_n,

    // APB4 registers and tables
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    input  logic [             2:0] pprot,
    output logic                    pready,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pslverr,

    // Tuner words
    output logic        [NUM_BRANCHES-1:0][GAIN_W-1:0] agc_word,
    output logic signed [       NCO_W-1:0]             afc_word,

    // High-priority soft bits
    output logic                        m_axis_hp_tvalid,
    input  logic                        m_axis_hp_tready,
    output logic [     AXIS_SOFT_W-1:0] m_axis_hp_tdata,
    output logic [AXIS_SOFT_USER_W-1:0] m_axis_hp_tuser,
    output logic                        m_axis_hp_tlast,

    // Low-priority soft bits
    output logic                        m_axis_lp_tvalid,
    input  logic                        m_axis_lp_tready,
    output logic [     AXIS_SOFT_W-1:0] m_axis_lp_tdata,
    output logic [AXIS_SOFT_USER_W-1:0] m_axis_lp_tuser,
    output logic                        m_axis_lp_tlast,

    // Equalized cells and CSI
    output logic                       m_axis_mon_tvalid,
    input  logic                       m_axis_mon_tready,
    output logic [     AXIS_MON_W-1:0] m_axis_mon_tdata,
    output logic [AXIS_MON_USER_W-1:0] m_axis_mon_tuser,
    output logic                       m_axis_mon_tlast,

    output logic irq
);

  // Processing-domain reset, asynchronous assertion and synchronous release
  logic rst_core_n;

  scv_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(rst_core_n)
  );

  // Port strobes before the reset gate
  logic                                         hp_tvalid;
  logic                                         lp_tvalid;
  logic                                         mon_tvalid;
  logic                                         regs_pready;
  logic                                         regs_irq;

  // Configuration
  scv_cfg_t                                     cfg;
  logic                                         rx_enable;
  logic                                         resync;
  logic                                         boundary;
  scv_tag_t                                     boundary_tag;

  // Time domain
  logic                                         front_valid;
  scv_sample_t          [NUM_BRANCHES-1:0]      front_sample;
  logic                                         sample_gap;
  logic                                         adc_in_reset;
  logic                 [NUM_BRANCHES-1:0]      clip;
  logic                 [NUM_BRANCHES-1:0]      agc_saturated;

  logic                 [NUM_BRANCHES-1:0]      r2c_valid;
  scv_sample_t          [NUM_BRANCHES-1:0]      r2c_sample;
  logic                 [NUM_BRANCHES-1:0][2:0] notch_locked;
  logic signed          [       NCO_W-1:0]      nco_freq;

  logic                                         rs_valid;
  scv_rsample_t                                 rs_sample;
  logic                 [      RATE_W-1:0]      resamp_rate;
  logic                                         resamp_rate_load;
  logic signed          [       NCO_W-1:0]      derot_freq;

  scv_presync_cmd_t                             presync_cmd;
  logic                                         presync_valid;
  scv_presync_result_t                          presync_result;

  // Framer and FFT
  scv_framer_cmd_t                              framer_cmd;
  logic                                         move_valid;
  logic signed          [   WIN_OFS_W-1:0]      move_samples;
  logic                                         overrun;
  logic                                         gap_drop;
  logic                 [            31:0]      sym_cycles;
  logic                                         sym_cycles_valid;

  logic                                         sym_valid;
  logic                                         sym_ready;
  scv_sym_ready_t                               sym_info;
  logic                                         buf_req_valid;
  logic                                         buf_req_ready;
  scv_buf_req_t                                 buf_req;
  logic                                         buf_rsp_valid;
  scv_buf_rsp_t                                 buf_rsp;
  logic                                         sym_release;

  logic                                         cir_start_valid;
  logic                                         cir_start_ready;
  scv_cir_start_t                               cir_start;
  logic                                         aux_req_valid;
  logic                                         aux_req_ready;
  scv_aux_req_t                                 aux_req;
  logic                                         aux_rsp_valid;
  scv_aux_rsp_t                                 aux_rsp;
  logic                                         cir_done;
  logic                 [       EXP_W-1:0]      cir_exponent;

  // Frequency domain
  logic                                         ps_cell_valid;
  logic                                         ps_cell_ready;
  scv_cell_t                                    ps_cell;
  scv_postsync_result_t                         postsync_result;
  scv_tps_cell_t                                tps_cell;
  logic signed          [     PHASE_W-1:0]      timing_drift;
  logic                                         int_search;
  logic                                         int_wide;

  logic                                         ch_cell_valid;
  logic                                         ch_cell_ready;
  scv_chcell_t                                  ch_cell;
  logic                                         rf_cell_valid;
  logic                                         rf_cell_ready;
  scv_chcell_t                                  rf_cell;
  scv_chest_result_t                            chest_result;
  logic                                         chest_flush;
  logic                                         postsync_flush;

  logic                                         eq_cell_valid;
  logic                                         eq_cell_ready;
  scv_eqcell_t                                  eq_cell;
  logic                                         mon_drop;

  logic                                         soft_valid;
  logic                                         soft_ready;
  scv_softcell_t                                soft_cell;
  scv_mer_result_t                              mer_result;

  logic                 [NUM_VERDICTS-1:0]      deliver_ok;
  logic                                         outbuf_drop;
  logic                                         cell_count_err;
  logic                                         sym_delivered;

  // Control and tables
  scv_ctrl_status_t                             ctrl_status;
  scv_events_t                                  events;
  logic                                         tps_pop;
  logic                 [  APB_DATA_W-1:0]      tps_word;

  logic                                         ps_tbl_req_valid;
  logic                                         ps_tbl_req_ready;
  scv_tbl_req_t                                 ps_tbl_req;
  logic                                         ps_tbl_rsp_valid;
  scv_tbl_rsp_t                                 ps_tbl_rsp;
  logic                                         di_tbl_req_valid;
  logic                                         di_tbl_req_ready;
  scv_tbl_req_t                                 di_tbl_req;
  logic                                         di_tbl_rsp_valid;
  scv_tbl_rsp_t                                 di_tbl_rsp;

  logic                 [             1:0]      fft_busy_modes;
  logic                 [             1:0]      ps_busy_modes;
  logic                 [             1:0]      ch_busy_modes;
  logic                 [             1:0]      rf_busy_modes;
  logic                 [             1:0]      eq_busy_modes;
  logic                 [             1:0]      dm_busy_modes;
  logic                 [             1:0]      di_busy_modes;
  logic                 [             1:0]      busy_modes;

  assign busy_modes = fft_busy_modes | ps_busy_modes | ch_busy_modes | rf_busy_modes
                    | eq_busy_modes | dm_busy_modes | di_busy_modes;

  // Capture, AGC, blanker
  scv_front #(
      .word_t  (scv_afifo_word_t),
      .sample_t(scv_sample_t)
  ) u_front (
      .clk_adc      (clk_adc),
      .rst_adc_n    (rst_adc_n),
      .adc_i        (adc_i),
      .adc_q        (adc_q),
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .enable       (rx_enable),
      .out_valid    (front_valid),
      .out_sample   (front_sample),
      .gap          (sample_gap),
      .adc_in_reset (adc_in_reset),
      .agc_word     (agc_word),
      .clip         (clip),
      .agc_saturated(agc_saturated)
  );

  // Notch report of every branch
  scv_notch_rep_t [NUM_BRANCHES-1:0][NUM_NOTCHES-1:0] notch_rep;

  // Mixing and channel filtering per branch
  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_r2c
    scv_r2c #(
        .sample_t(scv_sample_t)
    ) u_r2c (
        .clk       (clk),
        .rst_n     (rst_core_n),
        .cfg       (cfg),
        .enable    (rx_enable),
        .nco_freq  (nco_freq),
        .in_valid  (front_valid),
        .in_sample (front_sample[b]),
        .out_valid (r2c_valid[b]),
        .out_sample(r2c_sample[b]),
        .notch_rep (notch_rep[b])
    );

    for (genvar k = 0; k < NUM_NOTCHES; k++) begin : g_locked
      assign notch_locked[b][k] = notch_rep[b][k].locked;
    end
  end

  // Timing correction
  scv_resamp #(
      .sample_t (scv_sample_t),
      .rsample_t(scv_rsample_t)
  ) u_resamp (
      .clk       (clk),
      .rst_n     (rst_core_n),
      .enable    (rx_enable),
      .in_valid  (r2c_valid),
      .in_sample (r2c_sample),
      .rate      (resamp_rate),
      .rate_load (resamp_rate_load),
      .derot_freq(derot_freq),
      .out_valid (rs_valid),
      .out_sample(rs_sample)
  );

  // Guard correlation
  scv_presync #(
      .rsample_t(scv_rsample_t),
      .cmd_t    (scv_presync_cmd_t),
      .result_t (scv_presync_result_t)
  ) u_presync (
      .clk         (clk),
      .rst_n       (rst_core_n),
      .in_valid    (rs_valid),
      .in_sample   (rs_sample),
      .cmd         (presync_cmd),
      .result_valid(presync_valid),
      .result      (presync_result)
  );

  // Blank records of each window, taken by the refill
  logic           blank_valid;
  logic           blank_ready;
  scv_blank_rec_t blank_rec;

  // Framer, buffers and transform engine
  scv_fft #(
      .rsample_t(scv_rsample_t),
      .buf_req_t(scv_buf_req_t),
      .buf_rsp_t(scv_buf_rsp_t),
      .aux_req_t(scv_aux_req_t),
      .aux_rsp_t(scv_aux_rsp_t)
  ) u_fft (
      .clk             (clk),
      .rst_n           (rst_core_n),
      .cfg             (cfg),
      .in_valid        (rs_valid),
      .in_sample       (rs_sample),
      .gap             (sample_gap),
      .framer_cmd      (framer_cmd),
      .move_valid      (move_valid),
      .move_samples    (move_samples),
      .boundary        (boundary),
      .boundary_tag    (boundary_tag),
      .overrun         (overrun),
      .gap_drop        (gap_drop),
      .sym_cycles      (sym_cycles),
      .sym_cycles_valid(sym_cycles_valid),
      .blank_valid     (blank_valid),
      .blank_ready     (blank_ready),
      .blank_rec       (blank_rec),
      .sym_valid       (sym_valid),
      .sym_ready       (sym_ready),
      .sym_info        (sym_info),
      .buf_req_valid   (buf_req_valid),
      .buf_req_ready   (buf_req_ready),
      .buf_req         (buf_req),
      .buf_rsp_valid   (buf_rsp_valid),
      .buf_rsp         (buf_rsp),
      .sym_release     (sym_release),
      .cir_start_valid (cir_start_valid),
      .cir_start_ready (cir_start_ready),
      .cir_start       (cir_start),
      .aux_req_valid   (aux_req_valid),
      .aux_req_ready   (aux_req_ready),
      .aux_req         (aux_req),
      .aux_rsp_valid   (aux_rsp_valid),
      .aux_rsp         (aux_rsp),
      .cir_done        (cir_done),
      .cir_exponent    (cir_exponent),
      .busy_modes      (fft_busy_modes)
  );

  // Pilot pass, drain, CPE and integer frequency
  // Postsync drops its previous windows only when the flush also stops the
  // framer. A retry keeps the framer running, so its windows stay consecutive
  // windows of one acquisition and keep their pairs.
  assign postsync_flush = chest_flush && !framer_cmd.run;

  scv_postsync #(
      .buf_req_t(scv_buf_req_t),
      .buf_rsp_t(scv_buf_rsp_t),
      .cell_t   (scv_cell_t),
      .tbl_req_t(scv_tbl_req_t),
      .tbl_rsp_t(scv_tbl_rsp_t)
  ) u_postsync (
      .clk          (clk),
      .rst_n        (rst_core_n),
      .sym_valid    (sym_valid),
      .sym_ready    (sym_ready),
      .sym_info     (sym_info),
      .buf_req_valid(buf_req_valid),
      .buf_req_ready(buf_req_ready),
      .buf_req      (buf_req),
      .buf_rsp_valid(buf_rsp_valid),
      .buf_rsp      (buf_rsp),
      .sym_release  (sym_release),
      .timing_drift (timing_drift),
      .int_search   (int_search),
      .int_wide     (int_wide),
      .flush        (postsync_flush),
      .frame_count  (boundary_tag.count),
      .out_valid    (ps_cell_valid),
      .out_ready    (ps_cell_ready),
      .out_cell     (ps_cell),
      .result       (postsync_result),
      .tps_cell     (tps_cell),
      .tbl_req_valid(ps_tbl_req_valid),
      .tbl_req_ready(ps_tbl_req_ready),
      .tbl_req      (ps_tbl_req),
      .tbl_rsp_valid(ps_tbl_rsp_valid),
      .tbl_rsp      (ps_tbl_rsp),
      .busy_modes   (ps_busy_modes)
  );

  // Channel estimation and window placement
  scv_chest #(
      .cell_t   (scv_cell_t),
      .chcell_t (scv_chcell_t),
      .aux_req_t(scv_aux_req_t),
      .aux_rsp_t(scv_aux_rsp_t)
  ) u_chest (
      .clk            (clk),
      .rst_n          (rst_core_n),
      .cfg            (cfg),
      .in_valid       (ps_cell_valid),
      .in_ready       (ps_cell_ready),
      .in_cell        (ps_cell),
      .out_valid      (ch_cell_valid),
      .out_ready      (ch_cell_ready),
      .out_cell       (ch_cell),
      .flush          (chest_flush),
      .frame_count    (boundary_tag.count),
      .plateau_lead   (presync_result.plateau_edge),
      .plateau_trail  (presync_result.plateau_trail),
      .cir_start_valid(cir_start_valid),
      .cir_start_ready(cir_start_ready),
      .cir_start      (cir_start),
      .aux_req_valid  (aux_req_valid),
      .aux_req_ready  (aux_req_ready),
      .aux_req        (aux_req),
      .aux_rsp_valid  (aux_rsp_valid),
      .aux_rsp        (aux_rsp),
      .cir_done       (cir_done),
      .cir_exponent   (cir_exponent),
      .result         (chest_result),
      .busy_modes     (ch_busy_modes)
  );

  // Impulse refill
  scv_refill #(
      .chcell_t   (scv_chcell_t),
      .blank_rec_t(scv_blank_rec_t)
  ) u_refill (
      .clk        (clk),
      .rst_n      (rst_core_n),
      .cfg        (cfg),
      .flush      (chest_flush),
      .blank_valid(blank_valid),
      .blank_ready(blank_ready),
      .blank_rec  (blank_rec),
      .in_valid   (ch_cell_valid),
      .in_ready   (ch_cell_ready),
      .in_cell    (ch_cell),
      .out_valid  (rf_cell_valid),
      .out_ready  (rf_cell_ready),
      .out_cell   (rf_cell),
      .busy_modes (rf_busy_modes)
  );

  // Combining and CSI
  scv_eq #(
      .chcell_t(scv_chcell_t),
      .eqcell_t(scv_eqcell_t)
  ) u_eq (
      .clk              (clk),
      .rst_n            (rst_core_n),
      .in_valid         (rf_cell_valid),
      .in_ready         (rf_cell_ready),
      .in_cell          (rf_cell),
      .out_valid        (eq_cell_valid),
      .out_ready        (eq_cell_ready),
      .out_cell         (eq_cell),
      .m_axis_mon_tvalid(mon_tvalid),
      .m_axis_mon_tready(m_axis_mon_tready),
      .m_axis_mon_tdata (m_axis_mon_tdata),
      .m_axis_mon_tuser (m_axis_mon_tuser),
      .m_axis_mon_tlast (m_axis_mon_tlast),
      .mon_drop         (mon_drop),
      .busy_modes       (eq_busy_modes),
      .cfg              (cfg)
  );

  // Soft decisions and MER
  scv_demap #(
      .eqcell_t  (scv_eqcell_t),
      .softcell_t(scv_softcell_t)
  ) u_demap (
      .clk       (clk),
      .rst_n     (rst_core_n),
      .in_valid  (eq_cell_valid),
      .in_ready  (eq_cell_ready),
      .in_cell   (eq_cell),
      .out_valid (soft_valid),
      .out_ready (soft_ready),
      .out_cell  (soft_cell),
      .mer       (mer_result),
      .busy_modes(dm_busy_modes)
  );

  // Deinterleaving and output buffer
  scv_deint #(
      .softcell_t(scv_softcell_t),
      .tbl_req_t (scv_tbl_req_t),
      .tbl_rsp_t (scv_tbl_rsp_t)
  ) u_deint (
      .clk             (clk),
      .rst_n           (rst_core_n),
      .in_valid        (soft_valid),
      .in_ready        (soft_ready),
      .in_cell         (soft_cell),
      .deliver_ok      (deliver_ok),
      .m_axis_hp_tvalid(hp_tvalid),
      .m_axis_hp_tready(m_axis_hp_tready),
      .m_axis_hp_tdata (m_axis_hp_tdata),
      .m_axis_hp_tuser (m_axis_hp_tuser),
      .m_axis_hp_tlast (m_axis_hp_tlast),
      .m_axis_lp_tvalid(lp_tvalid),
      .m_axis_lp_tready(m_axis_lp_tready),
      .m_axis_lp_tdata (m_axis_lp_tdata),
      .m_axis_lp_tuser (m_axis_lp_tuser),
      .m_axis_lp_tlast (m_axis_lp_tlast),
      .tbl_req_valid   (di_tbl_req_valid),
      .tbl_req_ready   (di_tbl_req_ready),
      .tbl_req         (di_tbl_req),
      .tbl_rsp_valid   (di_tbl_rsp_valid),
      .tbl_rsp         (di_tbl_rsp),
      .outbuf_drop     (outbuf_drop),
      .cell_count_err  (cell_count_err),
      .sym_delivered   (sym_delivered),
      .busy_modes      (di_busy_modes)
  );

  // The deinterleaver's final read of a delivery verdict
  logic verdict_read;
  assign verdict_read = soft_valid && soft_ready && soft_cell.last && soft_cell.tag.flags.deliver;

  // Sequencer, loops, TPS
  scv_ctrl u_ctrl (
      .clk             (clk),
      .rst_n           (rst_core_n),
      .cfg             (cfg),
      .enable          (rx_enable),
      .resync          (resync),
      .sample_valid    (front_valid),
      .sample_gap      (sample_gap),
      .presync_cmd     (presync_cmd),
      .presync_valid   (presync_valid),
      .presync_result  (presync_result),
      .framer_cmd      (framer_cmd),
      .move_valid      (move_valid),
      .move_samples    (move_samples),
      .boundary        (boundary),
      .boundary_tag    (boundary_tag),
      .overrun         (overrun),
      .gap_drop        (gap_drop),
      .postsync_result (postsync_result),
      .tps_cell        (tps_cell),
      .timing_drift    (timing_drift),
      .int_search      (int_search),
      .int_wide        (int_wide),
      .chest_result    (chest_result),
      .chest_flush     (chest_flush),
      .nco_freq        (nco_freq),
      .resamp_rate     (resamp_rate),
      .resamp_rate_load(resamp_rate_load),
      .derot_freq      (derot_freq),
      .afc_word        (afc_word),
      .tps_pop         (tps_pop),
      .tps_word        (tps_word),
      .deliver_ok      (deliver_ok),
      .verdict_read    (verdict_read),
      .verdict_count   (soft_cell.tag.count),
      .status          (ctrl_status)
  );

  // Error and status events; scv_regs derives lock and loss from the status
  always_comb begin
    events              = '0;
    events.overrun      = overrun;
    events.gap          = sample_gap;
    events.cell_count   = cell_count_err;
    events.outbuf_drop  = outbuf_drop;
    events.mon_drop     = mon_drop;
    events.tps_overflow = ctrl_status.tps_overflow;
    events.tps_avail    = !ctrl_status.tps_empty;
  end

  // Registers, tables, statistics
  scv_regs #(
      .tbl_req_t(scv_tbl_req_t),
      .tbl_rsp_t(scv_tbl_rsp_t)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_core_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .pready          (regs_pready),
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
      .mer             (mer_result),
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
      .irq             (regs_irq)
  );

  // Quiet ports in reset
  // The port strobes are also gated with the raw rst_n. A simulation from random
  // state gives rst_core_n no falling edge when its synchronizer starts at 0,
  // and the units' flops would then show their power-up values until the
  // first clock edge instead of dropping with rst_n. We gate with the raw port
  // rather than rst_core_n because rst_core_n is the unbuffered reset net of
  // every unit, which would put thousands of reset pins on a timed data path to
  // the ports. The raw reset is a false path, and on release the strobes are
  // still held low by their own registers until rst_core_n follows.
  assign m_axis_hp_tvalid  = hp_tvalid && rst_n;
  assign m_axis_lp_tvalid  = lp_tvalid && rst_n;
  assign m_axis_mon_tvalid = mon_tvalid && rst_n;
  assign pready            = regs_pready && rst_n;
  assign irq               = regs_irq && rst_n;

`ifndef SYNTHESIS
  // Port protocols
  scv_demod_checks u_checks (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .pready           (pready),
      .prdata           (prdata),
      .pslverr          (pslverr),
      .irq              (irq),
      .agc_word         (agc_word),
      .afc_word         (afc_word),
      .m_axis_hp_tvalid (m_axis_hp_tvalid),
      .m_axis_hp_tready (m_axis_hp_tready),
      .m_axis_hp_tdata  (m_axis_hp_tdata),
      .m_axis_hp_tuser  (m_axis_hp_tuser),
      .m_axis_hp_tlast  (m_axis_hp_tlast),
      .m_axis_lp_tvalid (m_axis_lp_tvalid),
      .m_axis_lp_tready (m_axis_lp_tready),
      .m_axis_lp_tdata  (m_axis_lp_tdata),
      .m_axis_lp_tuser  (m_axis_lp_tuser),
      .m_axis_lp_tlast  (m_axis_lp_tlast),
      .m_axis_mon_tvalid(m_axis_mon_tvalid),
      .m_axis_mon_tready(m_axis_mon_tready),
      .m_axis_mon_tdata (m_axis_mon_tdata),
      .m_axis_mon_tuser (m_axis_mon_tuser),
      .m_axis_mon_tlast (m_axis_mon_tlast)
  );
`endif

endmodule
