// Delivery verdicts, one per symbol count modulo NUM_VERDICTS
//
// A window clears its verdict when it is framed, and its judgement sets the
// verdict once the loops have taken that symbol's errors. The deinterleaver
// reads the verdict of a symbol about four periods after its judgement, so a
// symbol leaves only if it was judged good with the loops settled and the
// receiver is locked by then. Chest interpolates the pilots of a symbol from
// LOOK_AHEAD symbols on either side, so a bad symbol also withdraws the
// verdicts of the symbols before it and refuses the ones after it. A symbol
// whose mean CPE jumped refuses only itself, because postsync keeps its pilots
// out of the store. The window placement vetoes symbols whose window it finds
// outside the span free of intersymbol interference.
module scv_ctrl_deliver
  import scv_pkg::*;
#(
    // Cycles from a judgement until the loops' settled flag covers that symbol
    parameter int unsigned SETTLE_WAIT = 16,
    parameter int unsigned LOOK_AHEAD  = 3
) (
    input logic clk,
    // rst_n also feeds the assertions' disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic                 clear,
    input logic                 frame,
    input logic [VERDICT_W-1:0] frame_index,
    input logic                 judge,
    input logic [SYM_CNT_W-1:0] judge_count,
    input logic                 judge_good,
    input logic                 judge_jumped,
    input logic                 settled,
    input logic                 veto,
    input logic [VERDICT_W-1:0] veto_index,
    input logic                 locked,

    output logic                    first,
    output logic [   SYM_CNT_W-1:0] first_count,
    output logic [NUM_VERDICTS-1:0] deliver_ok
);

  localparam int unsigned WAIT_W = $clog2(SETTLE_WAIT + 1);
  localparam int unsigned SPAN_W = $clog2(LOOK_AHEAD + 1);

  logic [NUM_VERDICTS-1:0] verdict_q;
  logic [NUM_VERDICTS-1:0] veto_q;
  logic                    pending_q;
  logic [      WAIT_W-1:0] wait_q;
  logic [   SYM_CNT_W-1:0] pending_count_q;
  logic                    pending_good_q;
  logic                    pending_jumped_q;
  logic                    any_good_q;
  logic                    released_q;
  logic [      SPAN_W-1:0] after_bad_q;

  logic                    write;
  logic                    good;
  logic                    bad;
  logic [   VERDICT_W-1:0] write_index;

  assign write = pending_q && wait_q == '0;
  assign good = pending_good_q && !pending_jumped_q && settled && after_bad_q == '0;
  assign bad = !pending_good_q;
  assign write_index = pending_count_q[VERDICT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q        <= '0;
      veto_q           <= '0;
      pending_q        <= 1'b0;
      wait_q           <= '0;
      pending_count_q  <= '0;
      pending_good_q   <= 1'b0;
      pending_jumped_q <= 1'b0;
      any_good_q       <= 1'b0;
      first_count      <= '0;
      released_q       <= 1'b0;
      after_bad_q      <= '0;
    end else begin
      // Judgement waits for the loops
      if (pending_q && wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
      end
      if (write) begin
        pending_q <= 1'b0;
      end
      if (judge) begin
        pending_q        <= 1'b1;
        wait_q           <= WAIT_W'(SETTLE_WAIT);
        pending_count_q  <= judge_count;
        pending_good_q   <= judge_good;
        pending_jumped_q <= judge_jumped;
      end

      // Map
      if (frame) begin
        verdict_q[frame_index] <= 1'b0;
        veto_q[frame_index]    <= 1'b0;
      end
      if (veto) begin
        veto_q[veto_index] <= 1'b1;
      end
      if (write && bad) begin
        after_bad_q <= SPAN_W'(LOOK_AHEAD);
        for (int i = 1; i <= LOOK_AHEAD; i++) begin
          verdict_q[write_index-VERDICT_W'(i)] <= 1'b0;
        end
      end else if (write && after_bad_q != '0) begin
        after_bad_q <= after_bad_q - 1'b1;
      end
      if (write) begin
        verdict_q[write_index] <= good;
        if (good && !any_good_q) begin
          any_good_q  <= 1'b1;
          first_count <= pending_count_q;
        end
      end
      if (any_good_q && locked) begin
        released_q <= 1'b1;
      end

      if (clear) begin
        verdict_q   <= '0;
        pending_q   <= 1'b0;
        any_good_q  <= 1'b0;
        released_q  <= 1'b0;
        after_bad_q <= '0;
      end
    end
  end

  assign first = any_good_q && locked && !released_q && !clear;
  assign deliver_ok = locked ? (verdict_q & ~veto_q) : '0;

`ifndef SYNTHESIS
  // Assertions
  a_judge_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) judge |-> !pending_q || write);

  a_frame_not_judge :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame && write |-> frame_index != write_index);

  a_cleared_closed :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> verdict_q == '0);
`endif

endmodule
