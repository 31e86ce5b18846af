// Delivery verdicts, one per symbol count modulo NUM_VERDICTS
//
// A window clears its verdict when it is framed, and the judgement of its
// postsync result sets it a cycle later. Until a symbol of the fill has passed
// while locked, a symbol must also bring its own slope and combined CPE inside
// the entry bounds, and the first window of a fill never passes. A symbol whose
// pair straddles a preload has no residual of its own. It fails that test
// after the first preload and is judged on the next pair, one result later,
// after the second, which only finishes the first. Chest
// interpolates a symbol's pilots from LOOK_AHEAD symbols on either side, so a
// failed pilot test also withdraws the verdicts before it and refuses the ones
// after it, also when the test fails a result later at the start of a fill.
// The deinterleaver reads a verdict with the first cell of a symbol and again
// with its last, and only that second read is final.
module scv_ctrl_deliver
  import scv_pkg::*;
#(
    parameter int unsigned LOOK_AHEAD  = 3,
    // Entry bounds in 2^-16 turn, exclusive
    parameter int unsigned ENTRY_SLOPE = 1024,
    parameter int unsigned ENTRY_CPE   = 1024
) (
    input logic clk,
    // rst_n also feeds the assertions' disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic                 clear,
    input logic                 restart,
    input logic [SYM_CNT_W-1:0] restart_count,
    input logic                 frame,
    input logic [VERDICT_W-1:0] frame_index,

    input logic                        judge,
    input logic        [SYM_CNT_W-1:0] judge_count,
    input logic                        judge_good,
    input logic                        judge_prior_bad,
    input logic                        judge_jumped,
    input logic                        judge_slope_valid,
    input logic signed [  PHASE_W-1:0] judge_slope,
    input logic signed [  PHASE_W-1:0] judge_cpe,
    input logic                        judge_straddle,
    input logic                        judge_again,

    input logic                 veto,
    input logic [VERDICT_W-1:0] veto_index,
    input logic                 locked,

    // Last cell of a symbol with the deliver flag entering the deinterleaver
    input logic                 read,
    input logic [SYM_CNT_W-1:0] read_count,

    output logic                    delivered,
    output logic [NUM_VERDICTS-1:0] deliver_ok
);

  localparam int unsigned SPAN_W = $clog2(LOOK_AHEAD + 1);
  localparam int unsigned JUDGE_W = PHASE_W + 1;

  logic [NUM_VERDICTS-1:0] verdict_q;
  logic [NUM_VERDICTS-1:0] veto_q;
  logic                    entered_q;
  logic [      SPAN_W-1:0] after_bad_q;
  logic [   SYM_CNT_W-1:0] fill_count_q;
  logic                    fill_valid_q;

  // Judgement, registered once
  logic                    pending_q;
  logic [   SYM_CNT_W-1:0] pending_count_q;
  logic                    pending_pilots_q;
  logic                    pending_prior_bad_q;
  logic                    pending_jumped_q;
  logic                    pending_entry_q;
  logic                    pending_first_q;
  logic                    pending_straddle_q;
  logic                    pending_again_q;

  // Symbol waiting for the residuals of the pair after it
  logic                    deferred_q;
  logic [   SYM_CNT_W-1:0] deferred_count_q;
  logic                    deferred_clean_q;


  logic [     JUDGE_W-1:0] slope_abs;
  logic [     JUDGE_W-1:0] cpe_abs;
  logic                    entry_ok;

  assign slope_abs = judge_slope[PHASE_W-1] ? JUDGE_W'(-JUDGE_W'(judge_slope))
                                            : JUDGE_W'(judge_slope);
  assign cpe_abs = judge_cpe[PHASE_W-1] ? JUDGE_W'(-JUDGE_W'(judge_cpe)) : JUDGE_W'(judge_cpe);
  assign entry_ok = judge_slope_valid && slope_abs < JUDGE_W'(ENTRY_SLOPE)
                  && cpe_abs < JUDGE_W'(ENTRY_CPE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q           <= 1'b0;
      pending_count_q     <= '0;
      pending_pilots_q    <= 1'b0;
      pending_prior_bad_q <= 1'b0;
      pending_jumped_q    <= 1'b0;
      pending_entry_q     <= 1'b0;
      pending_first_q     <= 1'b0;
      pending_straddle_q  <= 1'b0;
      pending_again_q     <= 1'b0;
    end else begin
      pending_q           <= judge && !clear;
      pending_count_q     <= judge_count;
      pending_pilots_q    <= judge_good;
      pending_prior_bad_q <= judge_prior_bad;
      pending_jumped_q    <= judge_jumped;
      pending_entry_q     <= entry_ok;
      pending_first_q     <= fill_valid_q && judge_count == fill_count_q;
      pending_straddle_q  <= judge_straddle;
      pending_again_q     <= judge_again;
    end
  end

  // Verdict of the pending symbol
  logic                 write;
  logic                 clean;
  logic                 good;
  logic                 bad;
  logic                 defer;
  logic                 resolve;
  logic [VERDICT_W-1:0] write_index;

  assign write = pending_q;
  assign clean = pending_pilots_q && !pending_prior_bad_q && !pending_jumped_q && !pending_first_q
               && after_bad_q == '0;
  assign good = clean && (entered_q || (pending_entry_q && !pending_straddle_q));
  assign bad = !pending_pilots_q;
  assign defer = write && !entered_q && pending_straddle_q && pending_again_q;
  assign resolve = write && deferred_q && deferred_clean_q && pending_entry_q
                && !pending_straddle_q && !pending_prior_bad_q
                && pending_count_q == deferred_count_q + 1'b1;
  assign write_index = pending_count_q[VERDICT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q        <= '0;
      veto_q           <= '0;
      entered_q        <= 1'b0;
      after_bad_q      <= '0;
      fill_count_q     <= '0;
      fill_valid_q     <= 1'b0;
      deferred_q       <= 1'b0;
      deferred_count_q <= '0;
      deferred_clean_q <= 1'b0;
    end else begin
      // Map
      if (frame) begin
        verdict_q[frame_index] <= 1'b0;
        veto_q[frame_index]    <= 1'b0;
      end
      if (veto) begin
        veto_q[veto_index] <= 1'b1;
      end

      // A symbol straddling the second preload passes with the pair after it
      if (write) begin
        deferred_q <= 1'b0;
      end
      if (defer) begin
        deferred_q       <= 1'b1;
        deferred_count_q <= pending_count_q;
        deferred_clean_q <= clean;
      end
      if (resolve) begin
        verdict_q[deferred_count_q[VERDICT_W-1:0]] <= 1'b1;
      end

      // A failed pilot test closes the span around it
      if (write && pending_prior_bad_q) begin
        for (int i = 1; i <= LOOK_AHEAD + 1; i++) begin
          verdict_q[write_index-VERDICT_W'(i)] <= 1'b0;
        end
      end
      if (write && bad) begin
        after_bad_q <= SPAN_W'(LOOK_AHEAD);
        for (int i = 1; i <= LOOK_AHEAD; i++) begin
          verdict_q[write_index-VERDICT_W'(i)] <= 1'b0;
        end
      end else if (write && pending_prior_bad_q) begin
        after_bad_q <= SPAN_W'(LOOK_AHEAD - 1);
      end else if (write && after_bad_q != '0) begin
        after_bad_q <= after_bad_q - 1'b1;
      end
      if (write) begin
        verdict_q[write_index] <= good;
      end

      // The entry bounds end with the first symbol passed while locked. A
      // symbol that fails after the fact has not passed.
      if (write && pending_prior_bad_q) begin
        entered_q <= 1'b0;
      end
      if (((write && good) || resolve) && locked) begin
        entered_q <= 1'b1;
      end

      if (restart) begin
        verdict_q    <= '0;
        entered_q    <= 1'b0;
        after_bad_q  <= '0;
        fill_count_q <= restart_count;
        fill_valid_q <= 1'b1;
        deferred_q   <= 1'b0;
      end
      if (clear) begin
        verdict_q    <= '0;
        entered_q    <= 1'b0;
        after_bad_q  <= '0;
        fill_valid_q <= 1'b0;
        deferred_q   <= 1'b0;
      end
    end
  end

  assign deliver_ok = locked ? (verdict_q & ~veto_q) : '0;
  assign delivered  = read && deliver_ok[read_count[VERDICT_W-1:0]];

`ifndef SYNTHESIS
  // Judgements in count order, for the read-order check
  logic [SYM_CNT_W-1:0] judged_count_q;
  logic                 judged_valid_q;
  logic [SYM_CNT_W-1:0] read_lead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judged_count_q <= '0;
      judged_valid_q <= 1'b0;
    end else begin
      if (write) begin
        judged_count_q <= pending_count_q;
        judged_valid_q <= 1'b1;
      end
      if (clear || restart) begin
        judged_valid_q <= 1'b0;
      end
    end
  end

  // Verdicts written a cycle earlier
  logic [VERDICT_W-1:0] written_index_q;
  logic [VERDICT_W-1:0] prior_index_q;
  logic                 prior_closed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_index_q <= '0;
      prior_index_q   <= '0;
      prior_closed_q  <= 1'b0;
    end else begin
      written_index_q <= write_index;
      prior_index_q   <= write_index - 1'b1;
      prior_closed_q  <= write && pending_prior_bad_q && !clear && !restart;
    end
  end

  assign read_lead = judged_count_q - read_count;

  // Assertions
  a_read_after_judgement :
  assert property (@(posedge clk) disable iff (!rst_n)
    delivered |-> judged_valid_q && read_lead >= SYM_CNT_W'(LOOK_AHEAD)
                  && read_lead < SYM_CNT_W'(NUM_VERDICTS / 2));

  a_first_fill_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    delivered |-> !(fill_valid_q && read_count == fill_count_q));

  a_frame_not_judge :
  assert property (@(posedge clk) disable iff (!rst_n)
    frame && write |-> frame_index != write_index);

  a_prior_bad_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    prior_closed_q |-> !verdict_q[written_index_q] && !verdict_q[prior_index_q]
                       && after_bad_q != '0);

  a_cleared_closed :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> verdict_q == '0);
`endif

endmodule
