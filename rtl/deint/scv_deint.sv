// Symbol and bit deinterleaver with the two-slot output buffer
//
// Symbols to be delivered are written into one half of the symbol
// deinterleaver, an even symbol in cell order and an odd one through H(q), and
// read out as soon as they are complete. A symbol is admitted only if the older
// output slot is free when its first cell arrives, and is otherwise dropped
// whole, with the drop flag passed on to the next delivered symbol. The
// permutation RAM is shared in a fixed four-cycle pattern, with cycles 0 and 2
// for the write side, cycle 1 for the read side, and cycle 3 for firmware or,
// when firmware is idle, for the read side.
module scv_deint
  import scv_pkg::*;
#(
    parameter type softcell_t = scv_softcell_t,
    parameter type tbl_req_t  = scv_tbl_req_t,
    parameter type tbl_rsp_t  = scv_tbl_rsp_t
) (
    input  logic                             clk,
    // The reset also disables the concurrent assertions, which Verilator sees
    // as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                             in_valid,
    output logic                             in_ready,
    input  softcell_t                        in_cell,
    input  logic      [    NUM_VERDICTS-1:0] deliver_ok,
    output logic                             m_axis_hp_tvalid,
    input  logic                             m_axis_hp_tready,
    output logic      [     AXIS_SOFT_W-1:0] m_axis_hp_tdata,
    output logic      [AXIS_SOFT_USER_W-1:0] m_axis_hp_tuser,
    output logic                             m_axis_hp_tlast,
    output logic                             m_axis_lp_tvalid,
    input  logic                             m_axis_lp_tready,
    output logic      [     AXIS_SOFT_W-1:0] m_axis_lp_tdata,
    output logic      [AXIS_SOFT_USER_W-1:0] m_axis_lp_tuser,
    output logic                             m_axis_lp_tlast,
    input  logic                             tbl_req_valid,
    output logic                             tbl_req_ready,
    input  tbl_req_t                         tbl_req,
    output logic                             tbl_rsp_valid,
    output tbl_rsp_t                         tbl_rsp,
    output logic                             outbuf_drop,
    output logic                             cell_count_err,
    output logic                             sym_delivered,
    output logic      [                 1:0] busy_modes
);

  localparam int unsigned MAX_CELLS = (SYM_PERM_8K > SYM_PERM_2K) ? SYM_PERM_8K : SYM_PERM_2K;
  localparam int unsigned CELL_ADDR_W = $clog2(MAX_CELLS);
  localparam int unsigned PERM_DEPTH = SYM_PERM_2K + SYM_PERM_8K;
  localparam int unsigned PERM_ADDR_W = $clog2(PERM_DEPTH);
  localparam int unsigned WORD_W = BITS_PER_CELL * SOFT_W;
  localparam int unsigned POS_W = BIT_PERM_W;
  localparam int unsigned HALVES = 2;

  function automatic logic [PERM_ADDR_W-1:0] region_base(input scv_mode_e mode);
    return (mode == MODE_8K) ? PERM_ADDR_W'(SYM_PERM_2K) : '0;
  endfunction

  function automatic logic [CARRIER_W:0] region_size(input scv_mode_e mode);
    return (mode == MODE_8K) ? (CARRIER_W + 1)'(SYM_PERM_8K) : (CARRIER_W + 1)'(SYM_PERM_2K);
  endfunction

  // Access pattern of the permutation RAM
  logic [1:0] phase;
  logic       running;
  logic       write_turn;
  logic       firmware_turn;
  logic       read_turn;
  logic       perm_request;

  assign perm_request  = tbl_req_valid && (tbl_req.sel == TBL_SYMPERM);
  assign write_turn    = !phase[0];
  assign firmware_turn = (phase == 2'd3) && perm_request;
  assign read_turn     = (phase == 2'd1) || ((phase == 2'd3) && !perm_request);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase   <= '0;
      running <= 1'b0;
    end else begin
      phase   <= phase + 1'b1;
      running <= 1'b1;
    end
  end

  // Input symbol state
  logic                        open;
  logic                        admitted;
  logic                        bad;
  logic      [  CARRIER_W-1:0] received;
  logic      [  CARRIER_W-1:0] expected;
  logic                        odd;
  scv_mode_e                   open_mode;
  logic      [  VERDICT_W-1:0] open_verdict;
  logic                        open_drop;
  logic                        drop_pending;

  // Halves of the symbol deinterleaver
  logic      [     HALVES-1:0] half_busy;
  logic      [     HALVES-1:0] half_full;
  logic                        write_half;
  logic                        read_half;
  logic      [  CARRIER_W-1:0] half_cells   [HALVES];
  logic      [     HALVES-1:0] half_odd;
  logic      [     HALVES-1:0] half_slot;
  logic      [PERM_ADDR_W-1:0] half_base    [HALVES];

  // Output buffer handshake
  logic                        alloc_slot;
  logic                        alloc_free;
  logic                        reserve;
  logic                        commit;
  logic                        cancel;

  // Admission of a new symbol
  logic                        in_fire;
  logic                        starts;
  logic                        deliver;
  logic                        take_slot;
  logic                        hierarchical;
  logic                        truncated;
  logic                        reuse;
  logic                        ends;
  logic                        complete;
  logic      [  CARRIER_W-1:0] position;
  logic                        in_sequence;
  logic                        writes;
  logic                        accepting;
  scv_mode_e                   cell_mode;
  logic      [    CARRIER_W:0] cell_limit;
  logic                        miscount;
  logic                        withdraw;
  logic                        slot_drop;

  assign starts = in_cell.first;
  // A symbol refused by the verdict map is treated like one not to be delivered
  assign deliver = in_cell.tag.flags.deliver && deliver_ok[in_cell.tag.count[VERDICT_W-1:0]];
  // A first cell while an admitted symbol is still open cuts that symbol
  // short. It is cancelled, and the new symbol reuses its slot and half.
  assign reuse = open && admitted;
  assign take_slot = starts && deliver && (alloc_free || reuse);
  assign in_ready = running && write_turn;
  assign in_fire = in_valid && in_ready;
  assign hierarchical = (in_cell.tag.cfg.alpha != ALPHA_NONE)
      && (in_cell.tag.cfg.constel != CONST_QPSK);
  assign position = starts ? '0 : received;
  assign in_sequence = (in_cell.index == position);
  assign truncated = in_fire && starts && reuse;
  assign accepting = starts ? take_slot : (open && admitted);
  assign cell_mode = starts ? in_cell.tag.cfg.mode : open_mode;
  assign cell_limit = region_size(cell_mode);
  assign ends = in_fire && in_cell.last && accepting;
  assign writes = in_fire && accepting && ((CARRIER_W + 1)'(position) < cell_limit);

  // The symbol is complete when every cell arrived in order and the count
  // matches the configured count, which must fit the permutation region
  always_comb begin
    logic [CARRIER_W:0] cells;
    logic               clean;
    cells = starts ? (CARRIER_W + 1)'(in_cell.tag.cfg.data_cells) : (CARRIER_W + 1)'(expected);
    clean = (starts ? 1'b1 : !bad) && in_sequence;
    complete = clean && ((CARRIER_W + 1)'(position) + 1'b1 == cells) && (cells <= cell_limit);
  end

  // The verdict is read again with the last cell, because ctrl may judge a
  // symbol only while it enters. A complete symbol refused there is withdrawn
  // like one never admitted, with no count error and no drop flag of its own.
  assign withdraw = ends && complete && !starts && !deliver_ok[open_verdict];
  assign miscount = truncated || (ends && !complete);
  assign reserve = in_fire && take_slot;
  assign commit = ends && complete && !withdraw;
  assign cancel = miscount || withdraw;
  assign slot_drop = drop_pending || in_cell.tag.flags.overrun || in_cell.tag.flags.gap || miscount;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open           <= 1'b0;
      admitted       <= 1'b0;
      bad            <= 1'b0;
      received       <= '0;
      expected       <= '0;
      odd            <= 1'b0;
      open_mode      <= MODE_2K;
      open_verdict   <= '0;
      open_drop      <= 1'b0;
      drop_pending   <= 1'b0;
      outbuf_drop    <= 1'b0;
      cell_count_err <= 1'b0;
    end else begin
      outbuf_drop    <= 1'b0;
      cell_count_err <= miscount;
      // A withdrawn symbol hands on the drop flag it took at admission
      if (miscount || (withdraw && open_drop)) begin
        drop_pending <= 1'b1;
      end
      if (in_fire) begin
        if (starts) begin
          open         <= !in_cell.last;
          admitted     <= take_slot;
          bad          <= !in_sequence;
          received     <= CARRIER_W'(1);
          expected     <= in_cell.tag.cfg.data_cells;
          odd          <= in_cell.tag.cfg.odd;
          open_mode    <= in_cell.tag.cfg.mode;
          open_verdict <= in_cell.tag.count[VERDICT_W-1:0];
          open_drop    <= slot_drop;
          if (in_cell.tag.flags.overrun || in_cell.tag.flags.gap) begin
            drop_pending <= 1'b1;
          end
          if (take_slot) begin
            drop_pending <= 1'b0;
          end else if (deliver) begin
            outbuf_drop  <= 1'b1;
            drop_pending <= 1'b1;
          end
        end else if (open) begin
          open     <= !in_cell.last;
          received <= received + 1'b1;
          if (!in_sequence) begin
            bad <= 1'b1;
          end
        end
      end
    end
  end

  // Write pipeline
  // The permutation read of an odd symbol takes two cycles, so every write is
  // delayed by two.
  logic                   perm_write_req;
  logic [PERM_ADDR_W-1:0] perm_write_addr;
  logic                   wpipe_write     [1:2];
  logic                   wpipe_commit    [1:2];
  logic                   wpipe_odd       [1:2];
  logic                   wpipe_half      [1:2];
  logic [CELL_ADDR_W-1:0] wpipe_addr      [1:2];
  logic [     WORD_W-1:0] wpipe_word      [1:2];
  logic                   cell_odd;

  assign cell_odd = starts ? in_cell.tag.cfg.odd : odd;
  assign perm_write_req = writes && cell_odd;
  assign perm_write_addr = region_base(cell_mode) + PERM_ADDR_W'(position);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wpipe_write[1]  <= 1'b0;
      wpipe_write[2]  <= 1'b0;
      wpipe_commit[1] <= 1'b0;
      wpipe_commit[2] <= 1'b0;
    end else begin
      wpipe_write[1]  <= writes;
      wpipe_write[2]  <= wpipe_write[1];
      wpipe_commit[1] <= commit;
      wpipe_commit[2] <= wpipe_commit[1];
    end
  end

  always_ff @(posedge clk) begin
    wpipe_odd[1]  <= cell_odd;
    wpipe_half[1] <= write_half;
    wpipe_addr[1] <= CELL_ADDR_W'(position);
    wpipe_word[1] <= in_cell.soft_bits;
    wpipe_odd[2]  <= wpipe_odd[1];
    wpipe_half[2] <= wpipe_half[1];
    wpipe_addr[2] <= wpipe_addr[1];
    wpipe_word[2] <= wpipe_word[1];
  end

  // Permutation RAM and firmware access
  logic                   perm_en;
  logic                   perm_we;
  logic [PERM_ADDR_W-1:0] perm_addr;
  logic [CELL_ADDR_W-1:0] perm_wdata;
  logic [CELL_ADDR_W-1:0] perm_rdata;
  logic                   read_perm_req;
  logic [PERM_ADDR_W-1:0] read_perm_addr;
  logic                   firmware_access;
  logic                   firmware_in_range;
  logic [PERM_ADDR_W-1:0] firmware_addr;

  assign firmware_in_range = (32'(tbl_req.addr) < 32'(region_size(tbl_req.region)));
  assign firmware_addr     = region_base(tbl_req.region) + PERM_ADDR_W'(tbl_req.addr);
  assign firmware_access   = firmware_turn && firmware_in_range;

  always_comb begin
    perm_en    = 1'b0;
    perm_we    = 1'b0;
    perm_addr  = perm_write_addr;
    perm_wdata = tbl_req.wdata[CELL_ADDR_W-1:0];
    if (write_turn) begin
      perm_en = perm_write_req;
    end else if (firmware_turn) begin
      perm_en   = firmware_access;
      perm_we   = tbl_req.write;
      perm_addr = firmware_addr;
    end else if (read_turn) begin
      perm_en   = read_perm_req;
      perm_addr = read_perm_addr;
    end
  end

  scv_ram_sp #(
      .DEPTH(PERM_DEPTH),
      .WIDTH(CELL_ADDR_W)
  ) u_perm_ram (
      .clk  (clk),
      .en   (perm_en),
      .we   (perm_we),
      .addr (perm_addr),
      .wdata(perm_wdata),
      .rdata(perm_rdata)
  );

  // Bit permutations
  logic                                bit_write;
  logic                                bit_read;
  logic [   TBL_DATA_W-1:0]            bit_rdata;
  logic [        POS_W-1:0]            lookup_cell;
  logic [BITS_PER_CELL-1:0][POS_W-1:0] lookup_pos;

  assign bit_write = tbl_req_valid && (tbl_req.sel == TBL_BITPERM) && tbl_req.write;
  assign bit_read  = tbl_req_valid && (tbl_req.sel == TBL_BITPERM) && !tbl_req.write;

  scv_deint_bitperm u_bitperm (
      .clk        (clk),
      .write      (bit_write),
      .read       (bit_read),
      .addr       (tbl_req.addr),
      .wdata      (tbl_req.wdata),
      .rdata      (bit_rdata),
      .lookup_cell(lookup_cell),
      .lookup_pos (lookup_pos)
  );

  // Firmware handshake and read responses, two cycles after acceptance
  logic rsp_pending[1:2];
  logic rsp_perm   [1:2];
  logic rsp_bits   [1:2];
  logic rsp_zero   [1:2];

  assign tbl_req_ready = running && (perm_request ? firmware_turn : 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_pending[1] <= 1'b0;
      rsp_pending[2] <= 1'b0;
    end else begin
      rsp_pending[1] <= tbl_req_valid && tbl_req_ready && !tbl_req.write;
      rsp_pending[2] <= rsp_pending[1];
    end
  end

  always_ff @(posedge clk) begin
    rsp_perm[1] <= perm_request;
    rsp_bits[1] <= (tbl_req.sel == TBL_BITPERM);
    rsp_zero[1] <= perm_request && !firmware_in_range;
    rsp_perm[2] <= rsp_perm[1];
    rsp_bits[2] <= rsp_bits[1];
    rsp_zero[2] <= rsp_zero[1];
  end

  logic [TBL_DATA_W-1:0] bit_rdata_2;

  always_ff @(posedge clk) begin
    bit_rdata_2 <= bit_rdata;
  end

  always_comb begin
    tbl_rsp       = '0;
    tbl_rsp_valid = rsp_pending[2];
    if (rsp_perm[2] && !rsp_zero[2]) begin
      tbl_rsp.rdata = TBL_DATA_W'(perm_rdata);
    end else if (rsp_bits[2]) begin
      tbl_rsp.rdata = bit_rdata_2;
    end
  end

  // Half states
  // A half is taken at admission, full once written and free once read.
  logic                   read_start;
  logic                   read_busy;
  logic                   read_done;
  logic                   read_done_half;
  logic                   read_done_slot;
  logic                   read_half_req;
  logic                   read_half_sel;
  logic [CELL_ADDR_W-1:0] read_half_addr;
  logic                   slot_we;
  logic                   slot_sel;
  logic [CELL_ADDR_W-1:0] slot_addr;
  logic [     WORD_W-1:0] slot_wdata;

  assign read_start = half_full[read_half] && !read_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_busy  <= '0;
      half_full  <= '0;
      write_half <= 1'b0;
      read_half  <= 1'b0;
    end else begin
      if (reserve) begin
        half_busy[write_half] <= 1'b1;
      end
      if (cancel && !reserve) begin
        half_busy[write_half] <= 1'b0;
      end
      if (commit) begin
        write_half <= !write_half;
      end
      if (wpipe_commit[2]) begin
        half_full[wpipe_half[2]] <= 1'b1;
      end
      if (read_start) begin
        half_full[read_half] <= 1'b0;
        read_half            <= !read_half;
      end
      if (read_done) begin
        half_busy[read_done_half] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reserve) begin
      half_cells[write_half] <= in_cell.tag.cfg.data_cells;
      half_odd[write_half]   <= in_cell.tag.cfg.odd;
      half_slot[write_half]  <= alloc_slot;
      half_base[write_half]  <= region_base(in_cell.tag.cfg.mode);
    end
  end

  // Half memories, each owned by the write side or the read side
  logic [HALVES-1:0][WORD_W-1:0] half_rdata;

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    logic                   en;
    logic                   we;
    logic [CELL_ADDR_W-1:0] addr;

    always_comb begin
      en   = 1'b0;
      we   = 1'b0;
      addr = read_half_addr;
      if (wpipe_write[2] && wpipe_half[2] == 1'(h)) begin
        en   = 1'b1;
        we   = 1'b1;
        addr = wpipe_odd[2] ? perm_rdata : wpipe_addr[2];
      end else if (read_half_req && read_half_sel == 1'(h)) begin
        en = 1'b1;
      end
    end

    scv_ram_sp #(
        .DEPTH(MAX_CELLS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wpipe_word[2]),
        .rdata(half_rdata[h])
    );
  end

  // Read side
  scv_deint_read #(
      .CELL_ADDR_W(CELL_ADDR_W),
      .PERM_ADDR_W(PERM_ADDR_W)
  ) u_read (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (read_start),
      .start_half (read_half),
      .start_slot (half_slot[read_half]),
      .start_cells(half_cells[read_half]),
      .start_odd  (half_odd[read_half]),
      .start_base (half_base[read_half]),
      .busy       (read_busy),
      .done       (read_done),
      .done_half  (read_done_half),
      .done_slot  (read_done_slot),
      .perm_slot  (read_turn),
      .perm_req   (read_perm_req),
      .perm_addr  (read_perm_addr),
      .perm_rdata (perm_rdata),
      .half_req   (read_half_req),
      .half_sel   (read_half_sel),
      .half_addr  (read_half_addr),
      .half_rdata (half_rdata[read_half_sel]),
      .lookup_cell(lookup_cell),
      .lookup_pos (lookup_pos),
      .slot_we    (slot_we),
      .slot_sel   (slot_sel),
      .slot_addr  (slot_addr),
      .slot_wdata (slot_wdata)
  );

  // Output buffer and ports
  logic [1:0] slot_busy_modes;

  scv_deint_outbuf #(
      .CELL_ADDR_W(CELL_ADDR_W)
  ) u_outbuf (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_slot(alloc_slot),
      .alloc_free(alloc_free),
      .reserve(reserve),
      .reserve_cells(in_cell.tag.cfg.data_cells),
      .reserve_constel(in_cell.tag.cfg.constel),
      .reserve_hier(hierarchical),
      .reserve_mode(in_cell.tag.cfg.mode),
      .reserve_count(in_cell.tag.count),
      .reserve_drop(slot_drop),
      .commit(commit),
      .cancel(cancel),
      .filled(read_done),
      .filled_slot(read_done_slot),
      .wr_en(slot_we),
      .wr_slot(slot_sel),
      .wr_addr(slot_addr),
      .wr_data(slot_wdata),
      .m_axis_hp_tvalid(m_axis_hp_tvalid),
      .m_axis_hp_tready(m_axis_hp_tready),
      .m_axis_hp_tdata(m_axis_hp_tdata),
      .m_axis_hp_tuser(m_axis_hp_tuser),
      .m_axis_hp_tlast(m_axis_hp_tlast),
      .m_axis_lp_tvalid(m_axis_lp_tvalid),
      .m_axis_lp_tready(m_axis_lp_tready),
      .m_axis_lp_tdata(m_axis_lp_tdata),
      .m_axis_lp_tuser(m_axis_lp_tuser),
      .m_axis_lp_tlast(m_axis_lp_tlast),
      .delivered(sym_delivered),
      .busy_modes(slot_busy_modes)
  );

  // Symbols held per mode, in the input and in the slots
  always_comb begin
    busy_modes = slot_busy_modes;
    if (open) begin
      busy_modes[open_mode] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Firmware wait bound
  logic [3:0] table_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_wait <= '0;
    end else if (tbl_req_valid && !tbl_req_ready) begin
      table_wait <= table_wait + 1'b1;
    end else begin
      table_wait <= '0;
    end
  end

  // Assertions
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_ready |=> in_valid && $stable(
      in_cell
  ));

  a_table_wait :
  assert property (@(posedge clk) disable iff (!rst_n) table_wait < 4'(TBL_WAIT_MAX));

  a_write_half_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    wpipe_write[2] |-> !(read_half_req && read_half_sel == wpipe_half[2]));

  // The input never waits for a half. A symbol keeps its slot at least as
  // long as its half and both are taken in the same order, so the older half
  // is free whenever the older slot is.
  a_reserve_half_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    reserve && !cancel |-> !half_busy[write_half]);

  a_full_after_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (half_full & ~half_busy) == '0);
`endif

endmodule
