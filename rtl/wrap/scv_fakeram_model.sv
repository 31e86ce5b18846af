// Simulation model of the ASAP7 fakeram macros behind scv_ram_sp
module scv_fakeram_model #(
    parameter  int unsigned DEPTH  = 2048,
    parameter  int unsigned WIDTH  = 39,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  localparam int unsigned NOISE_WORDS = (WIDTH + 31) / 32;

  logic [WIDTH-1:0] mem[DEPTH];

  function automatic logic [WIDTH-1:0] unknown_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int i = 0; i < NOISE_WORDS; i++) begin
      word = WIDTH'({word, $urandom});
    end
`ifndef VERILATOR
    word = 'x;
`endif
    return word;
  endfunction

  // Read data lasts one cycle. The macro promises nothing in any other cycle,
  // so the model drives an unknown word there.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= unknown_word();
    end
  end

endmodule
