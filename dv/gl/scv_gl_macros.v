// Macro models for gate-level simulation of the synthesized units
module scv_gl_ram_sp #(
    parameter DEPTH  = 2048,
    parameter WIDTH  = 39,
    parameter ADDR_W = 11
) (
    input                   clk,
    input                   ce_in,
    input                   we_in,
    input      [ADDR_W-1:0] addr_in,
    input      [ WIDTH-1:0] wd_in,
    output reg [ WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // Read data is unknown outside the cycle after a read, as on the macro
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
    else rd_out <= {WIDTH{1'bx}};
  end

endmodule

module fakeram7_2048x39 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [10:0] addr_in,
    input  [38:0] wd_in,
    output [38:0] rd_out
);
  scv_gl_ram_sp #(2048, 39, 11) u_ram (.clk(clk), .ce_in(ce_in), .we_in(we_in), .addr_in(addr_in),
                                       .wd_in(wd_in), .rd_out(rd_out));
endmodule

module fakeram7_256x32 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 7:0] addr_in,
    input  [31:0] wd_in,
    output [31:0] rd_out
);
  scv_gl_ram_sp #(256, 32, 8) u_ram (.clk(clk), .ce_in(ce_in), .we_in(we_in), .addr_in(addr_in),
                                     .wd_in(wd_in), .rd_out(rd_out));
endmodule
