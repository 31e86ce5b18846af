// FFT window placement towards the chest target
//
// Chest reports an absolute window target in the frame set at acquisition,
// and postsync's ramp cancels every committed move, so the target does not
// move with the window. We keep the sum of the moves committed to the framer
// and on every result step the whole distance to the target, bounded to one
// guard. The move is handed over in the cycle after a boundary strobe, so it
// always lands on the next window start and never on one already due. Each
// result also judges the last few framed windows: one that lies outside the
// span free of intersymbol interference is reported, so its symbol is not
// delivered.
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
    input logic boundary,
    // Only the low bits of the count and the window offset are used
    /* verilator lint_off UNUSEDSIGNAL */
    input scv_tag_t boundary_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input scv_mode_e mode,
    input scv_guard_e guard,
    // The interpolator field goes to scv_regs
    /* verilator lint_off UNUSEDSIGNAL */
    input scv_chest_result_t chest_result,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic move_valid,
    output logic signed [WIN_OFS_W-1:0] move_samples,
    output logic window_bad,
    output logic [VERDICT_W-1:0] window_bad_index
);

  // Targets jitter by a sample between results, and such moves buy nothing
  localparam int MOVE_DEAD = 2;
  localparam int unsigned ERROR_W = WIN_OFS_W + 1;
  // Cycles from a result to a step that reflects it
  localparam int unsigned STEP_LAT = 3;

  logic        [ STEP_LAT-1:0] arm_q;
  logic                        pending_q;
  logic signed [WIN_OFS_W-1:0] target_q;
  logic signed [WIN_OFS_W-1:0] total_q;
  logic signed [  ERROR_W-1:0] error_q;
  logic signed [  ERROR_W-1:0] bound_q;
  logic signed [WIN_OFS_W-1:0] step_q;
  logic                        dead_q;

  // Distance to the target and the bounded step, one register each. A
  // negative step of at most one guard keeps the next start behind the end of
  // the window being collected.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_q <= '0;
      error_q <= '0;
      step_q  <= '0;
      dead_q  <= 1'b1;
    end else begin
      bound_q <= ERROR_W'(guard_len(mode, guard)) - 1'b1;
      error_q <= ERROR_W'(target_q) - ERROR_W'(total_q);
      dead_q  <= (error_q <= ERROR_W'(MOVE_DEAD)) && (error_q >= -ERROR_W'(MOVE_DEAD));
      if (error_q > bound_q) begin
        step_q <= WIN_OFS_W'(bound_q);
      end else if (error_q < -bound_q) begin
        step_q <= -WIN_OFS_W'(bound_q);
      end else begin
        step_q <= WIN_OFS_W'(error_q);
      end
    end
  end

  // Latest target, stepped at the next strobe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_q        <= '0;
      pending_q    <= 1'b0;
      target_q     <= '0;
      total_q      <= '0;
      move_valid   <= 1'b0;
      move_samples <= '0;
    end else begin
      move_valid <= 1'b0;

      if (clear) begin
        arm_q     <= '0;
        pending_q <= 1'b0;
        total_q   <= '0;
      end else begin
        arm_q <= {arm_q[STEP_LAT-2:0], chest_result.valid && active};
        if (chest_result.valid && active) begin
          target_q <= chest_result.target;
        end

        // A result still in the step pipeline waits for the next strobe
        if (pending_q && boundary && (arm_q == '0)) begin
          pending_q <= 1'b0;
          if (!dead_q) begin
            move_valid   <= 1'b1;
            move_samples <= step_q;
            total_q      <= total_q + step_q;
          end
        end else if (arm_q[STEP_LAT-1]) begin
          pending_q <= 1'b1;
        end
      end
    end
  end

  // Windows still in flight, recorded from the tag once the framer has
  // written it, two cycles after the strobe
  localparam int unsigned HISTORY = 8;
  localparam int unsigned HIST_W = $clog2(HISTORY);
  // Allowance for the bin and threshold of chest's spread and target
  localparam int JUDGE_MARGIN = 4;

  logic        [          1:0] tag_wait_q;
  logic        [  HISTORY-1:0] hist_valid_q;
  logic        [VERDICT_W-1:0] hist_index_q [HISTORY];
  logic signed [WIN_OFS_W-1:0] hist_offset_q[HISTORY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_wait_q   <= '0;
      hist_valid_q <= '0;
    end else begin
      tag_wait_q <= {tag_wait_q[0], boundary && active};
      if (clear) begin
        hist_valid_q <= '0;
      end else if (tag_wait_q[1]) begin
        hist_valid_q <= {hist_valid_q[HISTORY-2:0], 1'b1};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag_wait_q[1]) begin
      hist_index_q[0]  <= boundary_tag.count[VERDICT_W-1:0];
      hist_offset_q[0] <= boundary_tag.win_offset;
      for (int i = 1; i < HISTORY; i++) begin
        hist_index_q[i]  <= hist_index_q[i-1];
        hist_offset_q[i] <= hist_offset_q[i-1];
      end
    end
  end

  // Half width of the span free of intersymbol interference around the
  // target. Paths spread wider than the guard leave no such span, and then no
  // window is judged.
  logic                        spread_fits;
  logic                        walk_q;
  logic        [   HIST_W-1:0] walk_slot_q;
  logic signed [WIN_OFS_W-1:0] judge_target_q;
  logic signed [  ERROR_W-1:0] judge_half_q;
  logic                        judge_valid_q;
  logic        [VERDICT_W-1:0] judge_index_q;
  logic signed [  ERROR_W-1:0] judge_distance_q;

  assign spread_fits = (ERROR_W'(chest_result.spread) <= bound_q + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q           <= 1'b0;
      walk_slot_q      <= '0;
      judge_target_q   <= '0;
      judge_half_q     <= '0;
      judge_valid_q    <= 1'b0;
      judge_index_q    <= '0;
      judge_distance_q <= '0;
      window_bad       <= 1'b0;
      window_bad_index <= '0;
    end else begin
      // Walk the history once per result
      if (clear) begin
        walk_q <= 1'b0;
      end else if (chest_result.valid && active && spread_fits) begin
        walk_q <= 1'b1;
        walk_slot_q <= '0;
        judge_target_q <= chest_result.target;
        judge_half_q   <= ((bound_q + 1'b1 - ERROR_W'(chest_result.spread)) >>> 1)
                        + ERROR_W'(JUDGE_MARGIN);
      end else if (walk_q) begin
        walk_slot_q <= walk_slot_q + 1'b1;
        if (walk_slot_q == HIST_W'(HISTORY - 1)) begin
          walk_q <= 1'b0;
        end
      end

      // Distance of one recorded window from the target, then the verdict
      judge_valid_q <= walk_q && hist_valid_q[walk_slot_q] && !clear;
      judge_index_q <= hist_index_q[walk_slot_q];
      judge_distance_q <= ERROR_W'(hist_offset_q[walk_slot_q]) - ERROR_W'(judge_target_q);
      window_bad       <= judge_valid_q && !clear
                        && (judge_distance_q > judge_half_q || judge_distance_q < -judge_half_q);
      window_bad_index <= judge_index_q;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_move_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) move_valid |=> !move_valid);

  a_move_after_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) move_valid |-> $past(boundary));

  a_move_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    move_valid |-> move_samples != '0
                   && ERROR_W'(move_samples) <= signed'(ERROR_W'(guard_len(
      mode, guard
  ))) && ERROR_W'(move_samples) >= -signed'(ERROR_W'(guard_len(
      mode, guard
  ))));
`endif

endmodule
