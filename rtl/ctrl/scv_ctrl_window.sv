// FFT window placement towards the chest target
//
// Chest reports an absolute window target in the frame set at acquisition. We
// keep the sum of the moves already committed to the framer and step towards
// the target by at most MOVE_STEP_MAX samples, then let MOVE_HOLD results pass
// so that the CIR has seen the move before the next one.
module scv_ctrl_window
  import scv_pkg::*;
(
    input logic clk,
    // rst_n also feeds the assertions' disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic clear,
    input logic active,
    // The spread and interpolator fields go to scv_regs
    /* verilator lint_off UNUSEDSIGNAL */
    input scv_chest_result_t chest_result,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic move_valid,
    output logic signed [WIN_OFS_W-1:0] move_samples
);

  localparam int unsigned MOVE_HOLD = 4;
  localparam int MOVE_STEP_MAX = 16;
  localparam int unsigned ERROR_W = WIN_OFS_W + 1;

  logic        [          2:0] hold_q;
  logic signed [WIN_OFS_W-1:0] total_q;
  logic                        target_valid_q;
  logic signed [  ERROR_W-1:0] error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q         <= '0;
      total_q        <= '0;
      target_valid_q <= 1'b0;
      error_q        <= '0;
      move_valid     <= 1'b0;
      move_samples   <= '0;
    end else begin
      // Distance to the target
      target_valid_q <= chest_result.valid && active;
      error_q        <= ERROR_W'(chest_result.target) - ERROR_W'(total_q);
      move_valid     <= 1'b0;

      // One bounded step, then hold
      if (clear) begin
        hold_q  <= '0;
        total_q <= '0;
      end else if (target_valid_q) begin
        if (hold_q != '0) begin
          hold_q <= hold_q - 1'b1;
        end else if (error_q != '0) begin
          move_valid <= 1'b1;
          hold_q     <= 3'(MOVE_HOLD);
          if (error_q > ERROR_W'(MOVE_STEP_MAX)) begin
            move_samples <= WIN_OFS_W'(MOVE_STEP_MAX);
            total_q      <= total_q + WIN_OFS_W'(MOVE_STEP_MAX);
          end else if (error_q < -ERROR_W'(MOVE_STEP_MAX)) begin
            move_samples <= -WIN_OFS_W'(MOVE_STEP_MAX);
            total_q      <= total_q - WIN_OFS_W'(MOVE_STEP_MAX);
          end else begin
            move_samples <= WIN_OFS_W'(error_q);
            total_q      <= total_q + WIN_OFS_W'(error_q);
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_move_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) move_valid |=> !move_valid);

  a_move_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    move_valid |-> move_samples <= WIN_OFS_W'(MOVE_STEP_MAX)
                   && move_samples >= -WIN_OFS_W'(MOVE_STEP_MAX) && move_samples != '0);
`endif

endmodule
