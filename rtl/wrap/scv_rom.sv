// Constant table wrapper, read latency one cycle
//
// The contents come from a generated package function passed in by the user
// through a localparam array, so synthesis folds the table into logic.
module scv_rom #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 16,
    parameter logic [DEPTH-1:0][WIDTH-1:0] CONTENTS = '0,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic [ADDR_W-1:0] addr,
    output logic [ WIDTH-1:0] rdata
);

  always_ff @(posedge clk) begin
    if (en) begin
      rdata <= CONTENTS[addr];
    end
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk) en |-> (32'(addr) < DEPTH))
  else $error("scv_rom: address %0d beyond depth %0d", addr, DEPTH);
`endif

endmodule
