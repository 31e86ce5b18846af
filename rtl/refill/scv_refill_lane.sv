// One multiplier lane of the refill: a ring of instants, each turned once per carrier
//
// Every instant visits the lane's complex multiplier once per trip of the ring,
// and a trip is one carrier. The first pass adds H X times the instant's
// twiddle into its sum, two short trips turn the sum into the rebuilt sample,
// and the second pass spreads the sample back over the carriers.
module scv_refill_lane
  import scv_pkg::*;
  import scv_refill_pkg::*;
  import scv_sine_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    load,
    input  item_t                                   load_item,
    input  logic                                    advance,
    input  trip_e                                   trip,
    input  logic                                    slot_first,
    input  logic                                    slot_last,
    input  logic                                    mode_8k,
    input  logic                                    low_if,
    input  logic                                    odd_carriers,
    input  logic signed [NUM_BRANCHES-1:0][V_W-1:0] v_re,
    input  logic signed [NUM_BRANCHES-1:0][V_W-1:0] v_im,
    output logic                                    term_valid,
    output logic                                    term_first,
    output logic                                    term_last,
    output logic        [    BRANCH_W-1:0]          term_branch,
    output logic signed [      TERM_W-1:0]          term_re,
    output logic signed [      TERM_W-1:0]          term_im
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned STORE = SLOTS - STAGES;
  localparam int unsigned PROD_W = R_W + TW_W;

  typedef struct packed {
    trip_e trip;
    logic  first;
    logic  last;
  } mark_t;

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

  item_t ring[STORE];
  item_t stage_item[STAGES];
  mark_t stage_mark[STAGES];
  logic shift;

  assign shift = load || advance;

  // Stage 1: table read and the phase for the next trip
  logic [SINE_ADDR_W-1:0] index;
  logic [1:0] quadrant;
  logic [SINE_W-1:0] table_sin_q, table_cos_q;
  logic [1:0] quadrant_q;

  assign quadrant = ring[0].phase[TURN_W-1-:2];
  assign index = ring[0].phase[TURN_W-3-:SINE_ADDR_W];

  always_ff @(posedge clk) begin
    if (shift) begin
      table_sin_q <= SINE_QUARTER[index];
      table_cos_q <= SINE_QUARTER[~index];
      quadrant_q  <= quadrant;
    end
  end

  always_ff @(posedge clk) begin
    if (shift) begin
      if (load) begin
        stage_item[0] <= load_item;
      end else begin
        stage_item[0] <= ring[0];
        case (trip)
          TRIP_SUM, TRIP_SPREAD: stage_item[0].phase <= ring[0].phase + ring[0].step;
          TRIP_SCALE: begin
            stage_item[0].acc_re <= ACC_W'(to_sample(ring[0].acc_re, mode_8k));
            stage_item[0].acc_im <= ACC_W'(to_sample(ring[0].acc_im, mode_8k));
            stage_item[0].phase <= ring[0].phase - (odd_carriers ? ring[0].step : ring[0].step << 1)
                - (TURN_W'(ring[0].mix) << (TURN_W - PHASE_W + 1));
          end
          TRIP_MIRROR: stage_item[0].phase <= '0;
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < STAGES; s++) begin
        stage_mark[s] <= '{trip: TRIP_HOLD, first: 1'b0, last: 1'b0};
      end
    end else if (shift) begin
      stage_mark[0] <= load ?
      '{trip: TRIP_HOLD, first: 1'b0, last: 1'b0}
      :
      '{trip: trip, first: slot_first, last: slot_last};
      for (int s = 1; s < STAGES; s++) begin
        stage_mark[s] <= load ? '{trip: TRIP_HOLD, first: 1'b0, last: 1'b0} : stage_mark[s-1];
      end
    end
  end

  // Stage 2: signed cosine and sine
  logic signed [TW_W-1:0] cos_q, sin_q;

  always_ff @(posedge clk) begin
    if (shift) begin
      stage_item[1] <= stage_item[0];
      case (quadrant_q)
        2'd0: begin
          cos_q <= TW_W'(table_cos_q);
          sin_q <= TW_W'(table_sin_q);
        end
        2'd1: begin
          cos_q <= -TW_W'(table_sin_q);
          sin_q <= TW_W'(table_cos_q);
        end
        2'd2: begin
          cos_q <= -TW_W'(table_cos_q);
          sin_q <= -TW_W'(table_sin_q);
        end
        default: begin
          cos_q <= TW_W'(table_sin_q);
          sin_q <= -TW_W'(table_cos_q);
        end
      endcase
    end
  end

  // Stage 3: the four products
  logic signed [R_W-1:0] operand_re, operand_im;
  logic signed [PROD_W-1:0] p_rc, p_rs, p_ic, p_is;

  always_comb begin
    if (stage_mark[1].trip == TRIP_SUM) begin
      operand_re = R_W'($signed(v_re[stage_item[1].branch]));
      operand_im = R_W'($signed(v_im[stage_item[1].branch]));
    end else begin
      operand_re = R_W'(stage_item[1].acc_re);
      operand_im = R_W'(stage_item[1].acc_im);
    end
  end

  always_ff @(posedge clk) begin
    if (shift) begin
      stage_item[2] <= stage_item[1];
      p_rc <= operand_re * cos_q;
      p_rs <= operand_re * sin_q;
      p_ic <= operand_im * cos_q;
      p_is <= operand_im * sin_q;
    end
  end

  // Stage 4: combine for the trip and drop the twiddle scale
  logic signed [TERM_W-1:0] sum_re, sum_im;

  always_ff @(posedge clk) begin
    if (shift) begin
      logic signed [PROD_W:0] wide_re, wide_im;
      stage_item[3] <= stage_item[2];
      case (stage_mark[2].trip)
        TRIP_SUM: begin
          wide_re = (PROD_W + 1)'(p_rc) - (PROD_W + 1)'(p_is);
          wide_im = (PROD_W + 1)'(p_rs) + (PROD_W + 1)'(p_ic);
        end
        TRIP_SPREAD: begin
          wide_re = (PROD_W + 1)'(p_rc) + (PROD_W + 1)'(p_is);
          wide_im = (PROD_W + 1)'(p_ic) - (PROD_W + 1)'(p_rs);
        end
        default: begin
          wide_re = (PROD_W + 1)'(p_rc) + (PROD_W + 1)'(p_is);
          wide_im = (PROD_W + 1)'(p_rs) - (PROD_W + 1)'(p_ic);
        end
      endcase
      sum_re <= TERM_W'(wide_re >>> (TW_W - 1));
      sum_im <= TERM_W'(wide_im >>> (TW_W - 1));
    end
  end

  // Stage 5: accumulate, add the mirror or hand the term out
  always_ff @(posedge clk) begin
    if (shift) begin
      stage_item[4] <= stage_item[3];
      if (stage_item[3].valid) begin
        case (stage_mark[3].trip)
          TRIP_SUM: begin
            stage_item[4].acc_re <= stage_item[3].acc_re + ACC_W'(sum_re);
            stage_item[4].acc_im <= stage_item[3].acc_im + ACC_W'(sum_im);
          end
          TRIP_MIRROR: begin
            if (low_if) begin
              stage_item[4].acc_re <= ACC_W'(saturate_r(
                  (ACC_W + 1)'(stage_item[3].acc_re) + (ACC_W + 1)'(sum_re)
              ));
              stage_item[4].acc_im <= ACC_W'(saturate_r(
                  (ACC_W + 1)'(stage_item[3].acc_im) + (ACC_W + 1)'(sum_im)
              ));
            end
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid  <= 1'b0;
      term_first  <= 1'b0;
      term_last   <= 1'b0;
      term_branch <= '0;
      term_re     <= '0;
      term_im     <= '0;
    end else begin
      term_valid  <= advance && !load && (stage_mark[3].trip == TRIP_SPREAD);
      term_first  <= stage_mark[3].first;
      term_last   <= stage_mark[3].last;
      term_branch <= stage_item[3].branch;
      term_re     <= stage_item[3].valid ? sum_re : '0;
      term_im     <= stage_item[3].valid ? sum_im : '0;
    end
  end

  // Storage part of the ring
  always_ff @(posedge clk) begin
    if (shift) begin
      for (int s = 0; s < STORE - 1; s++) begin
        ring[s] <= ring[s+1];
      end
      ring[STORE-1] <= stage_item[4];
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_one_mode :
  assert property (@(posedge clk) disable iff (!rst_n) !(load && advance));
  a_term_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(term_valid));
`endif

endmodule
