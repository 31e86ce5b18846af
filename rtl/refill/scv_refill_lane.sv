// One lane of the refill: a ring of instants, each turned once per carrier
//
// Every instant visits the lane's two complex multipliers once per trip of the
// ring, one per branch with the twiddle shared, and a trip is one carrier. The
// first pass sums H X times the twiddle, two short trips turn the sums into the
// rebuilt samples, and the second pass spreads them back over the carriers. The
// ring and the twiddle table sit in register files, and the ring turns every
// cycle while the unit runs.
module scv_refill_lane
  import scv_pkg::*;
  import scv_refill_pkg::*;
  import scv_sine_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      table_ready,
    input  logic                      table_we,
    input  logic   [    TABLE_AW-1:0] table_waddr,
    input  logic   [    4*SINE_W-1:0] table_wdata,
    input  logic                      load,
    input  logic   [      SLOT_W-1:0] load_slot,
    input  item_t                     load_item,
    input  logic                      ring_read,
    input  logic   [      SLOT_W-1:0] slot,
    input  trip_e                     trip,
    input  logic                      mode_8k,
    input  logic                      low_if,
    input  logic                      odd_carriers,
    input  v_t     [NUM_BRANCHES-1:0] v_re,
    input  v_t     [NUM_BRANCHES-1:0] v_im,
    input  v_sum_t [NUM_BRANCHES-1:0] v_sum,
    output logic                      term_valid,
    output logic                      term_first,
    output logic                      term_last,
    output term_t  [NUM_BRANCHES-1:0] term_re,
    output term_t  [NUM_BRANCHES-1:0] term_im
);

  localparam int unsigned STAGES = 6;
  localparam int unsigned PROD_W = R_W + TW_W;
  localparam int unsigned CROSS_W = PROD_W + 2;
  localparam int unsigned READ_AHEAD = 3;

  typedef struct packed {
    trip_e             trip;
    logic              first;
    logic              last;
    logic              write;
    logic [SLOT_W-1:0] slot;
  } mark_t;

  function automatic logic [SLOT_W-1:0] slot_plus(logic [SLOT_W-1:0] base, int unsigned offset);
    int unsigned sum;
    sum = 32'(base) + offset;
    return SLOT_W'((sum >= SLOTS) ? sum - SLOTS : sum);
  endfunction

  function automatic logic signed [R_W-1:0] saturate_r(logic signed [ACC_W:0] value);
    if (value > (ACC_W + 1)'((1 << (R_W - 1)) - 1)) begin
      return R_W'((1 << (R_W - 1)) - 1);
    end
    if (value < -(ACC_W + 1)'(1 << (R_W - 1))) begin
      return R_W'(1 << (R_W - 1));
    end
    return R_W'(value);
  endfunction

  // Sum to sample: divide by 2N and keep R_FRAC bits below a cell LSB
  function automatic logic signed [R_W-1:0] to_sample(logic signed [ACC_W-1:0] acc, logic is_8k);
    int unsigned shift;
    logic signed [ACC_W:0] rounded;
    shift   = (is_8k ? FFT_LOG2_8K : FFT_LOG2_2K) - 4;
    rounded = (ACC_W + 1)'(acc);
    if (shift > 0) begin
      rounded = (rounded + ((ACC_W + 1)'(1) <<< (shift - 1))) >>> shift;
    end
    return saturate_r(rounded);
  endfunction

  item_t              stage_item  [STAGES];
  mark_t              stage_mark  [STAGES];

  // Ring storage
  logic  [SLOT_W-1:0] read_slot;
  logic               read_enable;
  logic  [       1:0] read_pipe;
  logic               head_valid;
  item_t              head;

  // The register file answers two cycles after the read, so the read runs
  // that far ahead of the slot count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_slot   <= '0;
      read_enable <= 1'b0;
      read_pipe   <= '0;
    end else begin
      read_slot   <= slot_plus(slot, READ_AHEAD);
      read_enable <= ring_read;
      read_pipe   <= {read_pipe[0], read_enable};
    end
  end

  assign head_valid = read_pipe[1];

  scv_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH($bits(item_t))
  ) u_ring (
      .clk  (clk),
      .we   (stage_mark[STAGES-1].write),
      .waddr(stage_mark[STAGES-1].slot),
      .wdata(stage_item[STAGES-1]),
      .re   (read_enable),
      .raddr(read_slot),
      .rdata(head)
  );

  // Twiddle words
  logic [4*SINE_W-1:0] table_word;

  scv_ram_1r1w #(
      .DEPTH(1 << TABLE_AW),
      .WIDTH(4 * SINE_W)
  ) u_table (
      .clk  (clk),
      .we   (table_we),
      .waddr(table_waddr),
      .wdata(table_wdata),
      .re   (table_ready),
      .raddr(head.twiddle.addr),
      .rdata(table_word)
  );

  // Stage 1: the phase for the next trip, while the table is read
  always_ff @(posedge clk) begin
    if (load) begin
      stage_item[0] <= load_item;
    end else begin
      stage_item[0] <= head;
      case (trip)
        TRIP_SUM, TRIP_SPREAD: stage_item[0].phase <= head.phase + head.step;
        TRIP_SCALE: begin
          for (int b = 0; b < NUM_BRANCHES; b++) begin
            stage_item[0].acc_re[b] <= ACC_W'(to_sample(head.acc_re[b], mode_8k));
            stage_item[0].acc_im[b] <= ACC_W'(to_sample(head.acc_im[b], mode_8k));
          end
          stage_item[0].phase <= head.phase - (odd_carriers ? head.step : head.step << 1)
              - (TURN_W'(head.mix) << (TURN_W - PHASE_W + 1));
        end
        TRIP_MIRROR: stage_item[0].phase <= '0;
        default: ;
      endcase
    end
  end

  // Load writes its slot, a read of the ring writes its own slot back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < STAGES; s++) begin
        stage_mark[s] <= '{trip: TRIP_HOLD, first: 1'b0, last: 1'b0, write: 1'b0, slot: '0};
      end
    end else begin
      stage_mark[0] <= load ?
      '{trip: TRIP_HOLD, first: 1'b0, last: 1'b0, write: 1'b1, slot: load_slot}
      :
      '{
          trip: trip,
          first: (trip != TRIP_HOLD) && (slot == '0),
          last: (trip != TRIP_HOLD) && (32'(slot) == SLOTS - 1),
          write: head_valid,
          slot: slot
      };
      for (int s = 1; s < STAGES; s++) begin
        stage_mark[s] <= stage_mark[s-1];
      end
    end
  end

  // Stage 2: wait for the table word
  always_ff @(posedge clk) begin
    stage_item[1] <= stage_item[0];
  end

  // Stage 3: signed cosine and sine, and the twiddle of the next trip. Every
  // trip but the first pass turns the other way, so its sine is negated here
  // and the mirror trip conjugates the result.
  logic        [2*SINE_W-1:0] table_entry;
  logic        [  SINE_W-1:0] table_sin;
  logic        [  SINE_W-1:0] table_cos;
  logic signed [    TW_W-1:0] cos_turn;
  logic signed [    TW_W-1:0] sin_turn;
  logic signed [    TW_W-1:0] cos_q;
  logic signed [    TW_W-1:0] sin_q;
  logic signed [      TW_W:0] cos_sin_q;
  logic signed [       R_W:0] acc_sum_q   [NUM_BRANCHES];

  assign table_entry = stage_item[1].twiddle.half ? table_word[4*SINE_W-1-:2*SINE_W]
      : table_word[2*SINE_W-1:0];
  assign table_sin = stage_item[1].twiddle.mirrored ? table_entry[SINE_W-1:0]
      : table_entry[2*SINE_W-1-:SINE_W];
  assign table_cos = stage_item[1].twiddle.mirrored ? table_entry[2*SINE_W-1-:SINE_W]
      : table_entry[SINE_W-1:0];

  always_comb begin
    case (stage_item[1].twiddle.quadrant)
      2'd0: begin
        cos_turn = TW_W'(table_cos);
        sin_turn = TW_W'(table_sin);
      end
      2'd1: begin
        cos_turn = -TW_W'(table_sin);
        sin_turn = TW_W'(table_cos);
      end
      2'd2: begin
        cos_turn = -TW_W'(table_cos);
        sin_turn = -TW_W'(table_sin);
      end
      default: begin
        cos_turn = TW_W'(table_sin);
        sin_turn = -TW_W'(table_cos);
      end
    endcase
    if (stage_mark[1].trip != TRIP_SUM) begin
      sin_turn = -sin_turn;
    end
  end

  always_ff @(posedge clk) begin
    stage_item[2] <= stage_item[1];
    stage_item[2].twiddle <= twiddle_of(stage_item[1].phase);
    cos_q <= cos_turn;
    sin_q <= sin_turn;
    cos_sin_q <= (TW_W + 1)'(cos_turn) + (TW_W + 1)'(sin_turn);
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      acc_sum_q[b] <= (R_W + 1)'(sample_t'(stage_item[1].acc_re[b])) +
          (R_W + 1)'(sample_t'(stage_item[1].acc_im[b]));
    end
  end

  // Stage 4: three products per branch, (a + jb)(c + js) as ac, bs and
  // (a + b)(c + s), with the twiddle terms shared by both branches
  sample_t                   operand_re [NUM_BRANCHES];
  sample_t                   operand_im [NUM_BRANCHES];
  logic signed [      R_W:0] operand_sum[NUM_BRANCHES];
  logic signed [ PROD_W-1:0] p_ac       [NUM_BRANCHES];
  logic signed [ PROD_W-1:0] p_bs       [NUM_BRANCHES];
  logic signed [CROSS_W-1:0] p_cross    [NUM_BRANCHES];

  always_comb begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      if (stage_mark[2].trip == TRIP_SUM) begin
        operand_re[b]  = R_W'(v_re[b]);
        operand_im[b]  = R_W'(v_im[b]);
        operand_sum[b] = (R_W + 1)'(v_sum[b]);
      end else begin
        operand_re[b]  = sample_t'(stage_item[2].acc_re[b]);
        operand_im[b]  = sample_t'(stage_item[2].acc_im[b]);
        operand_sum[b] = acc_sum_q[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    stage_item[3] <= stage_item[2];
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      p_ac[b]    <= operand_re[b] * cos_q;
      p_bs[b]    <= operand_im[b] * sin_q;
      p_cross[b] <= operand_sum[b] * cos_sin_q;
    end
  end

  // Stage 5: combine for the trip and drop the twiddle scale
  term_t sum_re[NUM_BRANCHES];
  term_t sum_im[NUM_BRANCHES];

  always_ff @(posedge clk) begin
    logic signed [PROD_W:0] wide_re, wide_im;
    stage_item[4] <= stage_item[3];
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      wide_re = (PROD_W + 1)'(p_ac[b]) - (PROD_W + 1)'(p_bs[b]);
      if (stage_mark[3].trip == TRIP_SUM || stage_mark[3].trip == TRIP_SPREAD) begin
        wide_im = (PROD_W + 1)'((CROSS_W + 1)'(p_cross[b]) - (CROSS_W + 1)'(p_ac[b])
                                - (CROSS_W + 1)'(p_bs[b]));
      end else begin
        wide_im = (PROD_W + 1)'((CROSS_W + 1)'(p_ac[b]) + (CROSS_W + 1)'(p_bs[b])
                                - (CROSS_W + 1)'(p_cross[b]));
      end
      sum_re[b] <= TERM_W'(wide_re >>> (TW_W - 1));
      sum_im[b] <= TERM_W'(wide_im >>> (TW_W - 1));
    end
  end

  // Stage 6: accumulate, add the mirror or hand the terms out
  always_ff @(posedge clk) begin
    stage_item[5] <= stage_item[4];
    if (stage_item[4].valid) begin
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        case (stage_mark[4].trip)
          TRIP_SUM: begin
            stage_item[5].acc_re[b] <= stage_item[4].acc_re[b] + ACC_W'(sum_re[b]);
            stage_item[5].acc_im[b] <= stage_item[4].acc_im[b] + ACC_W'(sum_im[b]);
          end
          TRIP_MIRROR: begin
            if (low_if) begin
              stage_item[5].acc_re[b] <= ACC_W'(saturate_r(
                  (ACC_W + 1)'(stage_item[4].acc_re[b]) + (ACC_W + 1)'(sum_re[b])
              ));
              stage_item[5].acc_im[b] <= ACC_W'(saturate_r(
                  (ACC_W + 1)'(stage_item[4].acc_im[b]) + (ACC_W + 1)'(sum_im[b])
              ));
            end
          end
          default: ;
        endcase
      end
    end
  end

  // A branch that was not blanked at the instant adds nothing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid <= 1'b0;
      term_first <= 1'b0;
      term_last  <= 1'b0;
      term_re    <= '0;
      term_im    <= '0;
    end else begin
      term_valid <= stage_mark[4].trip == TRIP_SPREAD;
      term_first <= stage_mark[4].first;
      term_last  <= stage_mark[4].last;
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        term_re[b] <= (stage_item[4].valid && stage_item[4].branches[b]) ? sum_re[b] : '0;
        term_im[b] <= (stage_item[4].valid && stage_item[4].branches[b]) ? sum_im[b] : '0;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_load_outside_trips :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> trip == TRIP_HOLD && !ring_read);
  a_load_slot :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> 32'(load_slot) < SLOTS);
  a_ring_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_mark[STAGES-1].write && read_enable |-> stage_mark[STAGES-1].slot != read_slot);
  a_term_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(term_valid));
`endif

endmodule
