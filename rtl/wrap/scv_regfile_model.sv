// Simulation model of the ASAP7 fakeregfile macros behind scv_ram_1r1w
//
// The read port samples ren_in and raddr_in on rclk and drives the word until the
// next rclk edge. Outside that cycle, and when the read meets a write of the same
// address, the macro gives no guarantee, so the model drives an unknown word.
module scv_regfile_model #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in,
    output logic [ WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  function automatic logic [WIDTH-1:0] unknown_word();
`ifdef VERILATOR
    // Words wider than 128 bits get zeros above
    return WIDTH'({$urandom(), $urandom(), $urandom(), $urandom()});
`else
    return 'x;
`endif
  endfunction

  // Masked write
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read, one cycle of valid data
  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && (waddr_in == raddr_in))) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= unknown_word();
    end
  end

endmodule
