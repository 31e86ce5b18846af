// Guard-interval correlator for mode and guard detection, coarse timing and
// fractional frequency
//
// Each resampled sample is reduced to the sign bits of I and Q plus its blank
// bit and written into one delay line of the 8K length, which also gives the
// 2K lag. The sign products of each branch and lag go into a product delay
// line whose taps at the four guard lengths keep running sums per branch, and
// the branches are added with weights measured at each lag before a peak
// tracker per hypothesis confirms repeating peaks. The angle of the combined
// correlation at the peak is turned into the fractional frequency.
module scv_presync
  import scv_pkg::*;
#(
    parameter type rsample_t = scv_rsample_t,
    parameter type cmd_t = scv_presync_cmd_t,
    parameter type result_t = scv_presync_result_t
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     in_valid,
    input  rsample_t in_sample,
    input  cmd_t     cmd,
    output logic     result_valid,
    output result_t  result
);

  localparam int unsigned NUM_GUARDS = 4;
  localparam int unsigned NUM_HYPOTHESES = 2 * NUM_GUARDS;
  localparam int unsigned HYP_W = $clog2(NUM_HYPOTHESES);
  localparam int unsigned LAG_2K = 1 << FFT_LOG2_2K;
  localparam int unsigned LAG_8K = 1 << FFT_LOG2_8K;
  localparam int unsigned SIGN_DEPTH = LAG_8K;
  localparam int unsigned SIGN_ADDR_W = $clog2(SIGN_DEPTH);
  localparam int unsigned SIGN_W = 3 * NUM_BRANCHES;
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned SIGN_WORDS = SIGN_DEPTH / LANES;
  localparam int unsigned WORD_ADDR_W = SIGN_ADDR_W - LANE_W;
  localparam int unsigned PROD_W = 2;
  localparam int unsigned PROD_WORD_W = NUM_BRANCHES * 2 * PROD_W;
  localparam int unsigned SUM_W = 16;
  localparam int unsigned MAG_W = SUM_W + 1;
  localparam int unsigned FILL_W = $clog2(LAG_8K + LAG_8K / 4) + 1;
  localparam int unsigned PIPE = 15;
  // Branch weights in sixteenths
  localparam int unsigned WEIGHT_LOG2 = 4;
  localparam int unsigned WEIGHT_W = WEIGHT_LOG2 + 1;
  localparam int unsigned WEIGHTED_W = SUM_W + WEIGHT_W + $clog2(NUM_BRANCHES) + 1;
  // Quiet-sample count of the longest window, one 8K period at guard 1/4
  localparam int unsigned COUNT_W = $clog2(LAG_8K + LAG_8K / 4) + 1;
  // Peak and edge offsets from a tracker's last window sample
  localparam int unsigned OFFSET_W = $clog2(4 * (LAG_8K + LAG_8K / 4)) + 1;

  // Guard lengths, at least one sample in the reduced build
  function automatic int unsigned guard_samples(int unsigned mode, int unsigned guard);
    int unsigned length = ((mode != 0) ? LAG_8K : LAG_2K) >> (5 - guard);
    return (length == 0) ? 1 : length;
  endfunction

  // A running sum holds at most NUM_BRANCHES x guard in each component
  function automatic int unsigned track_width(int unsigned hypothesis);
    int unsigned guard = guard_samples(hypothesis / NUM_GUARDS, hypothesis % NUM_GUARDS);
    return $clog2(NUM_BRANCHES * guard) + 2;
  endfunction

  // Peak magnitude of the widest tracker
  localparam int unsigned MUL_A_W = track_width(NUM_HYPOTHESES - 1) + 1;

  function automatic int unsigned isqrt(int unsigned value);
    int unsigned root = 0;
    while ((root + 1) * (root + 1) <= value) begin
      root++;
    end
    return root;
  endfunction

  // Detection quality is the metric over its noise deviation, here scaled
  // by 2048 / sqrt(guard)
  localparam int unsigned SCALE_W = 12;
  localparam int unsigned SCORE_W = MAG_W + SCALE_W;

  function automatic int unsigned score_scale(int unsigned hypothesis);
    return isqrt((1 << 22) / guard_samples(hypothesis / NUM_GUARDS, hypothesis % NUM_GUARDS));
  endfunction

  localparam int unsigned PROD_DEPTH = guard_samples(1, NUM_GUARDS - 1);
  localparam int unsigned PROD_ADDR_W = (PROD_DEPTH > 1) ? $clog2(PROD_DEPTH) : 1;

  typedef struct packed {
    logic blank;
    logic re_negative;
    logic im_negative;
  } sign_bits_t;

  typedef struct packed {
    logic signed [PROD_W-1:0] re;
    logic signed [PROD_W-1:0] im;
  } product_t;

  typedef product_t [NUM_BRANCHES-1:0] products_t;

  typedef struct packed {
    scv_mode_e           mode;
    scv_guard_e          guard;
    logic                found;
    logic [RSI_W-1:0]    start;
    logic [RSI_W-1:0]    edge_start;
    logic [RSI_W-1:0]    trail_start;
    logic [METRIC_W-1:0] metric;
  } pending_result_t;

  // Product of two sign words per branch, s_new x conj(s_old) / 2. Each is
  // one of 1, j, -1 and -j, or zero when either sample was blanked.
  function automatic products_t sign_products(logic [SIGN_W-1:0] new_word,
                                              logic [SIGN_W-1:0] old_word);
    products_t  products;
    sign_bits_t new_bits;
    sign_bits_t old_bits;
    logic       re_same;
    logic       im_same;
    logic       im_on_re;
    logic       re_on_im;
    products = '0;
    for (int k = 0; k < NUM_BRANCHES; k++) begin
      new_bits = new_word[3*k+:3];
      old_bits = old_word[3*k+:3];
      re_same  = (new_bits.re_negative == old_bits.re_negative);
      im_same  = (new_bits.im_negative == old_bits.im_negative);
      im_on_re = (new_bits.im_negative == old_bits.re_negative);
      re_on_im = (new_bits.re_negative == old_bits.im_negative);
      if (!new_bits.blank && !old_bits.blank) begin
        if (re_same && im_same) begin
          products[k].re = PROD_W'(1);
        end else if (!re_same && !im_same) begin
          products[k].re = -PROD_W'(1);
        end
        if (im_on_re && !re_on_im) begin
          products[k].im = PROD_W'(1);
        end else if (!im_on_re && re_on_im) begin
          products[k].im = -PROD_W'(1);
        end
      end
    end
    return products;
  endfunction

  // Stage valids
  logic [PIPE:1] stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage <= {stage[PIPE-1:1], in_valid};
    end
  end

  // Captured sample
  logic [SIGN_W-1:0] new_signs;
  logic [ RSI_W-1:0] new_index;
  logic [ RSI_W-1:0] tracker_index;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int k = 0; k < NUM_BRANCHES; k++) begin
        new_signs[3*k+:3] <= {
          in_sample.branch[k].blank,
          in_sample.branch[k].value.re[SAMPLE_W-1],
          in_sample.branch[k].value.im[SAMPLE_W-1]
        };
      end
      new_index <= in_sample.index;
    end
    if (stage[PIPE]) begin
      tracker_index <= new_index;
    end
  end

  // Fill level of the delay lines, in samples
  logic [FILL_W-1:0] fill;
  logic [SIGN_ADDR_W-1:0] sign_pointer;
  logic [PROD_ADDR_W-1:0] prod_pointer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill         <= '0;
      sign_pointer <= '0;
      prod_pointer <= '0;
    end else begin
      if (stage[PIPE] && (fill != '1)) begin
        fill <= fill + 1'b1;
      end
      if (stage[3]) begin
        sign_pointer <= sign_pointer + 1'b1;
      end
      if (stage[12]) begin
        prod_pointer <= prod_pointer + 1'b1;
      end
    end
  end

  // Sign delay line. Four consecutive samples share a RAM word so that the
  // 8K line fits one 2048-word macro. Both lags are multiples of four, so
  // both taps sit in the lane of the new sample. The oldest word is read
  // before the fourth sample of a group overwrites it.
  logic [WORD_ADDR_W-1:0]             sign_word;
  logic [     LANE_W-1:0]             sign_lane;
  logic [     LANE_W-1:0]             tap_lane;
  logic [      LANES-2:0][SIGN_W-1:0] sign_group;
  logic                               sign_en;
  logic                               sign_we;
  logic [WORD_ADDR_W-1:0]             sign_addr;
  logic [      LANES-1:0][SIGN_W-1:0] sign_rdata;
  logic [     SIGN_W-1:0]             sign_tap;

  assign sign_word = sign_pointer[SIGN_ADDR_W-1:LANE_W];
  assign sign_lane = sign_pointer[LANE_W-1:0];
  assign sign_tap  = sign_rdata[tap_lane];

  always_comb begin
    sign_we   = stage[3] && (sign_lane == LANE_W'(LANES - 1));
    sign_en   = stage[1] || stage[2] || sign_we;
    sign_addr = stage[1] ? sign_word - WORD_ADDR_W'(LAG_2K / LANES) : sign_word;
  end

  always_ff @(posedge clk) begin
    if (stage[1]) begin
      tap_lane <= sign_lane;
    end
    if (stage[3] && !sign_we) begin
      sign_group[sign_lane] <= new_signs;
    end
  end

  scv_ram_sp #(
      .DEPTH(SIGN_WORDS),
      .WIDTH(SIGN_W * LANES)
  ) u_sign_line (
      .clk  (clk),
      .en   (sign_en),
      .we   (sign_we),
      .addr (sign_addr),
      .wdata({new_signs, sign_group}),
      .rdata(sign_rdata)
  );

  // Products of each lag, zero until the line holds the lagged sample
  products_t product_2k;
  products_t product_8k;

  always_ff @(posedge clk) begin
    if (stage[3]) begin
      product_2k <= (fill >= FILL_W'(LAG_2K)) ? sign_products(new_signs, sign_tap) : '0;
    end
    if (stage[4]) begin
      product_8k <= (fill >= FILL_W'(LAG_8K)) ? sign_products(new_signs, sign_tap) : '0;
    end
  end

  // Product delay line. Both lags share one RAM word, so the 2K products sit
  // in the spare bits of the 8K line's macro instead of a flop array. Four 2K
  // taps, four 8K taps, then the write of both new products.
  logic                        prod_en;
  logic                        prod_we;
  logic      [PROD_ADDR_W-1:0] prod_addr;
  products_t [            1:0] prod_rdata;

  always_comb begin
    prod_en   = |stage[12:4];
    prod_we   = stage[12];
    prod_addr = prod_pointer;
    for (int g = 0; g < NUM_GUARDS; g++) begin
      if (stage[4+g]) begin
        prod_addr = prod_pointer - PROD_ADDR_W'(guard_samples(0, g));
      end
      if (stage[8+g]) begin
        prod_addr = prod_pointer - PROD_ADDR_W'(guard_samples(1, g));
      end
    end
  end

  scv_ram_sp #(
      .DEPTH(PROD_DEPTH),
      .WIDTH(2 * PROD_WORD_W)
  ) u_product_line (
      .clk  (clk),
      .en   (prod_en),
      .we   (prod_we),
      .addr (prod_addr),
      .wdata({product_8k, product_2k}),
      .rdata(prod_rdata)
  );

  // Running sums, one per branch and hypothesis. A tap counts only once the
  // product line has been written that far back.
  logic [NUM_BRANCHES-1:0][NUM_HYPOTHESES-1:0][SUM_W-1:0] branch_re;
  logic [NUM_BRANCHES-1:0][NUM_HYPOTHESES-1:0][SUM_W-1:0] branch_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      branch_re <= '0;
      branch_im <= '0;
    end else begin
      for (int g = 0; g < NUM_GUARDS; g++) begin
        for (int b = 0; b < NUM_BRANCHES; b++) begin
          if (stage[6+g]) begin
            if (fill >= FILL_W'(guard_samples(0, g))) begin
              branch_re[b][g] <= branch_re[b][g] + SUM_W'(product_2k[b].re)
                  - SUM_W'(prod_rdata[0][b].re);
              branch_im[b][g] <= branch_im[b][g] + SUM_W'(product_2k[b].im)
                  - SUM_W'(prod_rdata[0][b].im);
            end else begin
              branch_re[b][g] <= branch_re[b][g] + SUM_W'(product_2k[b].re);
              branch_im[b][g] <= branch_im[b][g] + SUM_W'(product_2k[b].im);
            end
          end
          if (stage[10+g]) begin
            if (fill >= FILL_W'(guard_samples(1, g))) begin
              branch_re[b][NUM_GUARDS+g] <= branch_re[b][NUM_GUARDS+g]
                  + SUM_W'(product_8k[b].re) - SUM_W'(prod_rdata[1][b].re);
              branch_im[b][NUM_GUARDS+g] <= branch_im[b][NUM_GUARDS+g]
                  + SUM_W'(product_8k[b].im) - SUM_W'(prod_rdata[1][b].im);
            end else begin
              branch_re[b][NUM_GUARDS+g] <= branch_re[b][NUM_GUARDS+g] + SUM_W'(product_8k[b].re);
              branch_im[b][NUM_GUARDS+g] <= branch_im[b][NUM_GUARDS+g] + SUM_W'(product_8k[b].im);
            end
          end
        end
      end
    end
  end

  // Branch weights of each lag, measured on the sums of its shortest guard
  // one cycle after they were updated
  logic [1:0][NUM_BRANCHES-1:0][WEIGHT_W-1:0] weight;

  for (genvar m = 0; m < 2; m++) begin : g_weight
    localparam int unsigned SHORTEST = m * NUM_GUARDS;
    localparam int unsigned LAG = (m != 0) ? LAG_8K : LAG_2K;
    localparam int unsigned TRACK_W = track_width(SHORTEST);

    logic [NUM_BRANCHES-1:0][TRACK_W-1:0] shortest_re;
    logic [NUM_BRANCHES-1:0][TRACK_W-1:0] shortest_im;

    for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_branch
      assign shortest_re[b] = branch_re[b][SHORTEST][TRACK_W-1:0];
      assign shortest_im[b] = branch_im[b][SHORTEST][TRACK_W-1:0];
    end

    scv_presync_weight #(
        .LAG        (LAG),
        .WINDOW     (guard_samples(m, 0)),
        .SUM_W      (TRACK_W),
        .WEIGHT_LOG2(WEIGHT_LOG2)
    ) u_weight (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (stage[7+4*m]),
        .in_ready  (fill >= FILL_W'(LAG + guard_samples(m, 0))),
        .in_sum_re (shortest_re),
        .in_sum_im (shortest_im),
        .out_weight(weight[m])
    );
  end

  // Weighted sums, one hypothesis per cycle right after its branch sums were
  // updated. Equal weights give the plain sum of the branches.
  logic                         combine_valid;
  logic        [     HYP_W-1:0] combine_hypothesis;
  logic signed [WEIGHTED_W-1:0] weighted_re;
  logic signed [WEIGHTED_W-1:0] weighted_im;

  always_comb begin
    combine_valid      = (stage[PIPE-1:7] != '0);
    combine_hypothesis = '0;
    for (int h = 0; h < NUM_HYPOTHESES; h++) begin
      if (stage[7+h]) begin
        combine_hypothesis = HYP_W'(h);
      end
    end
    weighted_re = WEIGHTED_W'(1 << (WEIGHT_LOG2 - 1));
    weighted_im = WEIGHTED_W'(1 << (WEIGHT_LOG2 - 1));
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      weighted_re = weighted_re + signed'(branch_re[b][combine_hypothesis])
          * signed'({1'b0, weight[combine_hypothesis[HYP_W-1]][b]});
      weighted_im = weighted_im + signed'(branch_im[b][combine_hypothesis])
          * signed'({1'b0, weight[combine_hypothesis[HYP_W-1]][b]});
    end
  end

  logic signed [NUM_HYPOTHESES-1:0][SUM_W-1:0] sum_re;
  logic signed [NUM_HYPOTHESES-1:0][SUM_W-1:0] sum_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_re <= '0;
      sum_im <= '0;
    end else if (combine_valid) begin
      sum_re[combine_hypothesis] <= SUM_W'(weighted_re >>> WEIGHT_LOG2);
      sum_im[combine_hypothesis] <= SUM_W'(weighted_im >>> WEIGHT_LOG2);
    end
  end

  // Search control
  logic             search_last;
  logic             restart;
  logic [HYP_W-1:0] track_hypothesis;
  logic             found_2k;

  assign restart = cmd.search && !search_last;

  // Peak trackers
  logic        [ NUM_HYPOTHESES-1:0]               peak_valid;
  logic        [ NUM_HYPOTHESES-1:0]               peak_confirmed;
  logic        [ NUM_HYPOTHESES-1:0][   MAG_W-1:0] peak_metric;
  logic        [ NUM_HYPOTHESES-1:0][   RSI_W-1:0] peak_reference;
  logic signed [ NUM_HYPOTHESES-1:0][OFFSET_W-1:0] peak_offset;
  logic signed [ NUM_HYPOTHESES-1:0][OFFSET_W-1:0] edge_offset;
  logic signed [ NUM_HYPOTHESES-1:0][OFFSET_W-1:0] trail_offset;
  logic signed [ NUM_HYPOTHESES-1:0][     SUM_W:0] peak_re;
  logic signed [ NUM_HYPOTHESES-1:0][     SUM_W:0] peak_im;
  logic        [ NUM_HYPOTHESES-1:0]               mul_valid;
  logic        [ NUM_HYPOTHESES-1:0][ MUL_A_W-1:0] mul_magnitude;
  logic        [ NUM_HYPOTHESES-1:0][ COUNT_W-1:0] mul_count;
  logic        [MUL_A_W+COUNT_W-1:0]               mul_product;

  for (genvar h = 0; h < NUM_HYPOTHESES; h++) begin : g_hypothesis
    localparam int unsigned MODE = h / NUM_GUARDS;
    localparam int unsigned LAG = (MODE != 0) ? LAG_8K : LAG_2K;
    localparam int unsigned GUARD = guard_samples(MODE, h % NUM_GUARDS);
    localparam int unsigned TRACK_W = track_width(h);

    logic        [                  TRACK_W:0] metric;
    logic signed [                  TRACK_W:0] correlation_re;
    logic signed [                  TRACK_W:0] correlation_im;
    logic        [                  TRACK_W:0] magnitude;
    logic signed [$clog2(4 * (LAG + GUARD)):0] peak_offset_h;
    logic signed [$clog2(4 * (LAG + GUARD)):0] edge_offset_h;
    logic signed [$clog2(4 * (LAG + GUARD)):0] trail_offset_h;

    // Each tracker works at the width its guard can reach, and its results
    // are widened again here
    assign peak_metric[h]   = MAG_W'(metric);
    assign peak_re[h]       = (SUM_W + 1)'(correlation_re);
    assign peak_im[h]       = (SUM_W + 1)'(correlation_im);
    assign mul_magnitude[h] = MUL_A_W'(magnitude);
    assign peak_offset[h]   = OFFSET_W'(peak_offset_h);
    assign edge_offset[h]   = OFFSET_W'(edge_offset_h);
    assign trail_offset[h]  = OFFSET_W'(trail_offset_h);

    scv_presync_peak #(
        .LAG    (LAG),
        .GUARD  (GUARD),
        .SUM_W  (TRACK_W),
        .SLOT   (h),
        .SLOTS  (NUM_HYPOTHESES),
        .COUNT_W(COUNT_W)
    ) u_peak (
        .clk             (clk),
        .rst_n           (rst_n),
        .restart         (restart),
        .wide            (cmd.wide),
        .plateau_rule    (!cmd.blind),
        .in_valid        (stage[PIPE]),
        .in_index        (tracker_index),
        .in_sum_re       (sum_re[h][TRACK_W-1:0]),
        .in_sum_im       (sum_im[h][TRACK_W-1:0]),
        .in_sums_ready   (fill >= FILL_W'(LAG + GUARD)),
        .out_valid       (peak_valid[h]),
        .out_confirmed   (peak_confirmed[h]),
        .out_metric      (metric),
        .out_reference   (peak_reference[h]),
        .out_peak_offset (peak_offset_h),
        .out_edge_offset (edge_offset_h),
        .out_trail_offset(trail_offset_h),
        .out_peak_re     (correlation_re),
        .out_peak_im     (correlation_im),
        .mul_valid       (mul_valid[h]),
        .mul_magnitude   (magnitude),
        .mul_count       (mul_count[h]),
        .mul_product     (mul_product[TRACK_W+COUNT_W:0])
    );
  end

  // Shared multiplier for the quiet-sample test. Each tracker uses it in its
  // own cycle after a window closes, so at most one request is active.
  logic [MUL_A_W-1:0] mul_a;
  logic [COUNT_W-1:0] mul_b;

  always_comb begin
    mul_a = '0;
    mul_b = '0;
    for (int h = 0; h < NUM_HYPOTHESES; h++) begin
      mul_a = mul_a | (mul_valid[h] ? mul_magnitude[h] : '0);
      mul_b = mul_b | (mul_valid[h] ? mul_count[h] : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (mul_valid != '0) begin
      mul_product <= mul_a * mul_b;
    end
  end

  // Latest window of every hypothesis, one cycle after its tracker reported
  logic [NUM_HYPOTHESES-1:0]              event_seen;
  logic [NUM_HYPOTHESES-1:0]              latest_confirmed;
  logic [NUM_HYPOTHESES-1:0][SCORE_W-1:0] latest_score;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_seen       <= '0;
      latest_confirmed <= '0;
      latest_score     <= '0;
    end else begin
      event_seen <= peak_valid;
      for (int h = 0; h < NUM_HYPOTHESES; h++) begin
        if (peak_valid[h]) begin
          latest_confirmed[h] <= peak_confirmed[h];
          latest_score[h]     <= SCORE_W'(peak_metric[h]) * SCORE_W'(score_scale(h));
        end
      end
      if (restart) begin
        latest_confirmed <= '0;
      end
    end
  end

  assign found_2k = (latest_confirmed[NUM_GUARDS-1:0] != '0);

  // Reported events. A blind search takes a confirmed peak unless another
  // guard of the same mode has a confirmed latest window of better quality,
  // and takes 8K only while no 2K hypothesis is confirmed. A configured
  // search takes only the configured hypothesis. Tracking reports every
  // window of the tracked hypothesis, confirmed or not.
  logic [NUM_HYPOTHESES-1:0] accept;
  logic [NUM_HYPOTHESES-1:0] outranked;
  logic [NUM_HYPOTHESES-1:0] pending;
  logic [NUM_HYPOTHESES-1:0] pending_found;
  logic [         HYP_W-1:0] configured_hypothesis;

  assign configured_hypothesis = {cmd.mode, cmd.guard};

  always_comb begin
    for (int h = 0; h < NUM_HYPOTHESES; h++) begin
      outranked[h] = 1'b0;
      for (int k = 0; k < NUM_HYPOTHESES; k++) begin
        if ((k != h) && (k / NUM_GUARDS == h / NUM_GUARDS) && latest_confirmed[k]
            && (latest_score[k] > latest_score[h])) begin
          outranked[h] = 1'b1;
        end
      end
      if (!cmd.search) begin
        accept[h] = event_seen[h] && (HYP_W'(h) == track_hypothesis);
      end else if (cmd.blind) begin
        accept[h] = event_seen[h] && latest_confirmed[h] && !outranked[h]
            && ((h < NUM_GUARDS) || !found_2k);
      end else begin
        accept[h] = event_seen[h] && latest_confirmed[h] && (HYP_W'(h) == configured_hypothesis);
      end
    end
  end

  // Angle of the combined correlation
  logic                          cordic_start;
  logic                          cordic_busy;
  logic                          cordic_done;
  logic signed     [PHASE_W-1:0] cordic_angle;
  logic signed     [    SUM_W:0] select_re;
  logic signed     [    SUM_W:0] select_im;
  logic            [  HYP_W-1:0] select;
  pending_result_t               held;

  always_comb begin
    select = '0;
    for (int h = NUM_HYPOTHESES - 1; h >= 0; h--) begin
      if (pending[h]) begin
        select = HYP_W'(h);
      end
    end
  end

  assign cordic_start = (pending != '0) && !cordic_busy;
  assign select_re    = peak_re[select];
  assign select_im    = peak_im[select];

  scv_presync_cordic #(
      .IN_W(SUM_W + 1)
  ) u_cordic (
      .clk  (clk),
      .rst_n(rst_n),
      .start(cordic_start),
      .in_re(select_re),
      .in_im(select_im),
      .busy (cordic_busy),
      .done (cordic_done),
      .angle(cordic_angle)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_last      <= 1'b0;
      track_hypothesis <= '0;
      pending          <= '0;
      pending_found    <= '0;
      held             <= '0;
      result_valid     <= 1'b0;
      result           <= '0;
    end else begin
      search_last  <= cmd.search;
      result_valid <= 1'b0;

      if (restart) begin
        track_hypothesis <= configured_hypothesis;
      end

      for (int h = 0; h < NUM_HYPOTHESES; h++) begin
        if (accept[h]) begin
          pending[h]       <= 1'b1;
          pending_found[h] <= latest_confirmed[h];
        end
      end

      if (cordic_start) begin
        pending[select]  <= 1'b0;
        held.mode        <= scv_mode_e'(select[HYP_W-1]);
        held.guard       <= scv_guard_e'(select[1:0]);
        held.found       <= pending_found[select];
        held.start       <= peak_reference[select] + RSI_W'(signed'(peak_offset[select]));
        held.edge_start  <= peak_reference[select] + RSI_W'(signed'(edge_offset[select]));
        held.trail_start <= peak_reference[select] + RSI_W'(signed'(trail_offset[select]));
        held.metric      <= METRIC_W'(peak_metric[select]);
      end

      if (cordic_done) begin
        result_valid <= 1'b1;
        result.found <= held.found;
        result.mode <= held.mode;
        result.guard <= held.guard;
        result.start <= held.start - RSI_W'((held.mode == MODE_8K) ? LAG_8K - 1 : LAG_2K - 1);
        result.frac_freq <= cordic_angle;
        result.metric <= held.metric;
        // Both edges follow confirmed windows only, because chest places
        // its interval by them during tracking
        if (held.found) begin
          result.plateau_edge <= held.edge_start
              - RSI_W'((held.mode == MODE_8K) ? LAG_8K - 1 : LAG_2K - 1);
          result.plateau_trail <= held.trail_start
              - RSI_W'((held.mode == MODE_8K) ? LAG_8K - 1 : LAG_2K - 1);
        end
        if (cmd.search && held.found) begin
          track_hypothesis <= {held.mode, held.guard};
        end
      end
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

  a_sample_spacing :
  assert property (@(posedge clk) disable iff (!checks_on) in_valid |=> !in_valid [* 15])
  else $error("scv_presync: samples closer than 16 cycles");

  a_no_lost_event :
  assert property (@(posedge clk) disable iff (!checks_on)
    (accept & pending & ~({NUM_HYPOTHESES{cordic_start}} & (NUM_HYPOTHESES'(1) << select))) == '0)
  else $error("scv_presync: event arrived while the previous one was pending");

  for (genvar h = 0; h < NUM_HYPOTHESES; h++) begin : g_sum_range
    a_sum_range :
    assert property (@(posedge clk) disable iff (!checks_on)
      (sum_re[h] == SUM_W'(signed'(sum_re[h][track_width(
        h
    )-1:0]))) && (sum_im[h] == SUM_W'(signed'(sum_im[h][track_width(
        h
    )-1:0]))))
    else $error("scv_presync: running sum beyond its tracker's width");

    for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_branch_range
      a_branch_range :
      assert property (@(posedge clk) disable iff (!checks_on)
        (branch_re[b][h] == SUM_W'(signed'(branch_re[b][h][track_width(
          h
      )-2:0]))) && (branch_im[b][h] == SUM_W'(signed'(branch_im[b][h][track_width(
          h
      )-2:0]))))
      else $error("scv_presync: branch sum beyond half its tracker's width");
    end
  end

  a_one_multiply :
  assert property (@(posedge clk) disable iff (!checks_on) $onehot0(mul_valid))
  else $error("scv_presync: two trackers share a multiplier slot");

  a_result_pulse :
  assert property (@(posedge clk) disable iff (!checks_on) result_valid |=> !result_valid)
  else $error("scv_presync: result longer than one cycle");

  a_cordic_idle_start :
  assert property (@(posedge clk) disable iff (!checks_on) cordic_start |-> !cordic_busy)
  else $error("scv_presync: angle requested while busy");
`endif

endmodule
