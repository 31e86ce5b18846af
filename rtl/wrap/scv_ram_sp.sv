// Single-port RAM wrapper, read latency two cycles
//
// Arrays over MACRO_MIN_BITS map onto ASAP7 fakeram macros when SCV_ASAP7 is
// defined; smaller ones, and every array in simulation, use the flop model.
module scv_ram_sp #(
  parameter int unsigned DEPTH = 1024,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              en,
  input  logic              we,
  input  logic [ADDR_W-1:0] addr,
  input  logic [WIDTH-1:0]  wdata,
  output logic [WIDTH-1:0]  rdata
);

  logic [WIDTH-1:0] array_q;

`ifdef SCV_ASAP7
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam int unsigned MACRO_DEPTH = (DEPTH > 256) ? 2048 : 256;
  localparam int unsigned MACRO_WIDTH = (DEPTH > 256) ? 39 : 32;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  if (DEPTH * WIDTH > MACRO_MIN_BITS) begin : g_macro
    logic [ROWS-1:0][COLS*MACRO_WIDTH-1:0] row_out;
    logic [COLS*MACRO_WIDTH-1:0]           wide_wdata;
    logic [ROW_W-1:0]                      row_sel;
    logic [ROW_W-1:0]                      row_sel_q;

    assign wide_wdata = (COLS * MACRO_WIDTH)'(wdata);
    assign row_sel = (ROWS > 1) ? ROW_W'(addr >> MACRO_ADDR_W) : '0;

    always_ff @(posedge clk) begin
      if (en) begin
        row_sel_q <= row_sel;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO_DEPTH == 2048) begin : g_2048
          fakeram7_2048x39 u_macro (
            .clk     (clk),
            .ce_in   (en && (row_sel == ROW_W'(r))),
            .we_in   (we),
            .addr_in (MACRO_ADDR_W'(addr)),
            .wd_in   (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out  (row_out[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_256
          fakeram7_256x32 u_macro (
            .clk     (clk),
            .ce_in   (en && (row_sel == ROW_W'(r))),
            .we_in   (we),
            .addr_in (MACRO_ADDR_W'(addr)),
            .wd_in   (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out  (row_out[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    assign array_q = WIDTH'(row_out[row_sel_q]);
  end else begin : g_flops
`else
  begin : g_flops
`endif
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          array_q <= mem[addr];
        end
      end
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    rdata <= array_q;
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk) en |-> (32'(addr) < DEPTH))
  else $error("scv_ram_sp: address %0d beyond depth %0d", addr, DEPTH);
`endif

endmodule
