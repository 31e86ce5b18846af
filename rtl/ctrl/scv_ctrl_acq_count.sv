// Acquisition time in symbol periods, from enable or loss to the first delivered symbol
module scv_ctrl_acq_count
  import scv_pkg::*;
#(
    parameter int unsigned TIMER_W = 28,
    parameter int unsigned DELIVERY_SYMBOLS = 4
) (
    input logic clk,
    // rst_n also feeds the assertions' disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic                 start,
    input logic                 finish,
    input logic [SYM_CNT_W-1:0] age,
    input logic                 stop,
    input logic [  TIMER_W-1:0] period,

    output logic [7:0] symbols
);

  logic               running_q;
  logic [        7:0] count_q;
  logic [TIMER_W-1:0] tick_q;

  // The first delivered symbol was framed age periods ago and leaves
  // DELIVERY_SYMBOLS periods after its window started
  logic [SYM_CNT_W:0] framed;

  assign framed = (SYM_CNT_W + 1)'(count_q) - (SYM_CNT_W + 1)'(age);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      count_q   <= '0;
      tick_q    <= '0;
      symbols   <= '0;
    end else begin
      if (running_q) begin
        if (tick_q >= period) begin
          tick_q  <= '0;
          count_q <= (&count_q) ? count_q : count_q + 1'b1;
        end else begin
          tick_q <= tick_q + 1'b1;
        end
      end

      if (finish && running_q) begin
        running_q <= 1'b0;
        if (framed[SYM_CNT_W]) begin
          symbols <= 8'(DELIVERY_SYMBOLS);
        end else if (framed > (SYM_CNT_W + 1)'(255 - DELIVERY_SYMBOLS)) begin
          symbols <= 8'd255;
        end else begin
          symbols <= 8'(framed) + 8'(DELIVERY_SYMBOLS);
        end
      end
      if (start) begin
        running_q <= 1'b1;
        count_q   <= '0;
        tick_q    <= '0;
      end
      if (stop) begin
        running_q <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_stop_halts :
  assert property (@(posedge clk) disable iff (!rst_n) stop |=> !running_q);

  a_finish_once :
  assert property (@(posedge clk) disable iff (!rst_n) finish && !start && running_q |=> !running_q);
`endif

endmodule
