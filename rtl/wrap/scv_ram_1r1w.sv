// Two-port RAM wrapper with one read and one write port, read latency two cycles
//
// A read and a write of the same address in one cycle return the old word.
// ASAP7 has no two-port macro of useful size, so this wrapper is for arrays
// of at most 4,096 bits, which stay as flops; larger arrays use scv_ram_sp.
module scv_ram_1r1w #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              we,
  input  logic [ADDR_W-1:0] waddr,
  input  logic [WIDTH-1:0]  wdata,
  input  logic              re,
  input  logic [ADDR_W-1:0] raddr,
  output logic [WIDTH-1:0]  rdata
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] array_q;

  if (DEPTH * WIDTH > 4096) begin : g_too_large
    $error("scv_ram_1r1w: %0d x %0d bits exceeds the flop limit of 4096", DEPTH, WIDTH);
  end

  always_ff @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (re) begin
      array_q <= mem[raddr];
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    rdata <= array_q;
  end

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge clk) we |-> (32'(waddr) < DEPTH))
  else $error("scv_ram_1r1w: write address %0d beyond depth %0d", waddr, DEPTH);

  a_raddr_range :
  assert property (@(posedge clk) re |-> (32'(raddr) < DEPTH))
  else $error("scv_ram_1r1w: read address %0d beyond depth %0d", raddr, DEPTH);
`endif

endmodule
