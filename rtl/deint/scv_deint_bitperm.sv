// Bit permutation tables held in flops, six tables of one block each
module scv_deint_bitperm
  import scv_pkg::*;
#(
    localparam int unsigned ENTRIES = BITS_PER_CELL * BIT_PERM_LEN,
    localparam int unsigned POS_W   = BIT_PERM_W,
    localparam int unsigned INDEX_W = $clog2(ENTRIES)
) (
    input  logic                                clk,
    input  logic                                write,
    input  logic                                read,
    input  logic [   TBL_ADDR_W-1:0]            addr,
    // Entries are seven bits wide, the upper data bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [   TBL_DATA_W-1:0]            wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [   TBL_DATA_W-1:0]            rdata,
    input  logic [        POS_W-1:0]            lookup_cell,
    output logic [BITS_PER_CELL-1:0][POS_W-1:0] lookup_pos
);

  logic [  POS_W-1:0] table_q  [ENTRIES];
  logic               in_range;
  logic [INDEX_W-1:0] index;

  assign in_range = (32'(addr) < ENTRIES);
  assign index    = INDEX_W'(addr);

  // Firmware access
  always_ff @(posedge clk) begin
    if (write && in_range) begin
      table_q[index] <= wdata[POS_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (read) begin
      rdata <= in_range ? TBL_DATA_W'(table_q[index]) : '0;
    end
  end

  // Source positions of every bit of one output cell
  always_ff @(posedge clk) begin
    for (int e = 0; e < int'(BITS_PER_CELL); e++) begin
      if (32'(lookup_cell) < BIT_PERM_LEN) begin
        lookup_pos[e] <= table_q[e*BIT_PERM_LEN+int'(lookup_cell)];
      end else begin
        lookup_pos[e] <= '0;
      end
    end
  end

endmodule
