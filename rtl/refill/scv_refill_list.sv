// Queue of blank records from the framer, head visible while not empty
module scv_refill_list
  import scv_pkg::*;
#(
    parameter type rec_t = scv_blank_rec_t,
    parameter int unsigned DEPTH = 512,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = PTR_W + 1
) (
    input  logic clk,
    input  logic rst_n,
    input  logic clear,
    input  logic push_valid,
    output logic push_ready,
    input  rec_t push_rec,
    input  logic pop,
    output rec_t head,
    output logic head_valid,
    output logic empty
);

  localparam int unsigned AHEAD = 2;
  localparam int unsigned AHEAD_W = $clog2(AHEAD + 1);

  logic               we_q;
  logic [  PTR_W-1:0] waddr_q;
  rec_t               wdata_q;
  logic               re_q;
  logic [  PTR_W-1:0] raddr_q;
  rec_t               rdata;
  logic [COUNT_W-1:0] push_ptr;
  logic [COUNT_W-1:0] write_ptr;
  logic [COUNT_W-1:0] read_ptr;
  logic [COUNT_W-1:0] held;
  logic [        1:0] read_pipe;
  logic [AHEAD_W-1:0] in_flight;
  logic               push;
  logic               fetch;
  logic               ahead_empty;
  logic               ahead_full;
  logic [AHEAD_W-1:0] ahead_count;

  scv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(rec_t))
  ) u_ram (
      .clk  (clk),
      .we   (we_q),
      .waddr(waddr_q),
      .wdata(wdata_q),
      .re   (re_q),
      .raddr(raddr_q),
      .rdata(rdata)
  );

  // Write side, one cycle behind the handshake. Reads follow write_ptr, which
  // moves only once the word is in the RAM.
  assign push = push_valid && push_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_ready <= 1'b0;
      we_q       <= 1'b0;
      waddr_q    <= '0;
      push_ptr   <= '0;
      write_ptr  <= '0;
    end else begin
      push_ready <= clear || (held + COUNT_W'(push) < COUNT_W'(DEPTH - 1));
      if (clear) begin
        we_q      <= 1'b0;
        push_ptr  <= '0;
        write_ptr <= '0;
      end else begin
        we_q <= push;
        if (push) begin
          waddr_q  <= push_ptr[PTR_W-1:0];
          push_ptr <= push_ptr + 1'b1;
        end
        if (we_q) begin
          write_ptr <= write_ptr + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      wdata_q <= push_rec;
    end
  end

  // Read ahead into a small flop queue. A clear drops the reads in flight
  // with the rest, and a record pushed in its cycle is dropped too.
  assign fetch = (read_ptr != write_ptr) && (32'(ahead_count) + 32'(in_flight) < AHEAD) && !re_q
      && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_q      <= 1'b0;
      raddr_q   <= '0;
      read_ptr  <= '0;
      read_pipe <= '0;
      in_flight <= '0;
      held      <= '0;
    end else if (clear) begin
      re_q      <= 1'b0;
      read_ptr  <= '0;
      read_pipe <= '0;
      in_flight <= '0;
      held      <= '0;
    end else begin
      re_q <= fetch;
      if (fetch) begin
        raddr_q  <= read_ptr[PTR_W-1:0];
        read_ptr <= read_ptr + 1'b1;
      end
      read_pipe <= {read_pipe[0], re_q};
      in_flight <= in_flight + AHEAD_W'(fetch) - AHEAD_W'(read_pipe[1]);
      held      <= held + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  scv_fifo #(
      .data_t(rec_t),
      .DEPTH (AHEAD)
  ) u_ahead (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .push     (read_pipe[1] && !clear),
      .push_data(rdata),
      .pop      (pop),
      .head     (head),
      .empty    (ahead_empty),
      .full     (ahead_full),
      .count    (ahead_count)
  );

  assign head_valid = !ahead_empty;
  assign empty = (held == '0);

`ifndef SYNTHESIS
  // Assertions
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);
  a_ahead_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_pipe[1] |-> !ahead_full || pop);
  a_push_stable :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid && !push_ready |=> push_valid && $stable(
      push_rec
  ));
  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held) <= DEPTH);
  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> empty && !head_valid);
`endif

endmodule
