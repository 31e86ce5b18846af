// Two-port RAM wrapper with one read and one write port, read latency two cycles
//
// Arrays over MACRO_MIN_BITS map onto ASAP7 fakeregfile macros when SCV_ASAP7 is
// defined, and smaller ones stay as flops. Read data is defined only in the second
// cycle after re, and a read of the address written in the same cycle returns an
// unknown word. The macros sample their pins directly, so users drive re, raddr, we,
// waddr and wdata from flops.
module scv_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] array_q;

`ifndef SYNTHESIS
  // Word returned where the wrapper promises nothing
  function automatic logic [WIDTH-1:0] unknown_word();
    // Words wider than 128 bits get zeros above
    return WIDTH'({$urandom(), $urandom(), $urandom(), $urandom()});
  endfunction
`endif

`ifdef SCV_ASAP7
  localparam bit MACRO_BUILD = 1'b1;
`else
  localparam bit MACRO_BUILD = 1'b0;
`endif
  localparam int unsigned MACRO_MIN_BITS = 1024;
  localparam int unsigned MACRO_DEPTH = (DEPTH > 64) ? 128 : ((DEPTH > 32) ? 64 : 32);
  localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned WIDE_W = COLS * MACRO_WIDTH;

  if (MACRO_BUILD && DEPTH * WIDTH > MACRO_MIN_BITS) begin : g_macro
    logic [  ROWS-1:0][WIDE_W-1:0] row_out;
    logic [WIDE_W-1:0]             wide_wdata;
    logic [WIDE_W-1:0]             wide_mask;
    logic [ ROW_W-1:0]             read_row;
    logic [ ROW_W-1:0]             write_row;
    logic [ ROW_W-1:0]             read_row_q;

    assign wide_wdata = WIDE_W'(wdata);
    assign wide_mask  = WIDE_W'({WIDTH{1'b1}});
    assign read_row   = (ROWS > 1) ? ROW_W'(raddr >> MACRO_ADDR_W) : '0;
    assign write_row  = (ROWS > 1) ? ROW_W'(waddr >> MACRO_ADDR_W) : '0;

    always_ff @(posedge clk) begin
      if (re) begin
        read_row_q <= read_row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_re;
      logic row_we;

      assign row_re = re && (read_row == ROW_W'(r));
      assign row_we = we && (write_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
`ifdef SYNTHESIS
        if (MACRO_DEPTH == 128) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_re),
              .raddr_in (MACRO_ADDR_W'(raddr)),
              .wen_in   (row_we),
              .waddr_in (MACRO_ADDR_W'(waddr)),
              .wdata_in (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wide_mask[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata_out(row_out[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_re),
              .raddr_in (MACRO_ADDR_W'(raddr)),
              .wen_in   (row_we),
              .waddr_in (MACRO_ADDR_W'(waddr)),
              .wdata_in (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wide_mask[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata_out(row_out[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_re),
              .raddr_in (MACRO_ADDR_W'(raddr)),
              .wen_in   (row_we),
              .waddr_in (MACRO_ADDR_W'(waddr)),
              .wdata_in (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wide_mask[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rdata_out(row_out[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
`else
        scv_regfile_model #(
            .DEPTH(MACRO_DEPTH),
            .WIDTH(MACRO_WIDTH)
        ) u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (row_re),
            .raddr_in (MACRO_ADDR_W'(raddr)),
            .wen_in   (row_we),
            .waddr_in (MACRO_ADDR_W'(waddr)),
            .wdata_in (wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (wide_mask[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata_out(row_out[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
`endif
      end
    end

    assign array_q = WIDTH'(row_out[read_row_q]);
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        array_q <= mem[raddr];
      end
`ifndef SYNTHESIS
      if (!re) begin
        array_q <= unknown_word();
      end
`endif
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

  a_no_collision :
  assert property (@(posedge clk) (re && we) |-> (raddr != waddr))
  else $error("scv_ram_1r1w: read and write of address %0d in one cycle", raddr);
`endif

endmodule
