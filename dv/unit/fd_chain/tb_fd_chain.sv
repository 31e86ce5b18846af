// FFT to deinterleaver chain on a resampled 2K stream
interface fd_chain_if (
    input logic clk
);
  import scv_pkg::*;

  logic                                   rst_n;
  scv_cfg_t                               cfg;

  logic                                   rs_valid;
  scv_rsample_t                           rs_sample;
  scv_framer_cmd_t                        framer_cmd;
  logic                                   chest_flush;
  logic                                   boundary;
  logic                                   overrun;

  logic                                   ps_tbl_req_valid;
  logic                                   ps_tbl_req_ready;
  scv_tbl_req_t                           ps_tbl_req;
  logic                                   di_tbl_req_valid;
  logic                                   di_tbl_req_ready;
  scv_tbl_req_t                           di_tbl_req;

  scv_tps_cell_t                          tps_cell;
  logic                                   ps_cell_taken;
  scv_cell_hdr_t                          ps_cell_hdr;
  logic                                   eq_cell_valid;
  logic                                   eq_cell_ready;
  scv_eqcell_t                            eq_cell;
  scv_mer_result_t                        mer;

  logic                                   hp_valid;
  logic                                   hp_ready;
  logic            [     AXIS_SOFT_W-1:0] hp_data;
  logic            [AXIS_SOFT_USER_W-1:0] hp_user;
  logic                                   hp_last;
  logic                                   lp_valid;
  logic                                   lp_ready;
  logic            [     AXIS_SOFT_W-1:0] lp_data;
  logic            [AXIS_SOFT_USER_W-1:0] lp_user;
  logic                                   lp_last;
  logic                                   mon_valid;
  logic                                   mon_ready;
  logic            [      AXIS_MON_W-1:0] mon_data;
  logic            [ AXIS_MON_USER_W-1:0] mon_user;
  logic                                   mon_last;
  logic                                   mon_drop;
  logic                                   outbuf_drop;
  logic                                   cell_count_err;
  logic                                   sym_delivered;
endinterface

package fd_chain_tb_pkg;
  import scv_pkg::*;

  // Signals are driven and sampled at the falling edge, away from the DUT flops
  class chain_env;
    virtual fd_chain_if vif;
    string              folder;
    int                 constel;
    int                 guard;
    int                 symbols;
    int                 start;
    int                 ready_pct;
    int                 flush_symbol;
    int                 run_lead;
    int                 int_offset;
    int                 sp_offset;
    int                 errors;
    int                 restart_symbol = -1;
    int                 hp_packets;
    int                 lp_packets;
    int                 drops;
    int                 cycle;

    function new(virtual fd_chain_if vif, string folder);
      this.vif    = vif;
      this.folder = folder;
      errors      = 0;
      hp_packets  = 0;
      lp_packets  = 0;
      drops       = 0;
      cycle       = 0;
    endfunction

    function void fail(string message);
      $display("tb_fd_chain: ERROR at cycle %0d: %s", cycle, message);
      errors++;
    endfunction

    function int open(string name, string how);
      int fd;
      fd = $fopen({folder, "/", name}, how);
      if (fd == 0) $fatal(1, "tb_fd_chain: cannot open %s/%s", folder, name);
      return fd;
    endfunction

    task automatic read_run();
      int    fd;
      string key;
      int    value;
      fd = open("run.txt", "r");
      while ($fscanf(
          fd, "%s %d", key, value
      ) == 2) begin
        case (key)
          "constel":      constel = value;
          "guard":        guard = value;
          "symbols":      symbols = value;
          "start":        start = value;
          "ready_pct":    ready_pct = value;
          "flush_symbol": flush_symbol = value;
          "run_lead":     run_lead = value;
          "int_offset":   int_offset = value;
          "sp_offset":    sp_offset = value;
          default:        ;
        endcase
      end
      $fclose(fd);
    endtask

    // Configuration at its register reset values, with the case's guard and constellation
    function scv_cfg_t case_cfg();
      scv_cfg_t cfg;
      cfg                = '0;
      cfg.mode           = MODE_2K;
      cfg.guard          = scv_guard_e'(guard);
      cfg.input_zif      = 1'b1;
      cfg.constel        = scv_const_e'(constel);
      cfg.alpha          = ALPHA_NONE;
      cfg.soft4          = 1'b1;
      cfg.blank_factor   = 4'd8;
      cfg.agc_target     = 8'h40;
      cfg.agc_shift      = 4'd6;
      cfg.data_cells_2k  = CARRIER_W'(SYM_PERM_2K);
      cfg.data_cells_8k  = CARRIER_W'(SYM_PERM_8K);
      cfg.fi_set         = 2'd3;
      cfg.noise_shift    = 4'd3;
      cfg.afc_kp         = 4'd4;
      cfg.afc_ki         = 4'd8;
      cfg.tim_kp         = 4'd4;
      cfg.tim_ki         = 4'd8;
      cfg.starve_timeout = 16'h0400;
      cfg.lock_symbols   = 4'd2;
      cfg.loss_symbols   = 4'd4;
      return cfg;
    endfunction

    task automatic reset();
      vif.cfg              = case_cfg();
      vif.rs_valid         = 1'b0;
      vif.rs_sample        = '0;
      vif.framer_cmd       = '0;
      vif.chest_flush      = 1'b0;
      vif.ps_tbl_req_valid = 1'b0;
      vif.ps_tbl_req       = '0;
      vif.di_tbl_req_valid = 1'b0;
      vif.di_tbl_req       = '0;
      vif.hp_ready         = 1'b0;
      vif.lp_ready         = 1'b0;
      vif.mon_ready        = 1'b1;
      wait ($time > 0 && vif.rst_n === 1'b1);
      repeat (4) @(negedge vif.clk);
    endtask

    // Table words straight into the owning unit's port
    task automatic load_tables();
      int fd;
      int count;
      int sel;
      int region;
      int index;
      int value;
      fd = open("tables.txt", "r");
      void'($fscanf(fd, "%d", count));
      for (int i = 0; i < count; i++) begin
        scv_tbl_req_t req;
        int           wait_cycles;
        void'($fscanf(fd, "%d %d %d %d", sel, region, index, value));
        req         = '0;
        req.write   = 1'b1;
        req.sel     = scv_tbl_sel_e'(sel);
        req.region  = scv_mode_e'(region);
        req.addr    = TBL_ADDR_W'(index);
        req.wdata   = TBL_DATA_W'(value);
        wait_cycles = 0;
        if (req.sel == TBL_CMAP || req.sel == TBL_CPLIST) begin
          vif.ps_tbl_req_valid = 1'b1;
          vif.ps_tbl_req       = req;
          #1;
          while (!vif.ps_tbl_req_ready) begin
            @(negedge vif.clk);
            #1;
            if (++wait_cycles > int'(TBL_WAIT_MAX)) fail("postsync table port kept ready low");
          end
          @(negedge vif.clk);
          vif.ps_tbl_req_valid = 1'b0;
        end else begin
          vif.di_tbl_req_valid = 1'b1;
          vif.di_tbl_req       = req;
          #1;
          while (!vif.di_tbl_req_ready) begin
            @(negedge vif.clk);
            #1;
            if (++wait_cycles > int'(TBL_WAIT_MAX)) fail("deint table port kept ready low");
          end
          @(negedge vif.clk);
          vif.di_tbl_req_valid = 1'b0;
        end
      end
      $fclose(fd);
    endtask

    // Resampler stand-in: one sample of both branches every CYCLES_PER_SAMPLE cycles
    task automatic drive_samples();
      int fd;
      int length;
      int value  [4];
      fd = open("samples.txt", "r");
      void'($fscanf(fd, "%d", length));
      for (int n = 0; n < length; n++) begin
        void'($fscanf(fd, "%d %d %d %d", value[0], value[1], value[2], value[3]));
        vif.rs_valid        = 1'b1;
        vif.rs_sample       = '0;
        vif.rs_sample.index = RSI_W'(n);
        for (int b = 0; b < NUM_BRANCHES; b++) begin
          vif.rs_sample.branch[b].value.re = SAMPLE_W'(value[2*b]);
          vif.rs_sample.branch[b].value.im = SAMPLE_W'(value[2*b+1]);
        end
        @(negedge vif.clk);
        vif.rs_valid = 1'b0;
        repeat (CYCLES_PER_SAMPLE - 1) @(negedge vif.clk);
      end
      $fclose(fd);
    endtask

    // Sequencer stand-in: framing from the first window on, restart flag on the first symbol only
    task automatic start_framer();
      vif.framer_cmd               = '0;
      vif.framer_cmd.run           = 1'b1;
      vif.framer_cmd.mode          = MODE_2K;
      vif.framer_cmd.guard         = scv_guard_e'(guard);
      vif.framer_cmd.start         = RSI_W'(start);
      vif.framer_cmd.int_offset    = INT_OFS_W'(int_offset);
      vif.framer_cmd.sp_offset     = 2'(sp_offset);
      vif.framer_cmd.flags.deliver = 1'b1;
      vif.framer_cmd.flags.restart = 1'b1;
      repeat (run_lead) @(negedge vif.clk);
    endtask

    task automatic clear_restart();
      do @(negedge vif.clk); while (!vif.boundary);
      repeat (2) @(negedge vif.clk);
      vif.framer_cmd.flags.restart = 1'b0;
    endtask

    // Resync stand-in: flush chest while the cells of one symbol are entering it.
    // The framer keeps running and postsync is not flushed, so the windows in
    // flight keep their pairs and TPS products.
    task automatic flush_chest();
      if (flush_symbol < 0) return;
      do begin
        @(negedge vif.clk);
        #1;
      end while (!(vif.ps_cell_taken && int'(vif.ps_cell_hdr.tag.count) == flush_symbol &&
                   int'(vif.ps_cell_hdr.carrier) == CARRIERS_2K / 2));
      vif.chest_flush = 1'b1;
      vif.framer_cmd.flags.restart = 1'b1;
      @(negedge vif.clk);
      vif.chest_flush = 1'b0;

      // As ctrl does after a flush, the next framed symbol starts a new fill.
      // Symbols framed before it are still in flight and never leave.
      do @(negedge vif.clk); while (!vif.boundary);
      repeat (2) @(negedge vif.clk);
      vif.framer_cmd.flags.restart = 1'b0;
      do begin
        @(negedge vif.clk);
        #1;
      end while (!(vif.ps_cell_taken && vif.ps_cell_hdr.first && vif.ps_cell_hdr.tag.flags.restart));
      restart_symbol = int'(vif.ps_cell_hdr.tag.count);
    endtask

    // FEC and monitor sinks, logging of the internal streams
    task automatic sinks();
      int fd_hp;
      int fd_lp;
      int fd_mon;
      int fd_eq;
      int fd_mer;
      int fd_tps;
      fd_hp  = open("hp.txt", "w");
      fd_lp  = open("lp.txt", "w");
      fd_mon = open("mon.txt", "w");
      fd_eq  = open("eq.txt", "w");
      fd_mer = open("mer.txt", "w");
      fd_tps = open("tps.txt", "w");
      forever begin
        @(negedge vif.clk);
        cycle++;
        vif.hp_ready = ($urandom_range(0, 99) < ready_pct);
        vif.lp_ready = ($urandom_range(0, 99) < ready_pct);
        #1;
        if (vif.hp_valid && vif.hp_ready) begin
          $fdisplay(fd_hp, "%0d %0d %0d %0d %0d", vif.hp_user[15:0], vif.hp_user[16], vif.hp_last,
                    vif.hp_data[3:0], vif.hp_data[7:4]);
          if (vif.hp_last) hp_packets++;
        end
        if (vif.lp_valid && vif.lp_ready) begin
          $fdisplay(fd_lp, "%0d %0d %0d %0d %0d", vif.lp_user[15:0], vif.lp_user[16], vif.lp_last,
                    vif.lp_data[3:0], vif.lp_data[7:4]);
          if (vif.lp_last) lp_packets++;
        end
        if (vif.mon_valid && vif.mon_ready) begin
          $fdisplay(fd_mon, "%0d %0d %0d %0d %0d %0d %0d %0d", vif.mon_user[15:0],
                    vif.mon_user[28:16], vif.mon_user[31:30], vif.mon_user[29], vif.mon_last,
                    vif.mon_data[11:0], vif.mon_data[23:12], vif.mon_data[31:24]);
        end
        if (vif.eq_cell_valid && vif.eq_cell_ready) begin
          $fdisplay(fd_eq, "%0d %0d %0d %0d %0d %0d %0d %0d", vif.eq_cell.hdr.tag.count,
                    vif.eq_cell.hdr.carrier, vif.eq_cell.hdr.kind, vif.eq_cell.hdr.first,
                    vif.eq_cell.hdr.last, $unsigned(vif.eq_cell.x.re), $unsigned(vif.eq_cell.x.im),
                    vif.eq_cell.csi);
        end
        if (vif.mer.valid) begin
          $fdisplay(fd_mer, "%0d %0d %0d %0d", vif.mer.count, vif.mer.mer_db, vif.mer.signal,
                    vif.mer.error);
        end
        if (vif.tps_cell.valid) begin
          $fdisplay(fd_tps, "%0d %0d %0d", vif.tps_cell.count, $unsigned(vif.tps_cell.value),
                    vif.tps_cell.last);
        end
        if (vif.outbuf_drop) drops++;
        if (vif.cell_count_err) fail("data-cell count error");
        if (vif.mon_drop) fail("monitor cell dropped with a ready sink");
        if (vif.overrun) fail("framer overrun");
        $fflush(fd_hp);
      end
    endtask
  endclass

endpackage

module tb_fd_chain;
  import scv_pkg::*;
  import fd_chain_tb_pkg::*;

  localparam int unsigned SETTLE_CYCLES = 3000;

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  scv_tb_harness #(
      .HALF_PERIOD     (5),
      .RESET_CYCLES    (6),
      .WATCHDOG_DEFAULT(4_000_000)
  ) u_harness (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  fd_chain_if vif (.clk(clk));

  assign vif.rst_n = rst_n;

  // Chain wiring as in the top level
  logic                                 move_valid;
  logic signed          [WIN_OFS_W-1:0] move_samples;
  scv_tag_t                             boundary_tag;
  logic                                 gap_drop;
  logic                 [         31:0] sym_cycles;
  logic                                 sym_cycles_valid;
  logic                                 sym_valid;
  logic                                 sym_ready;
  scv_sym_ready_t                       sym_info;
  logic                                 buf_req_valid;
  logic                                 buf_req_ready;
  scv_buf_req_t                         buf_req;
  logic                                 buf_rsp_valid;
  scv_buf_rsp_t                         buf_rsp;
  logic                                 sym_release;
  logic                                 cir_start_valid;
  logic                                 cir_start_ready;
  scv_cir_start_t                       cir_start;
  logic                                 aux_req_valid;
  logic                                 aux_req_ready;
  scv_aux_req_t                         aux_req;
  logic                                 aux_rsp_valid;
  scv_aux_rsp_t                         aux_rsp;
  logic                                 cir_done;
  logic                 [    EXP_W-1:0] cir_exponent;
  logic                                 ps_cell_valid;
  logic                                 ps_cell_ready;
  scv_cell_t                            ps_cell;
  scv_postsync_result_t                 postsync_result;
  logic                                 ps_tbl_rsp_valid;
  scv_tbl_rsp_t                         ps_tbl_rsp;
  logic                                 di_tbl_rsp_valid;
  scv_tbl_rsp_t                         di_tbl_rsp;
  logic                                 ch_cell_valid;
  logic                                 ch_cell_ready;
  scv_chcell_t                          ch_cell;
  scv_chest_result_t                    chest_result;
  logic                                 soft_valid;
  logic                                 soft_ready;
  scv_softcell_t                        soft_cell;
  logic                 [          1:0] fft_busy_modes;
  logic                 [          1:0] ps_busy_modes;
  logic                 [          1:0] ch_busy_modes;
  logic                 [          1:0] eq_busy_modes;
  logic                 [          1:0] dm_busy_modes;
  logic                 [          1:0] di_busy_modes;

  assign vif.ps_cell_taken = ps_cell_valid && ps_cell_ready;
  assign vif.ps_cell_hdr = ps_cell.hdr;

  // Loop outputs of the sequencer held at their ideal values
  assign move_valid = 1'b0;
  assign move_samples = '0;

  scv_fft #(
      .rsample_t(scv_rsample_t),
      .buf_req_t(scv_buf_req_t),
      .buf_rsp_t(scv_buf_rsp_t),
      .aux_req_t(scv_aux_req_t),
      .aux_rsp_t(scv_aux_rsp_t)
  ) u_fft (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (vif.cfg),
      .in_valid       (vif.rs_valid),
      .in_sample      (vif.rs_sample),
      .gap            (1'b0),
      .framer_cmd     (vif.framer_cmd),
      .move_valid     (move_valid),
      .move_samples   (move_samples),
      .boundary       (vif.boundary),
      .boundary_tag   (boundary_tag),
      .overrun        (vif.overrun),
      .gap_drop       (gap_drop),
      .sym_cycles     (sym_cycles),
      .sym_cycles_valid(sym_cycles_valid),
      .blank_valid    (),
      .blank_ready    (1'b1),
      .blank_rec      (),
      .sym_valid      (sym_valid),
      .sym_ready      (sym_ready),
      .sym_info       (sym_info),
      .buf_req_valid  (buf_req_valid),
      .buf_req_ready  (buf_req_ready),
      .buf_req        (buf_req),
      .buf_rsp_valid  (buf_rsp_valid),
      .buf_rsp        (buf_rsp),
      .sym_release    (sym_release),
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
      .busy_modes     (fft_busy_modes)
  );

  scv_postsync #(
      .buf_req_t(scv_buf_req_t),
      .buf_rsp_t(scv_buf_rsp_t),
      .cell_t   (scv_cell_t),
      .tbl_req_t(scv_tbl_req_t),
      .tbl_rsp_t(scv_tbl_rsp_t)
  ) u_postsync (
      .clk          (clk),
      .rst_n        (rst_n),
      .sym_valid    (sym_valid),
      .sym_ready    (sym_ready),
      .sym_info     (sym_info),
      .buf_req_valid(buf_req_valid),
      .buf_req_ready(buf_req_ready),
      .buf_req      (buf_req),
      .buf_rsp_valid(buf_rsp_valid),
      .buf_rsp      (buf_rsp),
      .sym_release  (sym_release),
      .timing_drift ('0),
      .int_search   (1'b0),
      .int_wide     (1'b0),
      .flush        (1'b0),
      .frame_count  ('0),
      .out_valid    (ps_cell_valid),
      .out_ready    (ps_cell_ready),
      .out_cell     (ps_cell),
      .result       (postsync_result),
      .tps_cell     (vif.tps_cell),
      .tbl_req_valid(vif.ps_tbl_req_valid),
      .tbl_req_ready(vif.ps_tbl_req_ready),
      .tbl_req      (vif.ps_tbl_req),
      .tbl_rsp_valid(ps_tbl_rsp_valid),
      .tbl_rsp      (ps_tbl_rsp),
      .busy_modes   (ps_busy_modes)
  );

  scv_chest #(
      .cell_t   (scv_cell_t),
      .chcell_t (scv_chcell_t),
      .aux_req_t(scv_aux_req_t),
      .aux_rsp_t(scv_aux_rsp_t)
  ) u_chest (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (vif.cfg),
      .in_valid       (ps_cell_valid),
      .in_ready       (ps_cell_ready),
      .in_cell        (ps_cell),
      .out_valid      (ch_cell_valid),
      .out_ready      (ch_cell_ready),
      .out_cell       (ch_cell),
      .flush          (vif.chest_flush),
      .frame_count    (boundary_tag.count),
      .plateau_lead   (RSI_W'(vif.framer_cmd.start)),
      .plateau_trail  (RSI_W'(vif.framer_cmd.start)),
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

  scv_eq #(
      .chcell_t(scv_chcell_t),
      .eqcell_t(scv_eqcell_t)
  ) u_eq (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg              (vif.cfg),
      .in_valid         (ch_cell_valid),
      .in_ready         (ch_cell_ready),
      .in_cell          (ch_cell),
      .out_valid        (vif.eq_cell_valid),
      .out_ready        (vif.eq_cell_ready),
      .out_cell         (vif.eq_cell),
      .m_axis_mon_tvalid(vif.mon_valid),
      .m_axis_mon_tready(vif.mon_ready),
      .m_axis_mon_tdata (vif.mon_data),
      .m_axis_mon_tuser (vif.mon_user),
      .m_axis_mon_tlast (vif.mon_last),
      .mon_drop         (vif.mon_drop),
      .busy_modes       (eq_busy_modes)
  );

  scv_demap #(
      .eqcell_t  (scv_eqcell_t),
      .softcell_t(scv_softcell_t)
  ) u_demap (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (vif.eq_cell_valid),
      .in_ready  (vif.eq_cell_ready),
      .in_cell   (vif.eq_cell),
      .out_valid (soft_valid),
      .out_ready (soft_ready),
      .out_cell  (soft_cell),
      .mer       (vif.mer),
      .busy_modes(dm_busy_modes)
  );

  scv_deint #(
      .softcell_t(scv_softcell_t),
      .tbl_req_t (scv_tbl_req_t),
      .tbl_rsp_t (scv_tbl_rsp_t)
  ) u_deint (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (soft_valid),
      .in_ready        (soft_ready),
      .in_cell         (soft_cell),
      .deliver_ok      ('1),  // no sequencer in this chain
      .m_axis_hp_tvalid(vif.hp_valid),
      .m_axis_hp_tready(vif.hp_ready),
      .m_axis_hp_tdata (vif.hp_data),
      .m_axis_hp_tuser (vif.hp_user),
      .m_axis_hp_tlast (vif.hp_last),
      .m_axis_lp_tvalid(vif.lp_valid),
      .m_axis_lp_tready(vif.lp_ready),
      .m_axis_lp_tdata (vif.lp_data),
      .m_axis_lp_tuser (vif.lp_user),
      .m_axis_lp_tlast (vif.lp_last),
      .tbl_req_valid   (vif.di_tbl_req_valid),
      .tbl_req_ready   (vif.di_tbl_req_ready),
      .tbl_req         (vif.di_tbl_req),
      .tbl_rsp_valid   (di_tbl_rsp_valid),
      .tbl_rsp         (di_tbl_rsp),
      .outbuf_drop     (vif.outbuf_drop),
      .cell_count_err  (vif.cell_count_err),
      .sym_delivered   (vif.sym_delivered),
      .busy_modes      (di_busy_modes)
  );

  // Chest output, kept for diagnosis
  int fd_chest;
  int fd_post;

  initial begin
    string folder;
    void'($value$plusargs("case=%s", folder));
    fd_chest = $fopen({folder, "/chest.txt"}, "w");
    fd_post  = $fopen({folder, "/post.txt"}, "w");
  end

  always @(negedge clk) begin
    #1;
    if (ch_cell_valid && ch_cell_ready) begin
      $fdisplay(fd_chest, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", ch_cell.hdr.tag.count,
                ch_cell.hdr.carrier, ch_cell.hdr.kind, $unsigned(ch_cell.y[0].re),
                $unsigned(ch_cell.y[0].im), $unsigned(ch_cell.y[1].re), $unsigned(ch_cell.y[1].im),
                $unsigned(ch_cell.h[0].re), $unsigned(ch_cell.h[0].im), $unsigned(ch_cell.h[1].re),
                $unsigned(ch_cell.h[1].im), ch_cell.hdr.grid);
    end
    if (ps_cell_valid && ps_cell_ready) begin
      $fdisplay(fd_post, "%0d %0d %0d %0d %0d %0d %0d", ps_cell.hdr.tag.count, ps_cell.hdr.carrier,
                ps_cell.hdr.kind, $unsigned(ps_cell.y[0].re), $unsigned(ps_cell.y[0].im),
                $unsigned(ps_cell.y[1].re), $unsigned(ps_cell.y[1].im));
    end
  end

  // Table protection relies on the busy bits covering every symbol in flight
  logic [1:0] busy_modes;

  assign busy_modes = fft_busy_modes | ps_busy_modes | ch_busy_modes | eq_busy_modes
                    | dm_busy_modes | di_busy_modes;

  a_busy :
  assert property (@(posedge clk) disable iff (!vif.rst_n)
    (sym_valid || ps_cell_valid || ch_cell_valid || vif.eq_cell_valid || soft_valid || vif.hp_valid)
    |-> busy_modes[MODE_2K]);

  // FEC backpressure never reaches the drain
  a_no_stall_upstream :
  assert property (@(posedge clk) disable iff (!vif.rst_n)
    ps_cell_valid |-> ##[0:64] ps_cell_ready);

  initial begin
    chain_env env;
    string    folder;
    int       quiet;
    int       expected;

    if (!$value$plusargs("case=%s", folder)) $fatal(1, "tb_fd_chain: missing +case");
    env = new(vif, folder);
    env.read_run();
    env.reset();
    fork
      env.sinks();
    join_none
    env.load_tables();

    env.start_framer();
    fork
      env.clear_restart();
      env.flush_chest();
      env.drive_samples();
    join

    // Chest holds the last three symbols, so every earlier one must leave,
    // except those held or in flight at a flush. A missing symbol ends the
    // run at the harness watchdog.
    expected = env.symbols - 3;
    if (env.flush_symbol >= 0) begin
      expected = env.flush_symbol - 2 + env.symbols - 3 - env.restart_symbol;
    end
    quiet = 0;
    while (quiet < int'(SETTLE_CYCLES) || (env.ready_pct == 100 && env.hp_packets < expected)) begin
      @(negedge clk);
      quiet = (vif.hp_valid || vif.eq_cell_valid) ? 0 : quiet + 1;
    end
    vif.framer_cmd.run = 1'b0;
    $display("tb_fd_chain: %0d symbols delivered, %0d dropped at the output buffer, %0d cycles",
             env.hp_packets, env.drops, env.cycle);
    begin
      int fd;
      fd = env.open("sim.txt", "w");
      $fdisplay(fd, "delivered %0d", env.hp_packets);
      $fdisplay(fd, "drops %0d", env.drops);
      $fdisplay(fd, "errors %0d", env.errors);
      $fdisplay(fd, "cycles %0d", env.cycle);
      $fdisplay(fd, "restart_symbol %0d", env.restart_symbol);
      $fclose(fd);
    end
    if (env.errors != 0) $display("tb_fd_chain: FAIL");
    else $display("tb_fd_chain: DONE");
    $finish;
  end

endmodule
