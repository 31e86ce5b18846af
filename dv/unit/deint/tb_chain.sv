// Equalizer, demapper and deinterleaver joined as in the top level
module tb_chain;
  import scv_pkg::*;

  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned SYMBOL_PERIOD = 15000;

  logic                                   clk;
  logic                                   rst_n;
  logic                                   in_valid;
  logic                                   in_ready;
  scv_chcell_t                            in_cell;
  logic                                   eq_valid;
  logic                                   eq_ready;
  scv_eqcell_t                            eq_cell;
  logic                                   soft_valid;
  logic                                   soft_ready;
  scv_softcell_t                          soft_cell;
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
  logic                                   tbl_req_valid;
  logic                                   tbl_req_ready;
  scv_tbl_req_t                           tbl_req;
  logic                                   tbl_rsp_valid;
  scv_tbl_rsp_t                           tbl_rsp;
  logic                                   mon_valid;
  logic            [      AXIS_MON_W-1:0] mon_data;
  logic            [ AXIS_MON_USER_W-1:0] mon_user;
  logic                                   mon_last;
  scv_mer_result_t                        mer;
  logic                                   outbuf_drop;
  logic                                   cell_count_err;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Reset value of the noise averaging
  scv_cfg_t chain_cfg;

  always_comb begin
    chain_cfg             = '0;
    chain_cfg.noise_shift = 4'd3;
  end

  scv_eq u_eq (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (in_valid),
      .in_ready         (in_ready),
      .in_cell          (in_cell),
      .out_valid        (eq_valid),
      .out_ready        (eq_ready),
      .out_cell         (eq_cell),
      .m_axis_mon_tvalid(mon_valid),
      .m_axis_mon_tready(1'b1),
      .m_axis_mon_tdata (mon_data),
      .m_axis_mon_tuser (mon_user),
      .m_axis_mon_tlast (mon_last),
      .mon_drop         (),
      .busy_modes       (),
      .cfg              (chain_cfg)
  );

  scv_demap u_demap (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (eq_valid),
      .in_ready  (eq_ready),
      .in_cell   (eq_cell),
      .out_valid (soft_valid),
      .out_ready (soft_ready),
      .out_cell  (soft_cell),
      .mer       (mer),
      .busy_modes()
  );

  scv_deint u_deint (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (soft_valid),
      .in_ready        (soft_ready),
      .in_cell         (soft_cell),
      .deliver_ok      ('1),
      .m_axis_hp_tvalid(hp_valid),
      .m_axis_hp_tready(hp_ready),
      .m_axis_hp_tdata (hp_data),
      .m_axis_hp_tuser (hp_user),
      .m_axis_hp_tlast (hp_last),
      .m_axis_lp_tvalid(lp_valid),
      .m_axis_lp_tready(lp_ready),
      .m_axis_lp_tdata (lp_data),
      .m_axis_lp_tuser (lp_user),
      .m_axis_lp_tlast (lp_last),
      .tbl_req_valid   (tbl_req_valid),
      .tbl_req_ready   (tbl_req_ready),
      .tbl_req         (tbl_req),
      .tbl_rsp_valid   (tbl_rsp_valid),
      .tbl_rsp         (tbl_rsp),
      .outbuf_drop     (outbuf_drop),
      .cell_count_err  (cell_count_err),
      .sym_delivered   (),
      .busy_modes      ()
  );

  // Nothing may be lost or miscounted on this path
  a_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !outbuf_drop && !cell_count_err);

  task automatic table_write(scv_tbl_sel_e sel, scv_mode_e region, int addr, int data);
    tbl_req_valid  = 1'b1;
    tbl_req        = '0;
    tbl_req.write  = 1'b1;
    tbl_req.sel    = sel;
    tbl_req.region = region;
    tbl_req.addr   = TBL_ADDR_W'(addr);
    tbl_req.wdata  = TBL_DATA_W'(data);
    #0.1;
    while (!tbl_req_ready) begin
      @(negedge clk);
      #0.1;
    end
    @(negedge clk);
    tbl_req_valid = 1'b0;
  endtask

  // FEC sinks, ready at random
  int fd_hp;
  int fd_lp;
  int packets;

  initial begin
    hp_ready = 1'b0;
    lp_ready = 1'b0;
    packets  = 0;
    forever begin
      @(negedge clk);
      hp_ready = ($urandom_range(0, 9) < 7);
      lp_ready = ($urandom_range(0, 9) < 7);
      if (hp_valid && hp_ready) begin
        $fdisplay(fd_hp, "%0d %0d %0d", hp_data, hp_user, hp_last);
        if (hp_last) packets++;
      end
      if (lp_valid && lp_ready) $fdisplay(fd_lp, "%0d %0d %0d", lp_data, lp_user, lp_last);
    end
  end

  initial begin
    string prefix;
    int    fd;
    int    n;
    int    value;
    int    v       [19];
    int    symbols;
    int    cycles;
    int    start;

    if (!$value$plusargs("prefix=%s", prefix)) $fatal(1, "missing +prefix");
    fd_hp = $fopen({prefix, "chain_hp.txt"}, "w");
    fd_lp = $fopen({prefix, "chain_lp.txt"}, "w");
    in_valid = 1'b0;
    in_cell = '0;
    tbl_req_valid = 1'b0;
    tbl_req = '0;
    // Give the reset an edge, because the flops start from random values
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Tables
    fd = $fopen({prefix, "chain_tables.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open the tables");
    for (int m = 0; m < 2; m++) begin
      for (int i = 0; i < ((m == 0) ? SYM_PERM_2K : SYM_PERM_8K); i++) begin
        void'($fscanf(fd, "%d", value));
        table_write(TBL_SYMPERM, scv_mode_e'(m), i, value);
      end
    end
    for (int i = 0; i < BITS_PER_CELL * BIT_PERM_LEN; i++) begin
      void'($fscanf(fd, "%d", value));
      table_write(TBL_BITPERM, MODE_2K, i, value);
    end
    $fclose(fd);

    // Cells, one symbol per period
    fd = $fopen({prefix, "chain_cells.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open the cells");
    void'($fscanf(fd, "%d", n));
    symbols = 0;
    start   = 0;
    cycles  = 0;
    for (int i = 0; i < n; i++) begin
      for (int k = 0; k < 19; k++) void'($fscanf(fd, "%d", v[k]));
      if (v[3] != 0) begin
        while (cycles - start < int'(SYMBOL_PERIOD) && symbols > 0) begin
          @(negedge clk);
          cycles++;
        end
        start = cycles;
        symbols++;
      end
      in_cell = '0;
      in_cell.hdr.tag.count = SYM_CNT_W'(v[0]);
      in_cell.hdr.carrier = CARRIER_W'(v[1]);
      in_cell.hdr.kind = scv_cell_type_e'(v[2]);
      in_cell.hdr.first = v[3][0];
      in_cell.hdr.last = v[4][0];
      in_cell.hdr.last_data = v[18][0];
      in_cell.hdr.tag.cfg.constel = scv_const_e'(v[5]);
      in_cell.hdr.tag.cfg.alpha = scv_alpha_e'(v[6]);
      in_cell.hdr.tag.cfg.soft4 = v[7][0];
      in_cell.hdr.tag.cfg.odd = v[8][0];
      in_cell.hdr.tag.cfg.data_cells = CARRIER_W'(v[9]);
      in_cell.hdr.tag.cfg.mode = MODE_2K;
      in_cell.hdr.tag.flags.deliver = 1'b1;
      for (int b = 0; b < 2; b++) begin
        in_cell.y[b].re = CELL_W'(v[10+2*b]);
        in_cell.y[b].im = CELL_W'(v[11+2*b]);
        in_cell.h[b].re = CHAN_W'(v[14+2*b]);
        in_cell.h[b].im = CHAN_W'(v[15+2*b]);
      end
      in_valid = 1'b1;
      #0.1;
      while (!in_ready) begin
        @(negedge clk);
        cycles++;
        #0.1;
      end
      @(negedge clk);
      cycles++;
      in_valid = 1'b0;
      repeat (3) begin
        @(negedge clk);
        cycles++;
      end
    end
    $fclose(fd);

    cycles = 0;
    while (packets < symbols) begin
      @(negedge clk);
      cycles++;
      if (cycles > WATCHDOG) $fatal(1, "watchdog: %0d of %0d symbols delivered", packets, symbols);
    end
    // The LP port may still be sending the last hierarchical symbol
    cycles = 0;
    while (cycles < 300) begin
      @(negedge clk);
      cycles = (hp_valid || lp_valid) ? 0 : cycles + 1;
    end
    $fclose(fd_hp);
    $fclose(fd_lp);
    $display("tb_chain: %0d symbols delivered", packets);
    $finish;
  end

endmodule
