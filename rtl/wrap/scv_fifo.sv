// Flop FIFO with the head word visible while not empty
module scv_fifo #(
    parameter type data_t = logic [7:0],
    parameter int unsigned DEPTH = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic                push,
    input  data_t               push_data,
    input  logic                pop,
    output data_t               head,
    output logic                empty,
    output logic                full,
    output logic  [COUNT_W-1:0] count
);

  data_t             entries   [DEPTH];
  logic  [PTR_W-1:0] write_ptr;
  logic  [PTR_W-1:0] read_ptr;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else if (clear) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push) begin
        write_ptr <= next_ptr(write_ptr);
      end
      if (pop) begin
        read_ptr <= next_ptr(read_ptr);
      end
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entries[write_ptr] <= push_data;
    end
  end

  assign head  = entries[read_ptr];
  assign empty = (count == '0);
  assign full  = (32'(count) == DEPTH);

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (push && !pop) |-> !full);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH);

  // The write pointer leads the read pointer by the count, modulo the depth
  a_pointers_match_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(write_ptr) == ((32'(read_ptr) + 32'(count) >= DEPTH)
      ? 32'(read_ptr) + 32'(count) - DEPTH : 32'(read_ptr) + 32'(count)));

  a_head_held :
  assert property (@(posedge clk) disable iff (!rst_n) !empty && !pop && !clear |=> $stable(head));
`endif

endmodule
