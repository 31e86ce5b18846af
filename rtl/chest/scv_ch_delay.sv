// Three-slot data delay with its same-slot FIFO. A cell of symbol m waits in
// the FIFO until the read side of m-3, which shares the slot, has passed its
// index. Writes go in the write turn of the beat and reads in the read turn,
// and the RAM sees every command one cycle after it is decided.
module scv_ch_delay
  import scv_pkg::*;
#(
    parameter  type         word_t     = logic                  [7:0],
    parameter  int unsigned K_MAX      = CARRIERS_8K,
    parameter  int unsigned FIFO_DEPTH = 32,
    localparam int unsigned SLOTS      = 3,
    localparam int unsigned INDEX_W    = $clog2(K_MAX + 1),
    localparam int unsigned COUNT_W    = $clog2(FIFO_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input  logic                push,
    input  logic  [        1:0] push_slot,
    input  logic  [INDEX_W-1:0] push_index,
    input  word_t               push_word,
    output logic  [COUNT_W-1:0] fifo_count,

    input logic write_turn,
    input logic read_active,
    input logic [1:0] read_slot,
    input logic [INDEX_W-1:0] read_index,
    input logic read,

    output word_t rdata
);

  localparam int unsigned DEPTH = SLOTS * K_MAX;
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  typedef struct packed {
    logic [1:0]         slot;
    logic [INDEX_W-1:0] index;
    word_t              word;
  } entry_t;

  function automatic logic [ADDR_W-1:0] slot_base(logic [1:0] slot);
    return (slot == 2'd0) ? '0 : ((slot == 2'd1) ? ADDR_W'(K_MAX) : ADDR_W'(2 * K_MAX));
  endfunction

  entry_t head;
  logic   pop;
  logic   empty;
  logic   full;

  scv_fifo #(
      .data_t(entry_t),
      .DEPTH (FIFO_DEPTH)
  ) u_same_slot (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (push),
      .push_data('{slot: push_slot, index: push_index, word: push_word}),
      .pop      (pop),
      .head     (head),
      .empty    (empty),
      .full     (full),
      .count    (fifo_count)
  );

  // A cell of m may overwrite its slot only once m-3 has been read past it
  assign pop = write_turn && !empty && !clear
             && (!read_active || (head.slot != read_slot) || (head.index < read_index));

  // RAM commands
  logic  [ADDR_W-1:0] addr;
  logic               en_q;
  logic               we_q;
  logic  [ADDR_W-1:0] addr_q;
  word_t              wdata_q;

  always_comb begin
    addr = slot_base(read_slot) + ADDR_W'(read_index);
    if (pop) begin
      addr = slot_base(head.slot) + ADDR_W'(head.index);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_q <= 1'b0;
      we_q <= 1'b0;
    end else begin
      en_q <= read || pop;
      we_q <= pop;
    end
  end

  always_ff @(posedge clk) begin
    addr_q  <= addr;
    wdata_q <= head.word;
  end

  scv_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH($bits(word_t))
  ) u_delay (
      .clk  (clk),
      .en   (en_q),
      .we   (we_q),
      .addr (addr_q),
      .wdata(wdata_q),
      .rdata(rdata)
  );

`ifndef SYNTHESIS
  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pop && read_active && head.slot == read_slot) |-> (head.index < read_index));

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) !(read && pop));

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);
`endif

endmodule
