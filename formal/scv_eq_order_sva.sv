// The eq order properties as concurrent assertions, for simulation
module scv_eq_order_sva
  import scv_pkg::*;
#(
    parameter  int unsigned SYM_W = 5,
    localparam int unsigned IDX_W = $clog2(CARRIERS_8K + 1),
    localparam int unsigned POS_W = $clog2(CARRIERS_8K)
) (
    input logic          clk,
    input logic          rst_n,
    input scv_tag_t      watch_tag,
    input scv_tag_t      next_tag,
    input logic          in_fire,
    input scv_cell_hdr_t in_hdr,
    input logic          flush,
    input logic          out_fire,
    input scv_cell_hdr_t out_hdr,

    output logic watch_complete,
    output logic watch_flushed
);

  logic          [SYM_W-1:0] symbols_in;
  logic                      watch_out_now;
  logic                      next_out_now;
  logic          [IDX_W-1:0] watch_in;
  logic          [IDX_W-1:0] watch_out;
  logic                      watch_closed;
  logic                      watch_recorded;
  scv_cell_hdr_t             watch_hdr;
  scv_cell_hdr_t             watch_hdrs     [CARRIERS_8K];
  logic                      next_seen;

  scv_eq_order_watch #(
      .SYM_W(SYM_W)
  ) u_watch (
      .clk           (clk),
      .rst_n         (rst_n),
      .watch_index   ('0),
      .watch_tag     (watch_tag),
      .next_tag      (next_tag),
      .in_fire       (in_fire),
      .in_hdr        (in_hdr),
      .flush         (flush),
      .out_fire      (out_fire),
      .out_hdr       (out_hdr),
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

  assign watch_complete = watch_closed && (watch_out == watch_in);

  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) watch_out_now |-> watch_out < watch_in);

  // Every position at once, where the proof takes one free position. Chest
  // sets the last-data flag itself, so it is left out of the comparison.
  scv_cell_hdr_t out_seen;
  scv_cell_hdr_t in_seen;

  always_comb begin
    out_seen           = out_hdr;
    out_seen.last_data = 1'b0;
    in_seen            = watch_hdrs[watch_out[POS_W-1:0]];
    in_seen.last_data  = 1'b0;
  end

  a_cell_in_place :
  assert property (@(posedge clk) disable iff (!rst_n)
    watch_out_now |-> (32'(watch_out) < CARRIERS_8K && out_seen == in_seen));

  a_next_after_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
    next_out_now |-> (watch_complete || watch_flushed));

  a_none_after_next :
  assert property (@(posedge clk) disable iff (!rst_n) watch_out_now |-> !next_seen);

endmodule
