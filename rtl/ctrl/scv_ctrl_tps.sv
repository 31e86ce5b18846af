// TPS raw-bit decision and FIFO
//
// We sum the differential products of the TPS cells of a symbol and push one
// raw bit per symbol, with the low bits of its count, into a small FIFO that
// firmware pops through TPS_FIFO. A bit is pushed only when postsync's last
// finished symbol, its reference, has the count just below, and the first bit
// of each acquisition is marked. When the FIFO is full the newest bit is
// dropped and a one-cycle overflow pulse is raised.
module scv_ctrl_tps
  import scv_pkg::*;
#(
    parameter int unsigned DEPTH = TPS_FIFO_DEPTH
) (
    input  logic                                  clk,
    // rst_n also feeds the assertions' disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                  enable,
    // Only the low count bits enter the FIFO word
    /* verilator lint_off UNUSEDSIGNAL */
    input  scv_tps_cell_t                         tps_cell,
    input  scv_postsync_result_t                  result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  pop,
    output logic                 [APB_DATA_W-1:0] word,
    output logic                                  empty,
    output logic                                  overflow
);

  localparam int unsigned SUM_W = METRIC_W + 8;
  localparam int unsigned COUNT_BITS = 8;
  localparam int unsigned ENTRY_W = COUNT_BITS + 2;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = PTR_W + 1;

  // Reference symbol, the last one postsync finished, and a pending chain start
  logic                 ref_valid_q;
  logic [SYM_CNT_W-1:0] ref_count_q;
  logic                 ref_before;
  logic                 start_pending_q;
  logic                 armed_q;
  logic                 push_q;

  // Tracking starts with the window of the symbol that restarts the pilot
  // store, so symbols framed before it can still reach us while enabled. We
  // wait for that symbol's result, the first one with a broken chain.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid_q     <= 1'b0;
      ref_count_q     <= '0;
      start_pending_q <= 1'b1;
      armed_q         <= 1'b0;
    end else begin
      if (result.valid) begin
        ref_valid_q <= 1'b1;
        ref_count_q <= result.count;
      end
      if (!enable) begin
        armed_q <= 1'b0;
      end else if (result.valid && !result.slope_valid) begin
        armed_q <= 1'b1;
      end
      if (result.valid && !result.slope_valid) begin
        start_pending_q <= 1'b1;
      end else if (push_q) begin
        start_pending_q <= 1'b0;
      end
    end
  end

  // A framer drop leaves postsync with a reference two or more symbols back
  assign ref_before = ref_valid_q && (tps_cell.count == ref_count_q + 1'b1);

  // Sum over the TPS carriers of one symbol
  logic signed [     SUM_W-1:0] sum_q;
  logic signed [     SUM_W-1:0] sum_next;
  logic                         push_bit_q;
  logic                         push_start_q;
  logic        [COUNT_BITS-1:0] push_count_q;

  assign sum_next = sum_q + SUM_W'(tps_cell.value);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q        <= '0;
      push_q       <= 1'b0;
      push_bit_q   <= 1'b0;
      push_start_q <= 1'b0;
      push_count_q <= '0;
    end else begin
      push_q <= 1'b0;
      if (!enable) begin
        sum_q <= '0;
      end else if (tps_cell.valid) begin
        if (tps_cell.last) begin
          sum_q        <= '0;
          push_q       <= ref_before && armed_q;
          push_bit_q   <= sum_next[SUM_W-1];
          push_start_q <= start_pending_q;
          push_count_q <= tps_cell.count[COUNT_BITS-1:0];
        end else begin
          sum_q <= sum_next;
        end
      end
    end
  end

  // FIFO in flops
  logic [  DEPTH-1:0][ENTRY_W-1:0] entries_q;
  logic [  PTR_W-1:0]              head_q;
  logic [  PTR_W-1:0]              tail_q;
  logic [LEVEL_W-1:0]              level_q;
  logic                            full;
  logic                            do_pop;
  logic                            do_push;
  logic [ENTRY_W-1:0]              push_entry;

  assign empty = (level_q == '0);
  assign full = (level_q == LEVEL_W'(DEPTH));
  assign do_pop = pop && !empty;
  assign do_push = push_q && (!full || do_pop);
  assign push_entry = {push_start_q, push_count_q, push_bit_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q   <= '0;
      tail_q   <= '0;
      level_q  <= '0;
      overflow <= 1'b0;
    end else begin
      overflow <= push_q && !do_push;
      if (do_push) begin
        tail_q <= tail_q + 1'b1;
      end
      if (do_pop) begin
        head_q <= head_q + 1'b1;
      end
      case ({
        do_push, do_pop
      })
        2'b10:   level_q <= level_q + 1'b1;
        2'b01:   level_q <= level_q - 1'b1;
        default: level_q <= level_q;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (do_push) begin
      entries_q[tail_q] <= push_entry;
    end
  end

  // Registered head word
  // The word feeds the read mux in regs, so it leaves a flop. We form it from
  // the pointers after this cycle's push and pop, and a push into a FIFO that
  // is empty after the pop goes straight to the word.
  logic [PTR_W-1:0] head_next;
  logic word_valid_next;
  logic [ENTRY_W-1:0] word_entry_next;

  assign head_next = head_q + PTR_W'(do_pop);
  assign word_valid_next = (level_q - LEVEL_W'(do_pop) + LEVEL_W'(do_push)) != '0;
  assign word_entry_next = (do_push && tail_q == head_next) ? push_entry : entries_q[head_next];

  // TPS_FIFO layout: [0] raw bit, [8:1] symbol count, [9] chain start, [31] valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word <= '0;
    end else begin
      word <= '0;
      if (word_valid_next) begin
        word[ENTRY_W-1:0]  <= word_entry_next;
        word[APB_DATA_W-1] <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(level_q) <= DEPTH);

  a_pointer_level :
  assert property (@(posedge clk) disable iff (!rst_n)
    (32'(tail_q) - 32'(head_q)) % DEPTH == 32'(level_q) % DEPTH);

  a_overflow_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_q && full && !pop |=> overflow);

  // Postsync finishes a symbol after its last TPS cell
  a_cells_before_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    tps_cell.valid && ref_valid_q |-> tps_cell.count != ref_count_q);

  a_word_is_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    word[APB_DATA_W-1] == !empty && (empty || word[ENTRY_W-1:0] == entries_q[head_q]));

  a_no_overflow_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_q && !full |=> !overflow);
`endif

endmodule
