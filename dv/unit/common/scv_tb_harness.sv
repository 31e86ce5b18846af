// Clock, reset and cycle watchdog shared by the unit testbenches
module scv_tb_harness #(
    parameter int unsigned HALF_PERIOD = 1,
    parameter int unsigned RESET_CYCLES = 8,
    parameter longint unsigned WATCHDOG_DEFAULT = 1_000_000
) (
    output logic                   clk,
    output logic                   rst_n,
    output longint unsigned        cycle
);

  longint unsigned watchdog_limit;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // +watchdog=N overrides the default limit; 0 is refused, so a test can never run unguarded
  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = WATCHDOG_DEFAULT;
    if (watchdog_limit == 0) $fatal(1, "scv_tb_harness: a watchdog limit of 0 is not allowed");
  end

  // Reset starts high and falls at time zero, because flops with an
  // asynchronous reset only clear on a falling edge. The fall is a
  // nonblocking assignment, because after a #0 Verilator carries it through
  // an interface only at the first clock edge.
  initial begin
    rst_n = 1'b1;
    cycle = 0;
    rst_n <= 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog_limit) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

  // Reset in mid-traffic, asserted and released on the falling edge
  task automatic apply_reset(input int unsigned cycles = RESET_CYCLES);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic set_watchdog(input longint unsigned limit);
    if (limit == 0) $fatal(1, "scv_tb_harness: a watchdog limit of 0 is not allowed");
    watchdog_limit = limit;
  endtask

  task automatic wait_cycles(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

endmodule
