// Register file and add/shift datapath of the loop filters
//
// Every issued operation reads its operands and shifts y in one cycle and adds
// and writes back in the next, so the sequencer issues one operation every two
// cycles. The output words and the status sums are taken from the register
// file with the fraction bits dropped.
module scv_ctrl_loops_alu
  import scv_pkg::*;
  import scv_ctrl_loops_pkg::*;
(
    input logic clk,
    // rst_n also feeds the assertions' disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic                     issue,
    // The last flag is read by the program sequencer alone
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t                      op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic signed [LOOP_W-1:0] operand,
    input gains_t                   gains,

    output logic signed [  NCO_W-1:0] nco_freq,
    output logic signed [  NCO_W-1:0] derot_freq,
    output logic signed [  NCO_W-1:0] afc_word,
    output logic        [ RATE_W-1:0] resamp_rate,
    output logic                      resamp_rate_load,
    output logic signed [PHASE_W-1:0] timing_drift,
    output logic signed [  NCO_W-1:0] freq_total,
    output logic signed [ RATE_W-1:0] rate_offset
);

  localparam int DRIFT_SHIFT = 4;
  localparam logic signed [LOOP_W-1:0] RATE_NOMINAL = LOOP_W'(64'h8000_0000) <<< FRAC;

  logic signed [ LOOP_W-1:0] regs_q      [NUM_REGS];

  // Operand stage: select, then shift left or right
  logic                      exec_q;
  reg_e                      exec_dest_q;
  logic                      exec_sub_q;
  logic signed [ LOOP_W-1:0] x_q;
  logic signed [ LOOP_W-1:0] y_q;
  logic signed [ LOOP_W-1:0] x_value;
  logic signed [ LOOP_W-1:0] y_value;
  logic signed [SHIFT_W-1:0] y_shift;

  always_comb begin
    x_value = (op.x == R_IN) ? operand : regs_q[op.x];
    y_value = (op.y == R_IN) ? operand : regs_q[op.y];
    if (op.x == R_ZERO) x_value = '0;
    if (op.y == R_ZERO) y_value = '0;
    y_shift = shift_amount(op.shift, gains);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exec_q      <= 1'b0;
      exec_dest_q <= R_TMP;
      exec_sub_q  <= 1'b0;
      x_q         <= '0;
      y_q         <= '0;
    end else begin
      exec_q      <= issue;
      exec_dest_q <= op.dest;
      exec_sub_q  <= op.subtract;
      x_q         <= x_value;
      y_q         <= y_shift[SHIFT_W-1] ? (y_value >>> (-y_shift)) : (y_value <<< y_shift);
    end
  end

  // Add stage and write back
  logic signed [LOOP_W-1:0] sum;
  assign sum = exec_sub_q ? x_q - y_q : x_q + y_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < NUM_REGS; r++) begin
        regs_q[r] <= '0;
      end
      regs_q[R_RATE_BASE] <= RATE_NOMINAL;
      regs_q[R_RATE_OUT]  <= RATE_NOMINAL;
      resamp_rate_load    <= 1'b0;
    end else begin
      resamp_rate_load <= 1'b0;
      if (exec_q && exec_dest_q != R_ZERO && exec_dest_q != R_IN) begin
        regs_q[exec_dest_q] <= sum;
        if (exec_dest_q == R_RATE_OUT) begin
          resamp_rate_load <= 1'b1;
        end
      end
    end
  end

  // Output words
  assign nco_freq = regs_q[R_NCO_OUT][FRAC+:NCO_W];
  assign derot_freq = regs_q[R_DEROT][FRAC+:NCO_W];
  assign afc_word = regs_q[R_AFC][FRAC+:NCO_W];
  assign resamp_rate = regs_q[R_RATE_OUT][FRAC+:RATE_W];
  assign timing_drift = regs_q[R_T_PRE][FRAC+DRIFT_SHIFT+:PHASE_W];

  // Status sums, one add per stage; a derotator LSB is half an NCO LSB
  // The fraction and the top guard bits are dropped at the outputs
  logic signed [LOOP_W-1:0] freq_partial_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [LOOP_W-1:0] freq_sum_q;
  logic signed [LOOP_W-1:0] rate_offset_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_partial_q <= '0;
      freq_sum_q     <= '0;
      rate_offset_q  <= '0;
    end else begin
      freq_partial_q <= regs_q[R_NCO_OUT] + regs_q[R_AFC];
      freq_sum_q     <= freq_partial_q + (regs_q[R_DEROT] >>> 1);
      rate_offset_q  <= regs_q[R_RATE_OUT] - RATE_NOMINAL;
    end
  end

  assign freq_total  = freq_sum_q[FRAC+:NCO_W];
  assign rate_offset = rate_offset_q[FRAC+:RATE_W];

`ifndef SYNTHESIS
  // Assertions
  a_write_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) exec_q |-> !$past(exec_q));

  a_zero_never_written :
  assert property (@(posedge clk) disable iff (!rst_n) regs_q[R_ZERO] == '0);
`endif

endmodule
