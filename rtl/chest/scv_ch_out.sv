// Output FIFO of estimated cells. The tag is the same for every cell of a
// symbol, so it waits in a short queue of its own, entered with the first cell
// and left with the last.
module scv_ch_out
  import scv_pkg::*;
#(
    parameter  type         chcell_t = scv_chcell_t,
    parameter  int unsigned DEPTH    = 8,
    // Four tags cover the shortest symbols of the small build
    parameter  int unsigned TAGS     = 4,
    localparam int unsigned COUNT_W  = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic                  push,
    input  chcell_t               push_cell,
    output logic    [COUNT_W-1:0] count,

    output logic    out_valid,
    input  logic    out_ready,
    output chcell_t out_cell
);

  logic                          empty;
  logic                          full;
  logic                          pop;
  chcell_t                       untagged;
  chcell_t                       head;
  scv_tag_t                      tag_head;
  logic                          tag_empty;
  logic                          tag_full;
  // Room is checked with the full flag, so the count has no load
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [$clog2(TAGS+1)-1:0] tag_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    untagged         = push_cell;
    untagged.hdr.tag = '0;
  end

  scv_fifo #(
      .data_t(chcell_t),
      .DEPTH (DEPTH)
  ) u_cells (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (push),
      .push_data(untagged),
      .pop      (pop),
      .head     (head),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  scv_fifo #(
      .data_t(scv_tag_t),
      .DEPTH (TAGS)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (push && push_cell.hdr.first),
      .push_data(push_cell.hdr.tag),
      .pop      (pop && head.hdr.last),
      .head     (tag_head),
      .empty    (tag_empty),
      .full     (tag_full),
      .count    (tag_count)
  );

  always_comb begin
    out_cell         = head;
    out_cell.hdr.tag = tag_head;
  end

  assign out_valid = !empty;
  assign pop       = out_valid && out_ready;

`ifndef SYNTHESIS
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (out_valid && !out_ready) |=> (out_valid && $stable(
      out_cell
  )));

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);

  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) (push && push_cell.hdr.first) |-> !tag_full);

  a_tag_present :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !tag_empty);
`endif

endmodule
