// One soft-bit output port reading its symbols from the output slots
//
// The port walks the slots in order. For each ready slot it fetches the cells
// of the symbol against a small FIFO and turns each cell into one to three
// beats of two soft values, the HP port taking every bit of a non-hierarchical
// symbol or bits 0 and 1 of a hierarchical one, the LP port the remaining bits.
module scv_deint_port
  import scv_pkg::*;
#(
    parameter bit LOW_PRIORITY = 1'b0,
    parameter int unsigned CELL_ADDR_W = 13,
    localparam int unsigned WORD_W = BITS_PER_CELL * SOFT_W
) (
    input  logic                              clk,
    // The reset also disables the concurrent assertions, which Verilator sees
    // as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    output logic                              slot,
    input  logic                              slot_ready,
    input  logic       [       CARRIER_W-1:0] slot_cells,
    input  scv_const_e                        slot_constel,
    input  logic                              slot_hier,
    input  logic       [       SYM_CNT_W-1:0] slot_count,
    input  logic                              slot_drop,
    output logic                              slot_done,
    output logic                              mem_req,
    output logic       [     CELL_ADDR_W-1:0] mem_addr,
    input  logic                              mem_grant,
    input  logic       [          WORD_W-1:0] mem_rdata,
    output logic                              tvalid,
    input  logic                              tready,
    output logic       [     AXIS_SOFT_W-1:0] tdata,
    output logic       [AXIS_SOFT_USER_W-1:0] tuser,
    output logic                              tlast
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    logic [WORD_W-1:0] word;
    logic              last;
  } fetched_t;

  // Beats per cell and the first soft value of this port
  logic [1:0] beats;
  logic [2:0] first_value;
  logic       has_bits;

  always_comb begin
    if (LOW_PRIORITY) begin
      has_bits    = slot_hier;
      beats       = (slot_constel == CONST_QAM64) ? 2'd2 : 2'd1;
      first_value = 3'd2;
    end else begin
      has_bits    = 1'b1;
      first_value = 3'd0;
      if (slot_hier || slot_constel == CONST_QPSK) begin
        beats = 2'd1;
      end else if (slot_constel == CONST_QAM16) begin
        beats = 2'd2;
      end else begin
        beats = 2'd3;
      end
    end
  end

  // Fetch against FIFO credit
  logic                    active;
  logic [   CARRIER_W-1:0] fetched;
  logic [FIFO_COUNT_W-1:0] in_flight;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic                    fetch_done;
  logic                    read_1;
  logic                    read_2;
  logic                    last_1;
  logic                    last_2;
  logic                    fifo_pop;
  logic                    finish;
  logic                    skip;

  assign fetch_done = (fetched == slot_cells);
  assign mem_req = active && !fetch_done && ((in_flight + fifo_count) < FIFO_COUNT_W'(FIFO_DEPTH));
  assign mem_addr = CELL_ADDR_W'(fetched);
  assign skip = slot_ready && !active && !has_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot      <= 1'b0;
      active    <= 1'b0;
      fetched   <= '0;
      in_flight <= '0;
      read_1    <= 1'b0;
      read_2    <= 1'b0;
      slot_done <= 1'b0;
    end else begin
      slot_done <= 1'b0;
      read_1    <= mem_req && mem_grant;
      read_2    <= read_1;
      in_flight <= in_flight + FIFO_COUNT_W'(mem_req && mem_grant) - FIFO_COUNT_W'(read_2);
      if (mem_req && mem_grant) begin
        fetched <= fetched + 1'b1;
      end
      if (slot_ready && !active && has_bits) begin
        active  <= 1'b1;
        fetched <= '0;
      end
      if (finish || skip) begin
        active    <= 1'b0;
        slot      <= !slot;
        slot_done <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    last_1 <= (fetched == slot_cells - 1'b1);
    last_2 <= last_1;
  end

  // Cell FIFO
  fetched_t fifo_head;
  fetched_t fifo_in;
  logic     fifo_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic     fifo_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fifo_in.word = mem_rdata;
  assign fifo_in.last = last_2;

  scv_fifo #(
      .data_t(fetched_t),
      .DEPTH (FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .clear    (1'b0),
      .rst_n    (rst_n),
      .push     (read_2),
      .push_data(fifo_in),
      .pop      (fifo_pop),
      .head     (fifo_head),
      .empty    (fifo_empty),
      .full     (fifo_full),
      .count    (fifo_count)
  );

  // Beat register
  logic [1:0] beat;
  logic       load;
  logic [2:0] value_index;

  assign load        = !fifo_empty && (!tvalid || tready);
  assign fifo_pop    = load && (beat == beats - 1'b1);
  assign value_index = first_value + {beat, 1'b0};
  assign finish      = tvalid && tready && tlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid <= 1'b0;
      tlast  <= 1'b0;
      tdata  <= '0;
      tuser  <= '0;
      beat   <= '0;
    end else begin
      if (load) begin
        tvalid <= 1'b1;
        tdata  <= fifo_head.word[value_index*SOFT_W+:2*SOFT_W];
        tuser  <= {slot_drop, slot_count};
        tlast  <= fifo_head.last && (beat == beats - 1'b1);
        beat   <= (beat == beats - 1'b1) ? '0 : beat + 1'b1;
      end else if (tvalid && tready) begin
        tvalid <= 1'b0;
        tlast  <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // Packet tracking for the stream checks
  logic                        in_packet;
  logic [AXIS_SOFT_USER_W-1:0] packet_user;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet   <= 1'b0;
      packet_user <= '0;
    end else if (tvalid && tready) begin
      in_packet   <= !tlast;
      packet_user <= tuser;
    end
  end

  // Assertions
  a_user_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
    tvalid && in_packet |-> tuser == packet_user);

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tuser
  ) && $stable(
      tlast
  ));

  a_valid_in_symbol :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> active);

  a_fetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> fetched <= slot_cells);

  a_no_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    (in_flight + fifo_count) <= FIFO_COUNT_W'(FIFO_DEPTH));
`endif

endmodule
