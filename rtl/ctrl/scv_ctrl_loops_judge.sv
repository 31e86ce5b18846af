// Settled judgement of the loops after an acquisition
//
// Settling needs two results in a row with a small CPE while the timing is
// settled, which it is once a slope was small or a rate shot was taken,
// because a shot removes the measured error in one step. The timing part is
// decided a cycle after the result, when a shot request for that result has
// arrived. Settled then holds until a restart (a clear, the integer shift, the
// tuner handover, or a pilot history restarted between the two rate shots).
module scv_ctrl_loops_judge
  import scv_pkg::*;
(
    input logic clk,
    // rst_n also feeds the assertions' disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic restart,
    input logic shot,
    // Only the CPE, the slope and their valid bits are read
    /* verilator lint_off UNUSEDSIGNAL */
    input scv_postsync_result_t result,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic settled
);

  // Limits in CPE and slope LSB (2^-16 turn)
  localparam int SETTLE_CPE = 1024;
  localparam int SETTLE_SLOPE = 2048;
  localparam int unsigned SETTLE_RESULTS = 2;
  localparam int unsigned JUDGE_W = PHASE_W + 2;

  logic                      judge_q;
  logic                      cpe_ok_q;
  logic                      slope_ok_q;
  logic                      timing_ok_q;
  logic                      timing_ok;
  logic        [        1:0] settle_count_q;
  logic signed [JUDGE_W-1:0] cpe_mean;
  logic        [JUDGE_W-1:0] cpe_abs;
  logic        [JUDGE_W-1:0] slope_abs;

  assign cpe_mean = (JUDGE_W'(signed'(result.cpe[0])) + JUDGE_W'(signed'(result.cpe[NUM_BRANCHES-1])))
                  >>> 1;
  assign cpe_abs = (cpe_mean < 0) ? JUDGE_W'(-cpe_mean) : JUDGE_W'(cpe_mean);
  assign slope_abs = (result.slope < 0) ? JUDGE_W'(-JUDGE_W'(result.slope))
                                        : JUDGE_W'(JUDGE_W'(result.slope));
  assign timing_ok = timing_ok_q || slope_ok_q || shot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judge_q        <= 1'b0;
      cpe_ok_q       <= 1'b0;
      slope_ok_q     <= 1'b0;
      timing_ok_q    <= 1'b0;
      settle_count_q <= '0;
    end else begin
      judge_q    <= result.valid;
      cpe_ok_q   <= result.slope_valid && cpe_abs < JUDGE_W'(SETTLE_CPE);
      slope_ok_q <= result.slope_valid && slope_abs < JUDGE_W'(SETTLE_SLOPE);
      if (judge_q && !settled) begin
        timing_ok_q    <= timing_ok;
        settle_count_q <= (cpe_ok_q && timing_ok) ? settle_count_q + 1'b1 : '0;
      end
      if (restart) begin
        timing_ok_q    <= 1'b0;
        settle_count_q <= '0;
      end
    end
  end

  assign settled = (32'(settle_count_q) >= SETTLE_RESULTS);

`ifndef SYNTHESIS
  // Assertions
  a_settled_holds :
  assert property (@(posedge clk) disable iff (!rst_n) settled && !restart |=> settled);

  a_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(settle_count_q) <= SETTLE_RESULTS);
`endif

endmodule
