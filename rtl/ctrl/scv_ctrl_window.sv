// FFT window placement towards the chest target
//
// Chest reports an absolute window target in the frame set at acquisition, and
// we keep the sum of every move requested from the framer, so a move is never
// asked for twice. We also count the chest results still due from windows
// framed before the latest move took effect. Far from the target we step by
// up to MOVE_STEP_MAX on every result. Within one step we wait until a CIR has
// measured the latest move, because the profile restarts after each move and
// its first readings are noisy.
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
    input logic window,
    input logic window_drop,
    // The spread and interpolator fields go to scv_regs
    /* verilator lint_off UNUSEDSIGNAL */
    input scv_chest_result_t chest_result,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic move_valid,
    output logic signed [WIN_OFS_W-1:0] move_samples
);

  localparam int MOVE_STEP_MAX = 16;
  localparam int unsigned ERROR_W = WIN_OFS_W + 1;
  localparam int unsigned FLIGHT_W = 3;

  logic signed [WIN_OFS_W-1:0] total_q;
  logic                        target_valid_q;
  logic signed [  ERROR_W-1:0] error_q;
  logic        [ FLIGHT_W-1:0] in_flight_q;
  logic        [ FLIGHT_W-1:0] unmeasured_q;
  logic                        commit_due_q;
  logic                        result;
  logic                        far;
  logic                        measured;

  assign result   = chest_result.valid;
  assign far      = (error_q > ERROR_W'(MOVE_STEP_MAX)) || (error_q < -ERROR_W'(MOVE_STEP_MAX));
  assign measured = !commit_due_q && (unmeasured_q == '0);

  // Windows framed and not yet measured by a CIR
  logic [FLIGHT_W-1:0] in_flight_next;
  logic [FLIGHT_W-1:0] unmeasured_next;

  always_comb begin
    in_flight_next = in_flight_q;
    if (window && !(result || window_drop)) begin
      in_flight_next = (&in_flight_q) ? in_flight_q : in_flight_q + 1'b1;
    end else if (!window && (result || window_drop)) begin
      in_flight_next = (in_flight_q == '0) ? in_flight_q : in_flight_q - 1'b1;
    end

    // A move takes effect at the next window start
    unmeasured_next = unmeasured_q;
    if (window && commit_due_q) begin
      unmeasured_next = in_flight_q;
    end
    if (result && unmeasured_next != '0) begin
      unmeasured_next = unmeasured_next - 1'b1;
    end
    if (unmeasured_next > in_flight_next) begin
      unmeasured_next = in_flight_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q  <= '0;
      unmeasured_q <= '0;
      commit_due_q <= 1'b0;
    end else if (clear) begin
      in_flight_q  <= '0;
      unmeasured_q <= '0;
      commit_due_q <= 1'b0;
    end else begin
      in_flight_q  <= in_flight_next;
      unmeasured_q <= unmeasured_next;
      if (move_valid) begin
        commit_due_q <= 1'b1;
      end else if (window) begin
        commit_due_q <= 1'b0;
      end
    end
  end

  // Distance to the target, then one bounded step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q        <= '0;
      target_valid_q <= 1'b0;
      error_q        <= '0;
      move_valid     <= 1'b0;
      move_samples   <= '0;
    end else begin
      target_valid_q <= result && active;
      error_q        <= ERROR_W'(chest_result.target) - ERROR_W'(total_q);
      move_valid     <= 1'b0;

      if (clear) begin
        total_q <= '0;
      end else if (target_valid_q && error_q != '0 && (far || measured)) begin
        move_valid <= 1'b1;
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

`ifndef SYNTHESIS
  // Assertions
  a_move_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) move_valid |=> !move_valid);

  a_move_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    move_valid |-> move_samples <= WIN_OFS_W'(MOVE_STEP_MAX)
                   && move_samples >= -WIN_OFS_W'(MOVE_STEP_MAX) && move_samples != '0);

  a_unmeasured_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) unmeasured_q <= in_flight_q);

  a_near_step_measured :
  assert property (@(posedge clk) disable iff (!rst_n) move_valid && $past(
      !far
  ) |-> $past(
      measured
  ));
`endif

endmodule
