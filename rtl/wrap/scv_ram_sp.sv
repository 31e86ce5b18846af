// Single-port RAM wrapper, read data valid exactly two cycles after the read
//
// Arrays over MACRO_MIN_BITS map onto ASAP7 fakeram macros when SCV_ASAP7 is
// defined, with scv_fakeram_model in their place in simulation. Smaller
// arrays, and every array without SCV_ASAP7, use the flop model.
module scv_ram_sp #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] read_word;

`ifdef SCV_ASAP7
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH > MACRO_MIN_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef SCV_ASAP7
    localparam int unsigned MACRO_DEPTH = (DEPTH > 256) ? 2048 : 256;
    localparam int unsigned MACRO_WIDTH = (DEPTH > 256) ? 39 : 32;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned WIDE_W = COLS * MACRO_WIDTH;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [  ROWS-1:0][WIDE_W-1:0] row_out;
    logic [ WIDTH-1:0]             word_q;
    logic [WIDE_W-1:0]             wide_wdata;
    logic [ ROW_W-1:0]             row_sel;
    logic [ ROW_W-1:0]             row_sel_q;

    assign wide_wdata = WIDE_W'(wdata);
    assign row_sel = (ROWS > 1) ? ROW_W'(addr >> MACRO_ADDR_W) : '0;

    always_ff @(posedge clk) begin
      row_sel_q <= row_sel;
    end

    // The row select sits between the macros and the output register, where
    // the macro's 0.22 ns clock-to-output leaves most of the cycle, and not in
    // the user's cycle
    always_ff @(posedge clk) begin
      word_q <= WIDTH'(row_out[row_sel_q]);
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_en;

      assign row_en = en && (row_sel == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
`ifdef SYNTHESIS
        if (MACRO_DEPTH == 2048) begin : g_2048
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(MACRO_ADDR_W'(addr)),
              .wd_in  (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_out[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(MACRO_ADDR_W'(addr)),
              .wd_in  (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_out[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
`else
        scv_fakeram_model #(
            .DEPTH(MACRO_DEPTH),
            .WIDTH(MACRO_WIDTH)
        ) u_macro (
            .clk    (clk),
            .ce_in  (row_en),
            .we_in  (we),
            .addr_in(MACRO_ADDR_W'(addr)),
            .wd_in  (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_out[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
`endif
      end
    end

    assign read_word = word_q;
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem     [DEPTH];
    logic [WIDTH-1:0] array_q;
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          array_q <= mem[addr];
        end
      end
    end

    // Output register
    always_ff @(posedge clk) begin
      rdata_q <= array_q;
    end

    assign read_word = rdata_q;
  end

`ifdef SYNTHESIS
  assign rdata = read_word;
`else
  // A macro's output is defined only in the cycle two after its read, so the
  // model drives unknown data in every other cycle to make a late sampler fail.
  // Under Verilator, which has no X, that is fresh random data each cycle.
  localparam int unsigned NOISE_WORDS = (WIDTH + 31) / 32;

  logic             read_q;
  logic             read_qq;
  logic [WIDTH-1:0] noise_q;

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

  always_ff @(posedge clk) begin
    read_q  <= en && !we;
    read_qq <= read_q;
    noise_q <= unknown_word();
  end

  assign rdata = read_qq ? read_word : noise_q;
`endif

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk) en |-> (32'(addr) < DEPTH))
  else $error("scv_ram_sp: address %0d beyond depth %0d", addr, DEPTH);
`endif

endmodule
