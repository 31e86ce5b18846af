// Flop FIFO with the head word visible while not empty
module scv_deint_fifo #(
    parameter type data_t = logic [7:0],
    parameter int unsigned DEPTH = 8,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                push,
    input  data_t               push_data,
    input  logic                pop,
    output data_t               head,
    output logic                empty,
    output logic                full,
    output logic  [COUNT_W-1:0] count
);

  data_t             mem    [DEPTH];
  logic  [PTR_W-1:0] wr_ptr;
  logic  [PTR_W-1:0] rd_ptr;

  always_ff @(posedge clk) begin
    if (push) begin
      mem[wr_ptr] <= push_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
      end
      if (pop) begin
        rd_ptr <= (rd_ptr == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
      end
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  assign head  = mem[rd_ptr];
  assign empty = (count == '0);
  assign full  = (count == COUNT_W'(DEPTH));

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty);
`endif

endmodule
