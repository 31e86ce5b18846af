// Proof harness: every cell of every symbol leaves eq once, in order, with its symbol tag
module scv_eq_order_fv
  import scv_pkg::*;
#(
    parameter  bit          RESTART_ANY = 1'b1,
    parameter  int unsigned SYM_W       = 5,
    localparam int unsigned IDX_W       = $clog2(CARRIERS_8K + 1)
) (
    input logic                         clk,
    input logic                         rst_n,
    input scv_cfg_t                     cfg,
    input logic                         in_valid,
    input scv_cell_t                    in_cell,
    input logic                         flush,
    input logic         [SYM_CNT_W-1:0] frame_count,
    input logic                         out_ready,
    input logic                         mon_ready,
    input logic         [    RSI_W-1:0] plateau_lead,
    input logic         [    RSI_W-1:0] plateau_trail,
    input logic                         cir_start_ready,
    input logic                         aux_req_ready,
    input logic                         aux_rsp_valid,
    input scv_aux_rsp_t                 aux_rsp,
    input logic                         cir_done,
    input logic         [    EXP_W-1:0] cir_exponent,
    input logic         [    SYM_W-1:0] watch_symbol,
    input logic         [    IDX_W-1:0] watch_index,
    input scv_tag_t                     watch_tag,
    input scv_tag_t                     next_tag
);

  localparam int unsigned GRID_MAX = (CARRIERS_8K + 2) / 3;

  // Chest and eq back to back
  logic                                    in_ready;
  logic                                    link_valid;
  logic                                    link_ready;
  scv_chcell_t                             link_cell;
  logic                                    out_valid;
  scv_eqcell_t                             out_cell;
  logic                                    cir_start_valid;
  scv_cir_start_t                          cir_start;
  logic                                    aux_req_valid;
  scv_aux_req_t                            aux_req;
  scv_chest_result_t                       result;
  logic              [                1:0] chest_busy;
  logic                                    mon_valid;
  logic              [     AXIS_MON_W-1:0] mon_data;
  logic              [AXIS_MON_USER_W-1:0] mon_user;
  logic                                    mon_last;
  logic                                    mon_drop;
  logic              [                1:0] eq_busy;

  scv_chest #(
      .cell_t   (scv_cell_t),
      .chcell_t (scv_chcell_t),
      .aux_req_t(scv_aux_req_t),
      .aux_rsp_t(scv_aux_rsp_t)
  ) u_chest (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .in_valid       (in_valid),
      .in_ready       (in_ready),
      .in_cell        (in_cell),
      .out_valid      (link_valid),
      .out_ready      (link_ready),
      .out_cell       (link_cell),
      .flush          (flush),
      .frame_count    (frame_count),
      .plateau_lead   (plateau_lead),
      .plateau_trail  (plateau_trail),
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
      .result         (result),
      .busy_modes     (chest_busy)
  );

  scv_eq #(
      .chcell_t(scv_chcell_t),
      .eqcell_t(scv_eqcell_t)
  ) u_eq (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (link_valid),
      .in_ready         (link_ready),
      .in_cell          (link_cell),
      .out_valid        (out_valid),
      .out_ready        (out_ready),
      .out_cell         (out_cell),
      .m_axis_mon_tvalid(mon_valid),
      .m_axis_mon_tready(mon_ready),
      .m_axis_mon_tdata (mon_data),
      .m_axis_mon_tuser (mon_user),
      .m_axis_mon_tlast (mon_last),
      .mon_drop         (mon_drop),
      .busy_modes       (eq_busy),
      .cfg              (scv_cfg_t'(0))
  );

  // Start in reset, watch choices fixed for the whole trace
  logic                 started_q = 1'b0;
  logic     [SYM_W-1:0] watch_symbol_q;
  logic     [IDX_W-1:0] watch_index_q;
  scv_tag_t             watch_tag_q;
  scv_tag_t             next_tag_q;

  always_ff @(posedge clk) begin
    started_q      <= 1'b1;
    watch_symbol_q <= watch_symbol;
    watch_index_q  <= watch_index;
    watch_tag_q    <= watch_tag;
    next_tag_q     <= next_tag;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (watch_symbol == watch_symbol_q);
      assume (watch_index == watch_index_q);
      assume (watch_tag == watch_tag_q);
      assume (next_tag == next_tag_q);
    end
    assume (!(&watch_symbol));
    assume (watch_tag != next_tag);
  end

  // Helper counters
  logic                      in_fire;
  logic                      out_fire;
  logic          [SYM_W-1:0] symbols_in;
  logic                      watch_out_now;
  logic                      next_out_now;
  logic          [IDX_W-1:0] watch_in;
  logic          [IDX_W-1:0] watch_out;
  logic                      watch_closed;
  logic                      watch_flushed;
  logic                      watch_recorded;
  scv_cell_hdr_t             watch_hdr;
  scv_cell_hdr_t             watch_hdrs     [CARRIERS_8K];
  logic                      next_seen;

  assign in_fire  = rst_n && in_valid && in_ready;
  assign out_fire = rst_n && out_valid && out_ready;

  // A symbol that starts a new pilot-store fill discards every symbol chest still holds
  logic discard;

  assign discard = flush || (in_fire && in_cell.hdr.first && in_cell.hdr.tag.flags.restart
                             && in_cell.hdr.tag != watch_tag);

  scv_eq_order_watch #(
      .SYM_W(SYM_W)
  ) u_watch (
      .clk           (clk),
      .rst_n         (rst_n),
      .watch_index   (watch_index),
      .watch_tag     (watch_tag),
      .next_tag      (next_tag),
      .in_fire       (in_fire),
      .in_hdr        (in_cell.hdr),
      .flush         (discard),
      .out_fire      (out_fire),
      .out_hdr       (out_cell.hdr),
      .symbols_in    (symbols_in),
      .watch_out_now (watch_out_now),
      .next_out_now  (next_out_now),
      .watch_in      (watch_in),
      .watch_out     (watch_out),
      .watch_closed  (watch_closed),
      .watch_flushed (watch_flushed),
      .watch_recorded(watch_recorded),
      .watch_hdr     (watch_hdr),
      .watch_hdrs    (watch_hdrs),
      .next_seen     (next_seen)
  );

  // Input stream: whole symbols of rising carriers, one tag per symbol
  logic                      open_q;
  logic      [CARRIER_W-1:0] carrier_q;
  scv_tag_t                  tag_q;
  logic      [          3:0] grid_q;
  logic                      held_q;
  scv_cell_t                 held_cell_q;
  logic                      fresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q    <= 1'b0;
      carrier_q <= '0;
      tag_q     <= '0;
      grid_q    <= '0;
    end else if (in_fire) begin
      open_q    <= !in_cell.hdr.last;
      carrier_q <= in_cell.hdr.carrier;
      tag_q     <= in_cell.hdr.tag;
      grid_q    <= in_cell.hdr.last ? '0 : grid_q + 4'(in_cell.hdr.grid);
    end
  end

  // Nothing held since reset or the last flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b1;
    end else if (flush) begin
      fresh_q <= 1'b1;
    end else if (in_fire && in_cell.hdr.first) begin
      fresh_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    held_q      <= rst_n && in_valid && !in_ready;
    held_cell_q <= in_cell;
  end

  always_comb begin
    if (held_q && rst_n) begin
      assume (in_valid && in_cell == held_cell_q);
    end
    if (in_valid) begin
      assume (in_cell.hdr.first == !open_q);
      // Chest takes the carriers of a symbol consecutively from 0
      assume (in_cell.hdr.carrier == (open_q ? carrier_q + 1'b1 : '0));
      assume (32'(in_cell.hdr.carrier) < CARRIERS_8K);
      assume (32'(in_cell.hdr.kind) < 32'(CELL_NULL));
      assume (32'(grid_q) + 32'(in_cell.hdr.grid) <= GRID_MAX);
      if (32'(in_cell.hdr.carrier) == CARRIERS_8K - 1) begin
        assume (in_cell.hdr.last);
      end
      if (open_q) begin
        assume (in_cell.hdr.carrier > carrier_q);
        assume (in_cell.hdr.tag == tag_q);
      end else begin
        if (!RESTART_ANY && in_cell.hdr.tag.flags.restart) begin
          assume (fresh_q);
        end
        assume ((in_cell.hdr.tag == watch_tag) == (symbols_in == watch_symbol));
        assume ((in_cell.hdr.tag == next_tag) == (symbols_in == watch_symbol + 1'b1));
      end
    end
  end

  // Properties at the eq output
  logic watch_complete;
  logic watch_hit;

  assign watch_complete = watch_closed && (watch_out == watch_in);
  assign watch_hit      = watch_out_now && (watch_out == watch_index);

  // Chest sets the last-data flag itself, so it is left out of the comparison
  scv_cell_hdr_t out_seen;
  scv_cell_hdr_t watch_seen;

  always_comb begin
    out_seen             = out_cell.hdr;
    out_seen.last_data   = 1'b0;
    watch_seen           = watch_hdr;
    watch_seen.last_data = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      // no cell out that did not go in, so no duplicate
      assert (!watch_out_now || watch_out < watch_in);
      // the n-th cell out is the n-th cell in, header and tag included
      assert (!watch_hit || (watch_recorded && out_seen == watch_seen));
      // the next symbol starts only after the whole watched one, unless flushed
      assert (!next_out_now || watch_complete || watch_flushed);
      // nothing of the watched symbol after the next one has begun
      assert (!watch_out_now || !next_seen);
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (watch_hit);
      cover (watch_out_now && out_cell.hdr.last && !watch_flushed);
    end
  end

endmodule
