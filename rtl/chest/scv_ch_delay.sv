// Three-slot data delay with its same-slot FIFO. A cell of symbol m waits in
// the FIFO until the read side of m-3, which shares the slot, has passed its
// index. Two cells share a RAM word, so the 53-bit cells fill three macro
// columns instead of two half-empty ones. The write side collects the even
// cell of a pair and writes both with the odd one, and the read side keeps the
// odd cell of the pair it read for the next beat. Writes go in the write turn
// of the beat and reads in the read turn, and the RAM sees every command one
// cycle after it is decided.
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
    input  logic                push_last,
    input  word_t               push_word,
    output logic  [COUNT_W-1:0] fifo_count,

    input logic               write_turn,
    input logic               read_active,
    input logic [        1:0] read_slot,
    input logic [INDEX_W-1:0] read_index,
    input logic               read,

    output word_t rdata
);

  localparam int unsigned PAIRS = (K_MAX + 1) / 2;
  localparam int unsigned DEPTH = SLOTS * PAIRS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned READ_LAT = 3;

  typedef struct packed {
    logic [1:0]         slot;
    logic [INDEX_W-1:0] index;
    logic               last;
    word_t              word;
  } entry_t;

  typedef struct packed {
    word_t odd;
    word_t even;
  } pair_t;

  function automatic logic [ADDR_W-1:0] pair_address(logic [1:0] slot, logic [INDEX_W-1:0] index);
    logic [ADDR_W-1:0] base;
    base = (slot == 2'd0) ? '0 : ((slot == 2'd1) ? ADDR_W'(PAIRS) : ADDR_W'(2 * PAIRS));
    return base + ADDR_W'(index >> 1);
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
      .push_data('{slot: push_slot, index: push_index, last: push_last, word: push_word}),
      .pop      (pop),
      .head     (head),
      .empty    (empty),
      .full     (full),
      .count    (fifo_count)
  );

  // A pair of m may overwrite its slot once m-3 has read that pair. The odd
  // cell of m-3 is then already held on the read side.
  logic write_pair;

  assign pop = write_turn && !empty && !clear
             && (!read_active || (head.slot != read_slot) || ((head.index >> 1) < (read_index + 1'b1) >> 1));
  assign write_pair = pop && (head.index[0] || head.last);

  // Even cell waiting for its partner
  word_t even_q;

  always_ff @(posedge clk) begin
    if (pop && !head.index[0]) begin
      even_q <= head.word;
    end
  end

  // RAM commands
  logic               read_pair;
  logic  [ADDR_W-1:0] addr;
  logic               en_q;
  logic               we_q;
  logic  [ADDR_W-1:0] addr_q;
  pair_t              wdata_q;
  pair_t              rdata_pair;

  assign read_pair = read && !read_index[0];

  always_comb begin
    addr = pair_address(read_slot, read_index);
    if (pop) begin
      addr = pair_address(head.slot, head.index);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_q <= 1'b0;
      we_q <= 1'b0;
    end else begin
      en_q <= read_pair || write_pair;
      we_q <= write_pair;
    end
  end

  always_ff @(posedge clk) begin
    addr_q <= addr;
    if (head.index[0]) begin
      wdata_q <= '{odd: head.word, even: even_q};
    end else begin
      wdata_q <= '{odd: '0, even: head.word};
    end
  end

  scv_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH($bits(pair_t))
  ) u_delay (
      .clk  (clk),
      .en   (en_q),
      .we   (we_q),
      .addr (addr_q),
      .wdata(wdata_q),
      .rdata(rdata_pair)
  );

  // Read data: the even cell from the RAM, the odd one from the pair kept
  logic  [READ_LAT-1:0] read_pipe;
  logic  [READ_LAT-1:0] odd_pipe;
  word_t                odd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe <= '0;
      odd_pipe  <= '0;
    end else begin
      read_pipe <= {read_pipe[READ_LAT-2:0], read};
      odd_pipe  <= {odd_pipe[READ_LAT-2:0], read_index[0]};
    end
  end

  always_ff @(posedge clk) begin
    if (read_pipe[READ_LAT-1] && !odd_pipe[READ_LAT-1]) begin
      odd_q <= rdata_pair.odd;
    end
  end

  assign rdata = odd_pipe[READ_LAT-1] ? odd_q : rdata_pair.even;

`ifndef SYNTHESIS
  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
    (write_pair && read_active && head.slot == read_slot) |-> ((head.index | INDEX_W'(1)) < read_index + 1'b1));

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) !(read && pop));

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);

  // The odd cell of a pair finds its own even cell waiting
  logic [INDEX_W-1:0] even_index_q;

  always_ff @(posedge clk) begin
    if (pop && !head.index[0]) begin
      even_index_q <= head.index;
    end
  end

  a_pair_partner :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pop && head.index[0]) |-> (head.index == even_index_q + 1'b1));
`endif

endmodule
