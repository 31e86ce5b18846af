// Bit permutation tables held in flops, one array of one block per bit index
module scv_deint_bitperm
  import scv_pkg::*;
#(
    localparam int unsigned ENTRIES = BITS_PER_CELL * BIT_PERM_LEN,
    localparam int unsigned POS_W   = BIT_PERM_W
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

  // Table select and entry from the firmware address, by comparison with the
  // table bases because the block length is not a power of two
  logic [BITS_PER_CELL-1:0]            hit;
  logic [BITS_PER_CELL-1:0][POS_W-1:0] entry;
  logic [BITS_PER_CELL-1:0][POS_W-1:0] read_word;

  always_comb begin
    for (int e = 0; e < int'(BITS_PER_CELL); e++) begin
      hit[e]   = (32'(addr) >= e * BIT_PERM_LEN) && (32'(addr) < (e + 1) * BIT_PERM_LEN);
      entry[e] = POS_W'(32'(addr) - e * BIT_PERM_LEN);
    end
  end

  for (genvar e = 0; e < BITS_PER_CELL; e++) begin : g_table
    logic [POS_W-1:0] table_q[BIT_PERM_LEN];

    always_ff @(posedge clk) begin
      if (write && hit[e]) begin
        table_q[entry[e]] <= wdata[POS_W-1:0];
      end
    end

    assign read_word[e] = table_q[entry[e]];

    // Source position of bit e of one output cell
    always_ff @(posedge clk) begin
      if (32'(lookup_cell) < BIT_PERM_LEN) begin
        lookup_pos[e] <= table_q[lookup_cell];
      end else begin
        lookup_pos[e] <= '0;
      end
    end
  end

  // Firmware read
  always_ff @(posedge clk) begin
    if (read) begin
      rdata <= '0;
      for (int e = 0; e < int'(BITS_PER_CELL); e++) begin
        if (hit[e]) begin
          rdata <= TBL_DATA_W'(read_word[e]);
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_one_table :
  assert property (@(posedge clk) $onehot0(hit));

  a_entry_range :
  assert property (@(posedge clk) write && (32'(addr) < ENTRIES) |-> (|hit));
`endif

endmodule
