// Asynchronous FIFO wrapper with Gray pointers and a whole-FIFO reset handshake
//
// A reset of either side restarts the whole FIFO through a handshake that the
// read side leads. The reader stops, waits until the writer no longer
// acknowledges an older request and then raises its request, the writer
// clears its pointer and acknowledges, and the reader clears its own pointer,
// drops the request and pulses rd_restart. A pointer is only cleared while
// the other side is held, so neither side ever samples a pointer jump.
module scv_afifo #(
    parameter type word_t = logic [31:0],
    parameter int unsigned DEPTH = 16,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned PTR_W = ADDR_W + 1
) (
    // Write side
    input  logic  wr_clk,
    input  logic  wr_rst_n,
    input  logic  wr_valid,
    output logic  wr_ready,
    input  word_t wr_data,

    // Read side
    input  logic  rd_clk,
    input  logic  rd_rst_n,
    output logic  rd_valid,
    input  logic  rd_ready,
    output word_t rd_data,
    output logic  rd_restart,
    output logic  rd_peer_reset
);

  localparam int unsigned SETTLE_CYCLES = 2;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  typedef enum logic [1:0] {
    W_WAIT = 2'd0,
    W_ACK  = 2'd1,
    W_RUN  = 2'd2
  } write_state_e;

  typedef enum logic [1:0] {
    R_FLUSH  = 2'd0,
    R_REQ    = 2'd1,
    R_SETTLE = 2'd2,
    R_RUN    = 2'd3
  } read_state_e;

  function automatic logic [PTR_W-1:0] bin_to_gray(logic [PTR_W-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [PTR_W-1:0] gray_to_bin(logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // Storage, written in wr_clk and read through a mux in rd_clk
  word_t                       mem              [DEPTH];

  // Write side state
  write_state_e                write_state;
  write_state_e                write_state_next;
  logic                        write_need;
  logic                        write_ack;
  logic                        write_in_reset;
  logic                        request_w;
  logic         [   PTR_W-1:0] write_bin;
  logic         [   PTR_W-1:0] write_gray;
  logic         [   PTR_W-1:0] read_gray_w;
  logic                        write_full;
  logic                        write_push;
  logic                        write_clear;

  // Read side state
  read_state_e                 read_state;
  read_state_e                 read_state_next;
  logic                        request;
  logic         [SETTLE_W-1:0] settle_count;
  logic                        ack_r;
  logic                        need_r;
  logic         [   PTR_W-1:0] read_bin;
  logic         [   PTR_W-1:0] read_gray;
  logic         [   PTR_W-1:0] write_gray_r;
  logic                        read_empty;
  logic                        read_pop;
  logic                        read_clear;

  // Crossings into the write domain
  scv_sync #(
      .RESET_VALUE(1'b0)
  ) u_sync_request (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (request),
      .q    (request_w)
  );

  for (genvar i = 0; i < PTR_W; i++) begin : g_sync_read_gray
    scv_sync u_sync (
        .clk  (wr_clk),
        .rst_n(wr_rst_n),
        .d    (read_gray[i]),
        .q    (read_gray_w[i])
    );
  end

  // Crossings into the read domain. The acknowledge resets to 1, so after a
  // read-side reset the flush waits for a real low level from the writer.
  scv_sync #(
      .RESET_VALUE(1'b1)
  ) u_sync_ack (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (write_ack),
      .q    (ack_r)
  );

  scv_sync #(
      .RESET_VALUE(1'b1)
  ) u_sync_need (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (write_need),
      .q    (need_r)
  );

  scv_sync #(
      .RESET_VALUE(1'b0)
  ) u_sync_peer_reset (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (write_in_reset),
      .q    (rd_peer_reset)
  );

  for (genvar i = 0; i < PTR_W; i++) begin : g_sync_write_gray
    scv_sync u_sync (
        .clk  (rd_clk),
        .rst_n(rd_rst_n),
        .d    (write_gray[i]),
        .q    (write_gray_r[i])
    );
  end

  // Write side handshake
  always_comb begin
    write_state_next = write_state;
    write_clear      = 1'b0;
    unique case (write_state)
      W_WAIT: begin
        if (request_w) begin
          write_state_next = W_ACK;
          write_clear      = 1'b1;
        end
      end
      W_ACK: begin
        write_clear = 1'b1;
        if (!request_w) begin
          write_state_next = W_RUN;
        end
      end
      W_RUN: begin
        if (request_w) begin
          write_state_next = W_ACK;
          write_clear      = 1'b1;
        end
      end
      default: write_state_next = W_WAIT;
    endcase
  end

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      write_state    <= W_WAIT;
      write_need     <= 1'b1;
      write_ack      <= 1'b0;
      write_in_reset <= 1'b1;
    end else begin
      write_state    <= write_state_next;
      write_need     <= (write_state_next == W_WAIT);
      write_ack      <= (write_state_next == W_ACK);
      write_in_reset <= 1'b0;
    end
  end

  assign write_full = (write_gray == {~read_gray_w[PTR_W-1-:2], read_gray_w[PTR_W-3:0]});
  assign wr_ready   = (write_state == W_RUN) && !request_w && !write_full;
  assign write_push = wr_valid && wr_ready;

  // The pointers have no asynchronous reset on purpose. An asynchronous clear
  // would reach the other domain as a multi-bit jump, so they are cleared by
  // the handshake while the other side is held.
  always_ff @(posedge wr_clk) begin
    if (write_clear) begin
      write_bin  <= '0;
      write_gray <= '0;
    end else if (write_push) begin
      write_bin  <= write_bin + 1'b1;
      write_gray <= bin_to_gray(write_bin + 1'b1);
    end
  end

  always_ff @(posedge wr_clk) begin
    if (write_push) begin
      mem[write_bin[ADDR_W-1:0]] <= wr_data;
    end
  end

  // Read side handshake
  always_comb begin
    read_state_next = read_state;
    unique case (read_state)
      R_FLUSH: begin
        if (!ack_r) begin
          read_state_next = R_REQ;
        end
      end
      R_REQ: begin
        if (ack_r) begin
          read_state_next = R_SETTLE;
        end
      end
      R_SETTLE: begin
        if (settle_count == SETTLE_W'(SETTLE_CYCLES)) begin
          read_state_next = R_RUN;
        end
      end
      R_RUN: begin
        if (need_r) begin
          read_state_next = R_FLUSH;
        end
      end
      default: read_state_next = R_FLUSH;
    endcase
  end

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      read_state   <= R_FLUSH;
      request      <= 1'b0;
      settle_count <= '0;
      rd_restart   <= 1'b0;
    end else begin
      read_state   <= read_state_next;
      request      <= (read_state_next == R_REQ) || (read_state_next == R_SETTLE);
      settle_count <= (read_state == R_SETTLE) ? settle_count + 1'b1 : '0;
      rd_restart   <= (read_state == R_SETTLE) && (read_state_next == R_RUN);
    end
  end

  assign read_clear = (read_state == R_SETTLE);
  assign read_empty = (read_gray == write_gray_r);
  assign rd_valid   = (read_state == R_RUN) && !read_empty;
  assign read_pop   = rd_valid && rd_ready;
  assign rd_data    = mem[read_bin[ADDR_W-1:0]];

  always_ff @(posedge rd_clk) begin
    if (read_clear) begin
      read_bin  <= '0;
      read_gray <= '0;
    end else if (read_pop) begin
      read_bin  <= read_bin + 1'b1;
      read_gray <= bin_to_gray(read_bin + 1'b1);
    end
  end

`ifndef SYNTHESIS
  // Checks start once the reset has been released. A flop is used instead of
  // the reset net itself, which Verilator would report as a synchronous use.
  logic read_checks_on;

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      read_checks_on <= 1'b0;
    end else begin
      read_checks_on <= 1'b1;
    end
  end

  logic write_checks_on;

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      write_checks_on <= 1'b0;
    end else begin
      write_checks_on <= 1'b1;
    end
  end

  // Pointer crossings
  a_write_gray_step :
  assert property (@(posedge wr_clk) disable iff (!write_checks_on) !write_clear |=> $onehot0(
      write_gray ^ $past(write_gray)
  ))
  else $error("scv_afifo: write pointer changed more than one Gray bit");

  a_read_gray_step :
  assert property (@(posedge rd_clk) disable iff (!read_checks_on) !read_clear |=> $onehot0(
      read_gray ^ $past(read_gray)
  ))
  else $error("scv_afifo: read pointer changed more than one Gray bit");

  // Occupancy never beyond the depth, seen from either side
  a_no_overflow :
  assert property (@(posedge wr_clk) disable iff (!write_checks_on)
    (write_state == W_RUN) |-> ((write_bin - gray_to_bin(
      read_gray_w
  )) <= PTR_W'(DEPTH)))
  else $error("scv_afifo: overflow");

  a_no_underflow :
  assert property (@(posedge rd_clk) disable iff (!read_checks_on)
    (read_state == R_RUN) |-> ((gray_to_bin(
      write_gray_r
  ) - read_bin) <= PTR_W'(DEPTH)))
  else $error("scv_afifo: underflow");

  a_pop_not_empty :
  assert property (@(posedge rd_clk) disable iff (!read_checks_on)
    read_pop |-> !read_empty && (read_state == R_RUN))
  else $error("scv_afifo: pop while empty");

  // Handshake
  a_run_without_request :
  assert property (@(posedge rd_clk) disable iff (!read_checks_on)
    (read_state == R_RUN) |-> !request)
  else $error("scv_afifo: request held while running");

  a_settle_after_ack :
  assert property (@(posedge rd_clk) disable iff (!read_checks_on)
    (read_state == R_REQ) && (read_state_next == R_SETTLE) |-> ack_r)
  else $error("scv_afifo: settle without acknowledge");

  a_restart_pulse :
  assert property (@(posedge rd_clk) disable iff (!read_checks_on) rd_restart |=> !rd_restart)
  else $error("scv_afifo: restart longer than one cycle");

  a_push_running :
  assert property (@(posedge wr_clk) disable iff (!write_checks_on)
    write_push |-> (write_state == W_RUN) && !write_full)
  else $error("scv_afifo: push outside the run state");

`endif

endmodule
