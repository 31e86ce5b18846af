// Blanked instants of each framed window, listed for the impulse refill.
//
// While a window is collected we walk the four instant slots of each written
// sample, one per cycle, and keep the first REFILL_MAX instants inside the window
// with their position, phase and the mask of branches blanked there. When the
// window completes, its list leaves on the valid/ready stream in position order,
// closed by a record with last. A window claimed while the previous list is still
// out cannot be recorded, so it is sent later as a lone closing record with
// overflow set.
module scv_fft_blank
  import scv_pkg::*;
  import scv_fft_pkg::*;
(
    input logic clk,
    // The reset also disables the concurrent assertions, which Verilator sees
    // as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Framer events and collect writes
    input logic                                win_claim,
    input scv_mode_e                           win_mode,
    input logic                                win_abort,
    input logic                                win_done,
    input logic             [   SYM_CNT_W-1:0] win_count,
    input logic                                wr_valid,
    input fft_addr_t                           wr_addr,
    input scv_blank_slots_t [NUM_BRANCHES-1:0] wr_instants,

    // Records towards the refill
    output logic           blank_valid,
    input  logic           blank_ready,
    output scv_blank_rec_t blank_rec
);

  localparam int unsigned INDEX_W = $clog2(REFILL_MAX);
  localparam int unsigned COUNT_W = $clog2(REFILL_MAX + 1);
  localparam int unsigned SLOT_W = $clog2(BLANK_SLOTS);
  localparam int unsigned WIDE_POS_W = BLANK_POS_W + 1;
  localparam int unsigned HALF_SAMPLE = 1 << (BLANK_FRAC_W - 1);

  typedef enum logic [1:0] {
    REC_IDLE,
    REC_COLLECT,
    REC_SEND
  } rec_state_e;

  typedef struct packed {
    logic [NUM_BRANCHES-1:0]   branches;
    logic [BLANK_POS_W-1:0]    position;
    logic signed [PHASE_W-1:0] phase;
  } entry_t;

  rec_state_e                          state_q;
  logic                                recording_q;
  logic                                closing_q;
  logic             [  WIDE_POS_W-1:0] limit_q;
  logic             [   SYM_CNT_W-1:0] count_q;
  entry_t           [  REFILL_MAX-1:0] entry_q;
  logic             [     COUNT_W-1:0] used_q;
  logic                                overflow_q;

  // Slot walk of one written sample. Both branches share the resampler's
  // timing, so a slot sits at the same position on each.
  logic                                walk_q;
  logic             [      SLOT_W-1:0] slot_q;
  logic             [  WIDE_POS_W-1:0] base_q;
  scv_blank_slots_t [NUM_BRANCHES-1:0] slots_q;
  logic             [  WIDE_POS_W-1:0] slot_position;
  logic                                slot_inside;
  logic             [NUM_BRANCHES-1:0] slot_hits;
  logic signed      [     PHASE_W-1:0] slot_phase;
  logic                                walk_end;

  assign slot_position = base_q + WIDE_POS_W'(HALF_SAMPLE * slot_q);
  assign slot_inside = slot_position < limit_q;
  assign walk_end = walk_q && (slot_q == SLOT_W'(BLANK_SLOTS - 1));

  // The mixing phase is the same on every branch, so the lowest hit branch gives it
  always_comb begin
    slot_phase = '0;
    for (int b = NUM_BRANCHES - 1; b >= 0; b--) begin
      slot_hits[b] = slots_q[b].hit[slot_q] && slot_inside;
      if (slots_q[b].hit[slot_q]) begin
        slot_phase = slots_q[b].phase[slot_q];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= 1'b0;
      slot_q <= '0;
    end else if (wr_valid && recording_q) begin
      walk_q <= 1'b1;
      slot_q <= '0;
    end else if (walk_q) begin
      walk_q <= !walk_end;
      slot_q <= slot_q + 1'b1;
    end
  end

  // Position of slot 0: the sample's offset in the window, less the Farrow fraction
  always_ff @(posedge clk) begin
    if (wr_valid) begin
      base_q  <= (WIDE_POS_W'(wr_addr) << BLANK_FRAC_W) - WIDE_POS_W'(wr_instants[0].frac);
      slots_q <= wr_instants;
    end
  end

  // Send sequence
  logic [  INDEX_W-1:0] send_index_q;
  logic                 send_any;
  logic                 send_last;
  logic                 unrecorded_q;
  logic                 lost_q;
  logic [SYM_CNT_W-1:0] lost_count_q;

  assign send_any  = (used_q != '0);
  assign send_last = !send_any || (COUNT_W'(send_index_q) + 1'b1 == used_q);

  logic load;
  logic lost_load;

  assign load      = (state_q == REC_SEND) && (!blank_valid || blank_ready) && !closing_q;
  assign lost_load = (state_q != REC_SEND) && lost_q && (!blank_valid || blank_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= REC_IDLE;
      recording_q  <= 1'b0;
      closing_q    <= 1'b0;
      limit_q      <= '0;
      count_q      <= '0;
      used_q       <= '0;
      overflow_q   <= 1'b0;
      send_index_q <= '0;
      unrecorded_q <= 1'b0;
      lost_q       <= 1'b0;
      lost_count_q <= '0;
      blank_valid  <= 1'b0;
      blank_rec    <= '0;
    end else begin
      if (blank_valid && blank_ready) begin
        blank_valid <= 1'b0;
      end

      case (state_q)
        REC_IDLE: begin
          if (win_claim) begin
            state_q     <= REC_COLLECT;
            recording_q <= 1'b1;
            limit_q     <= WIDE_POS_W'(1) << (fft_log2(win_mode) + BLANK_FRAC_W);
            used_q      <= '0;
            overflow_q  <= 1'b0;
          end
        end

        REC_COLLECT: begin
          if (win_abort && recording_q) begin
            state_q     <= REC_IDLE;
            recording_q <= 1'b0;
          end else if (win_done && recording_q) begin
            recording_q <= 1'b0;
            closing_q   <= 1'b1;
            count_q     <= win_count;
          end else if (closing_q && !walk_q && !(wr_valid && recording_q)) begin
            state_q      <= REC_SEND;
            closing_q    <= 1'b0;
            send_index_q <= '0;
          end
        end

        REC_SEND: begin
          if (load) begin
            blank_valid        <= 1'b1;
            blank_rec.count    <= count_q;
            blank_rec.instant  <= send_any;
            blank_rec.branches <= send_any ? entry_q[send_index_q].branches : '0;
            blank_rec.position <= send_any ? entry_q[send_index_q].position : '0;
            blank_rec.phase    <= send_any ? entry_q[send_index_q].phase : '0;
            blank_rec.overflow <= send_last && overflow_q;
            blank_rec.last     <= send_last;
            if (send_last) begin
              state_q <= REC_IDLE;
            end else begin
              send_index_q <= send_index_q + 1'b1;
            end
          end
        end

        default: state_q <= REC_IDLE;
      endcase

      // A window claimed while a list is still out is only counted
      if (win_claim && state_q != REC_IDLE) begin
        unrecorded_q <= 1'b1;
      end else if (win_abort) begin
        unrecorded_q <= 1'b0;
      end else if (win_done && unrecorded_q) begin
        unrecorded_q <= 1'b0;
        lost_q       <= 1'b1;
        lost_count_q <= win_count;
      end

      if (lost_load) begin
        lost_q             <= 1'b0;
        blank_valid        <= 1'b1;
        blank_rec          <= '0;
        blank_rec.count    <= lost_count_q;
        blank_rec.overflow <= 1'b1;
        blank_rec.last     <= 1'b1;
      end

      // Slot walk
      if (walk_q && slot_hits != '0) begin
        if (used_q == COUNT_W'(REFILL_MAX)) begin
          overflow_q <= 1'b1;
        end else begin
          used_q <= used_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_q && slot_hits != '0 && used_q != COUNT_W'(REFILL_MAX)) begin
      entry_q[INDEX_W'(used_q)] <= '{
          branches: slot_hits,
          position: BLANK_POS_W'(slot_position),
          phase: slot_phase
      };
    end
  end

`ifndef SYNTHESIS
  // Stream protocol, list bounds and shared timing
  a_valid_holds :
  assert property (@(posedge clk) disable iff (!rst_n) blank_valid && !blank_ready |=> blank_valid && $stable(
      blank_rec
  ))
  else $error("scv_fft_blank: record changed before it was taken");

  a_used_bound :
  assert property (@(posedge clk) disable iff (!rst_n) used_q <= COUNT_W'(REFILL_MAX))
  else $error("scv_fft_blank: list longer than REFILL_MAX");

  a_position_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    blank_valid && blank_rec.instant |-> (WIDE_POS_W'(blank_rec.position) < limit_q))
  else $error("scv_fft_blank: instant outside its window");

  a_one_lost :
  assert property (@(posedge clk) disable iff (!rst_n) lost_q |-> !(win_done && unrecorded_q))
  else $error("scv_fft_blank: a second list lost while the first is still out");

  a_walk_done :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && recording_q |-> !walk_q)
  else $error("scv_fft_blank: sample written before the last one was walked");

  a_shared_frac :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid && recording_q |-> wr_instants[0].frac == wr_instants[NUM_BRANCHES-1].frac)
  else $error("scv_fft_blank: branches written with different Farrow fractions");

  a_shared_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_q && (&slot_hits) |-> slots_q[0].phase[slot_q] == slots_q[NUM_BRANCHES-1].phase[slot_q])
  else $error("scv_fft_blank: branches blanked at one instant with different phases");
`endif

endmodule
