// Branch weights of the guard correlator at one lag
//
// In every block of LAG + LAG/4 samples we take the sample where the branches'
// correlation magnitudes add up highest and read each branch there, less a
// fixed noise floor. A branch within three quarters of the strongest counts as
// its equal. Otherwise the weaker share is taken in eighths, and a table turns
// it into two weights whose squares add up to two, so the combined noise stays
// where two equal branches put it. A block whose strongest branch peaks below
// twice the floor leaves both weights at one.
//
// A weight above one grows by at most an eighth per block. The peak trackers
// set their thresholds from the previous window's peak, and a sudden rise of
// the combined scale would move the next plateau edge early.
//
// Until the first block has closed we also watch every sample, and the first
// one where a branch stands clear while the other stays under the floor sets
// the table weights at once, without the ramp. A dead antenna is then dropped
// on the rising edge of the first live peak, so the window holding that peak
// is judged against an unchanged noise level. The block itself runs on to its
// normal close and sets the weights again from its own peak, because under
// Doppler a live branch can miss one path's share of that edge.
module scv_presync_weight
  import scv_pkg::*;
#(
    parameter  int unsigned LAG         = 2048,
    parameter  int unsigned WINDOW      = 64,
    parameter  int unsigned SUM_W       = 8,
    parameter  int unsigned WEIGHT_LOG2 = 4,
    localparam int unsigned WEIGHT_W    = WEIGHT_LOG2 + 1
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  in_valid,
    input  logic                                  in_ready,
    input  logic [NUM_BRANCHES-1:0][   SUM_W-1:0] in_sum_re,
    input  logic [NUM_BRANCHES-1:0][   SUM_W-1:0] in_sum_im,
    output logic [NUM_BRANCHES-1:0][WEIGHT_W-1:0] out_weight
);

  localparam int unsigned BLOCK = LAG + LAG / 4;
  localparam int unsigned POSITION_W = $clog2(BLOCK);
  localparam int unsigned MAG_W = SUM_W + 1;
  localparam int unsigned TOTAL_W = MAG_W + $clog2(NUM_BRANCHES + 1);
  localparam int unsigned SHARE_LOG2 = 3;
  localparam int unsigned SHARE_W = SHARE_LOG2 + 1;
  localparam int unsigned SCALED_W = MAG_W + SHARE_LOG2 + 1;
  localparam logic [SHARE_W-1:0] SHARE_FULL = SHARE_W'(1 << SHARE_LOG2);
  localparam logic [WEIGHT_W-1:0] WEIGHT_ONE = WEIGHT_W'(1 << WEIGHT_LOG2);
  localparam logic [WEIGHT_W-1:0] WEIGHT_STEP = WEIGHT_W'(1 << (WEIGHT_LOG2 - 3));
  localparam logic [POSITION_W-1:0] POSITION_LAST = POSITION_W'(BLOCK - 1);

  function automatic int unsigned isqrt(int unsigned value);
    int unsigned root = 0;
    while ((root + 1) * (root + 1) <= value) begin
      root++;
    end
    return root;
  endfunction

  // Sign products of noise give a mean magnitude near 0.92 sqrt(WINDOW) at any
  // signal level, and a branch is read above twice that, sqrt(3.375 WINDOW)
  localparam int unsigned FLOOR_VALUE = isqrt(27 * WINDOW / 8);
  localparam logic [MAG_W-1:0] FLOOR = MAG_W'(FLOOR_VALUE);

  // Noise alone reaches 2.5 floors less than once in a million samples
  localparam logic [MAG_W-1:0] CLEAR_LEVEL = MAG_W'(5 * FLOOR_VALUE / 2);

  // Absolute values
  logic [NUM_BRANCHES-1:0][SUM_W-1:0] abs_re;
  logic [NUM_BRANCHES-1:0][SUM_W-1:0] abs_im;
  logic                               ready_a;
  logic                               valid_a;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        abs_re[b] <= in_sum_re[b][SUM_W-1] ? SUM_W'(-in_sum_re[b]) : in_sum_re[b];
        abs_im[b] <= in_sum_im[b][SUM_W-1] ? SUM_W'(-in_sum_im[b]) : in_sum_im[b];
      end
      ready_a <= in_ready;
    end
  end

  // Magnitude, max + min / 2
  logic [NUM_BRANCHES-1:0][MAG_W-1:0] mag_b;
  logic                               ready_b;
  logic                               valid_b;

  always_ff @(posedge clk) begin
    if (valid_a) begin
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        if (abs_re[b] > abs_im[b]) begin
          mag_b[b] <= MAG_W'(abs_re[b]) + MAG_W'(abs_im[b] >> 1);
        end else begin
          mag_b[b] <= MAG_W'(abs_im[b]) + MAG_W'(abs_re[b] >> 1);
        end
      end
      ready_b <= ready_a;
    end
  end

  // Sum over the branches
  logic [NUM_BRANCHES-1:0][MAG_W-1:0] mag_c;
  logic [     TOTAL_W-1:0]            total_b;
  logic [     TOTAL_W-1:0]            total_c;
  logic                               ready_c;
  logic                               valid_c;

  always_comb begin
    total_b = '0;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      total_b = total_b + TOTAL_W'(mag_b[b]);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_b) begin
      mag_c   <= mag_b;
      total_c <= total_b;
      ready_c <= ready_b;
    end
  end

  // Block of samples
  logic [  POSITION_W-1:0]               position;
  logic [     TOTAL_W-1:0]               best_total;
  logic [NUM_BRANCHES-1:0][   MAG_W-1:0] best_mag;
  logic                                  take;
  logic                                  block_end;

  // Early decision of the first block
  logic                                  settled;
  logic [NUM_BRANCHES-1:0]               standing_clear;
  logic [NUM_BRANCHES-1:0]               under_floor;
  logic                                  early;
  logic                                  jump;

  // Closed block
  logic [NUM_BRANCHES-1:0][   MAG_W-1:0] peak_mag;

  // Evaluation after a block closes
  logic [             4:1]               evaluate;
  logic [NUM_BRANCHES-1:0][   MAG_W-1:0] excess;
  logic [NUM_BRANCHES-1:0]               clear;
  logic [       MAG_W-1:0]               strongest;
  logic                                  strongest_clear;
  logic [       MAG_W-1:0]               strongest_now;
  logic                                  strongest_clear_now;
  logic [NUM_BRANCHES-1:0][ SHARE_W-1:0] share;
  logic [     SHARE_W-1:0]               weakest;
  logic [NUM_BRANCHES-1:0][WEIGHT_W-1:0] target;
  logic [NUM_BRANCHES-1:0][WEIGHT_W-1:0] weight_limit;

  assign take      = (position == '0) || (total_c > best_total);
  assign block_end = (position == POSITION_LAST);

  always_comb begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      standing_clear[b] = (mag_c[b] >= CLEAR_LEVEL);
      under_floor[b]    = (mag_c[b] < FLOOR);
    end
  end

  assign early = !settled && (standing_clear != '0) && (under_floor != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a         <= 1'b0;
      valid_b         <= 1'b0;
      valid_c         <= 1'b0;
      position        <= '0;
      best_total      <= '0;
      best_mag        <= '0;
      peak_mag        <= '0;
      evaluate        <= '0;
      excess          <= '0;
      clear           <= '0;
      strongest       <= '0;
      strongest_clear <= 1'b0;
      share           <= '0;
      settled         <= 1'b0;
      jump            <= 1'b0;
      out_weight      <= {NUM_BRANCHES{WEIGHT_ONE}};
    end else begin
      valid_a  <= in_valid;
      valid_b  <= valid_a;
      valid_c  <= valid_b;
      evaluate <= {evaluate[3:1], 1'b0};

      // Peak of the block
      if (valid_c && ready_c) begin
        if (take) begin
          best_total <= total_c;
          best_mag   <= mag_c;
        end
        if (block_end) begin
          peak_mag    <= take ? mag_c : best_mag;
          evaluate[1] <= 1'b1;
          position    <= '0;
          settled     <= 1'b1;
          jump        <= 1'b0;
        end else begin
          position <= position + 1'b1;
          if (early) begin
            peak_mag    <= mag_c;
            evaluate[1] <= 1'b1;
            settled     <= 1'b1;
            jump        <= 1'b1;
          end
        end
      end

      // Strength of each branch over the floor
      if (evaluate[1]) begin
        for (int b = 0; b < NUM_BRANCHES; b++) begin
          excess[b] <= (peak_mag[b] > FLOOR) ? peak_mag[b] - FLOOR : '0;
          clear[b]  <= (peak_mag[b] >= FLOOR + FLOOR);
        end
      end

      // Strongest branch
      if (evaluate[2]) begin
        strongest       <= strongest_now;
        strongest_clear <= strongest_clear_now;
      end

      // Share of the strongest branch in eighths
      if (evaluate[3]) begin
        for (int b = 0; b < NUM_BRANCHES; b++) begin
          share[b] <= share_of(excess[b], strongest, strongest_clear);
        end
      end

      // Weights
      if (evaluate[4]) begin
        for (int b = 0; b < NUM_BRANCHES; b++) begin
          out_weight[b] <= (!jump && (target[b] > weight_limit[b])) ? weight_limit[b] : target[b];
        end
      end
    end
  end

  // The share counts how many eighths of the strongest fit into this branch,
  // so no divider is needed
  function automatic logic [SHARE_W-1:0] share_of(logic [MAG_W-1:0] value, logic [MAG_W-1:0] top,
                                                  logic top_clear);
    logic [SCALED_W-1:0] scaled;
    logic [ SHARE_W-1:0] count;
    scaled = SCALED_W'(value) << SHARE_LOG2;
    count  = '0;
    for (int k = 1; k < (1 << SHARE_LOG2); k++) begin
      if (scaled >= SCALED_W'(k) * SCALED_W'(top)) begin
        count = count + 1'b1;
      end
    end
    if (!top_clear || (top == '0) || (SCALED_W'(value) * 4 >= SCALED_W'(top) * 3)) begin
      count = SHARE_FULL;
    end
    return count;
  endfunction

  // Weights for a weaker share r (in eighths), sqrt(2 / (1 + r^2)) and
  // r sqrt(2 / (1 + r^2)), rounded. For example a share of 0 gives 23/16 and 0,
  // and a share of 4 gives 20/16 and 10/16.
  localparam int unsigned SHARES = 1 << SHARE_LOG2;
  localparam int unsigned SHARE_SQUARED = SHARES * SHARES;
  localparam int unsigned WEIGHT_SQUARED = 1 << (2 * WEIGHT_LOG2);

  typedef logic [SHARES-1:0][WEIGHT_W-1:0] weight_table_t;

  function automatic weight_table_t weight_table(bit weaker);
    weight_table_t table_out;
    int unsigned   square;
    for (int k = 0; k < SHARES; k++) begin
      square = 2 * WEIGHT_SQUARED * (weaker ? k * k : SHARE_SQUARED) / (SHARE_SQUARED + k * k);
      table_out[k] = WEIGHT_W'((isqrt(4 * square) + 1) / 2);
    end
    return table_out;
  endfunction

  localparam weight_table_t STRONG_WEIGHT = weight_table(1'b0);
  localparam weight_table_t WEAK_WEIGHT = weight_table(1'b1);
  localparam logic [WEIGHT_W-1:0] WEIGHT_LIMIT = WEIGHT_W'(3 << (WEIGHT_LOG2 - 1));

  always_comb begin
    strongest_now       = '0;
    strongest_clear_now = 1'b0;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      if (excess[b] > strongest_now) begin
        strongest_now       = excess[b];
        strongest_clear_now = clear[b];
      end
    end
  end

  always_comb begin
    weakest = SHARE_FULL;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      if (share[b] < weakest) begin
        weakest = share[b];
      end
    end
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      if (weakest == SHARE_FULL) begin
        target[b] = WEIGHT_ONE;
      end else if (share[b] == SHARE_FULL) begin
        target[b] = STRONG_WEIGHT[weakest[SHARE_LOG2-1:0]];
      end else begin
        target[b] = WEAK_WEIGHT[share[b][SHARE_LOG2-1:0]];
      end
      weight_limit[b] = ((out_weight[b] > WEIGHT_ONE) ? out_weight[b] : WEIGHT_ONE) + WEIGHT_STEP;
    end
  end

`ifndef SYNTHESIS
  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_weight_range
    a_weight_range :
    assert property (@(posedge clk) disable iff (!checks_on) out_weight[b] < WEIGHT_LIMIT)
    else $error("scv_presync_weight: weight at or above 1.5");
  end

  logic full_weight_seen;

  always_comb begin
    full_weight_seen = 1'b0;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      full_weight_seen = full_weight_seen || (out_weight[b] >= WEIGHT_ONE);
    end
  end

  a_one_full_weight :
  assert property (@(posedge clk) disable iff (!checks_on) full_weight_seen)
  else $error("scv_presync_weight: no branch at a weight of one or more");

  logic zero_weight_seen;

  always_comb begin
    zero_weight_seen = 1'b0;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      zero_weight_seen = zero_weight_seen || (out_weight[b] == '0);
    end
  end

  a_early_drops_branch :
  assert property (@(posedge clk) disable iff (!checks_on) (evaluate[4] && jump) |=> zero_weight_seen)
  else $error("scv_presync_weight: early decision kept every branch");

  a_evaluation_between_samples :
  assert property (@(posedge clk) disable iff (!checks_on) (evaluate != '0) |-> !valid_c)
  else $error("scv_presync_weight: sample arrived during the weight evaluation");
`endif

endmodule
