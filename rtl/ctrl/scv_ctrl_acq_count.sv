// Acquisition time, from enable or loss to the first delivered symbol
//
// We count cycles and turn them into symbol periods of the mode found, rounded
// to the nearest, with one restoring division step per cycle.
module scv_ctrl_acq_count
  import scv_pkg::*;
#(
    parameter int unsigned TIMER_W = 28
) (
    input logic clk,
    // rst_n also feeds the assertions' disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic               start,
    input logic               finish,
    input logic               stop,
    input logic [TIMER_W-1:0] period,

    output logic [7:0] symbols
);

  localparam int unsigned QUOTIENT_W = 8;
  localparam int unsigned STEP_W = $clog2(QUOTIENT_W + 1);
  localparam int unsigned WIDE_W = TIMER_W + QUOTIENT_W + 1;

  typedef enum logic [1:0] {
    COUNT_IDLE,
    COUNT_RUN,
    COUNT_DIVIDE
  } count_state_e;

  count_state_e                          state_q;
  logic         [TIMER_W+QUOTIENT_W-1:0] cycles_q;
  logic         [            WIDE_W-1:0] remainder_q;
  logic         [            WIDE_W-1:0] divisor_q;
  logic         [        QUOTIENT_W-2:0] quotient_q;
  logic         [            STEP_W-1:0] step_q;

  // One quotient bit per cycle, from the top
  logic                                  fits;
  assign fits = remainder_q >= divisor_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= COUNT_IDLE;
      cycles_q    <= '0;
      remainder_q <= '0;
      divisor_q   <= '0;
      quotient_q  <= '0;
      step_q      <= '0;
      symbols     <= '0;
    end else begin
      case (state_q)
        COUNT_RUN: begin
          cycles_q <= (&cycles_q) ? cycles_q : cycles_q + 1'b1;
          if (finish) begin
            // Half a period added first, so the quotient rounds
            state_q     <= COUNT_DIVIDE;
            remainder_q <= WIDE_W'(cycles_q) + WIDE_W'(period >> 1);
            divisor_q   <= WIDE_W'(period) << QUOTIENT_W;
            quotient_q  <= '0;
            step_q      <= STEP_W'(QUOTIENT_W + 1);
          end
        end

        COUNT_DIVIDE: begin
          // The first step only detects a quotient past 255, and the
          // register keeps the seven bits below the one being decided
          if (fits) begin
            remainder_q <= remainder_q - divisor_q;
          end
          quotient_q <= {quotient_q[QUOTIENT_W-3:0], fits};
          divisor_q  <= divisor_q >> 1;
          step_q     <= step_q - 1'b1;
          if (step_q == STEP_W'(QUOTIENT_W + 1) && fits) begin
            state_q <= COUNT_IDLE;
            symbols <= '1;
          end else if (step_q == STEP_W'(1)) begin
            state_q <= COUNT_IDLE;
            symbols <= {quotient_q, fits};
          end
        end

        default: ;
      endcase

      if (start) begin
        state_q  <= COUNT_RUN;
        cycles_q <= '0;
      end
      if (stop) begin
        state_q <= COUNT_IDLE;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_stop_halts :
  assert property (@(posedge clk) disable iff (!rst_n) stop |=> state_q == COUNT_IDLE);

  a_finish_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == COUNT_RUN && finish && !start && !stop |=> state_q == COUNT_DIVIDE);

  a_divide_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == COUNT_DIVIDE |-> step_q != '0 && step_q <= STEP_W'(QUOTIENT_W + 1));
`endif

endmodule
