// Notch factors of every branch for a run of carriers, queued in carrier
// order from the start of a symbol. Each locked notch contributes 1 + j u with
// u = A / D, where D is the carrier's distance from the notch and A follows
// from the pole radius, and the three notches of a branch take turns on one
// Newton reciprocal. The grid variant queues prod(1 + j u), the response
// variant prod 1 / (1 + j u), which needs a second reciprocal of 1 + u^2.
module scv_ch_notch_gen
  import scv_pkg::*;
#(
    // 1 queues the notch response, 0 the correction of the pilot grid
    parameter  bit          RESPONSE     = 1'b0,
    // Carriers between two queued factors (3 on the pilot grid)
    parameter  int unsigned CARRIER_STEP = 1,
    parameter  int unsigned DEPTH        = 8,
    // Limit of abs(u) per notch in the grid correction
    parameter  int unsigned GRID_LIMIT   = 64,
    localparam int unsigned FACTOR_W     = 24,
    localparam int unsigned FACTOR_FRAC  = RESPONSE ? 16 : 12,
    localparam int unsigned COUNT_W      = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Snapshot of the notch state at the first carrier of a symbol
    input logic                                               start,
    input scv_mode_e                                          mode,
    input scv_notch_rep_t [NUM_BRANCHES-1:0][NUM_NOTCHES-1:0] notch_rep,
    input logic signed    [       NCO_W-1:0]                  derot_freq,

    input  logic                                              pop,
    output logic        [     COUNT_W-1:0]                    count,
    output logic signed [NUM_BRANCHES-1:0][1:0][FACTOR_W-1:0] head_factor
);

  localparam int unsigned DIST_W = NCO_W + 1;
  localparam int unsigned EPS_W = 11;
  localparam int unsigned EPS_MAX = (1 << EPS_W) / 2;
  // A = (1 - r) 2^24 / pi in units of 2^-4, from (2^16 - radius) x 2^18 / pi / 2^6
  localparam int unsigned A_SCALE = 83443;
  localparam int unsigned A_W = 21;
  localparam int unsigned U_W = 20;
  localparam int unsigned U_FRAC = 12;
  localparam int unsigned LZ_W = $clog2(DIST_W + 1);
  localparam int unsigned RECIP_W = 18;
  // Cycles of scv_ch_recip
  localparam int unsigned RECIP_LAT = 6;
  localparam int unsigned SLOT_W = $clog2(NUM_NOTCHES);
  localparam int unsigned SPACING = 4;
  localparam int unsigned SQ_W = 27;
  localparam int unsigned SQ_LZ_W = $clog2(SQ_W + 1);
  localparam int unsigned ONE_R = 1 << FACTOR_FRAC;
  localparam logic signed [U_W-1:0] U_MAX = {1'b0, {(U_W - 1) {1'b1}}};
  localparam logic signed [U_W-1:0] U_GRID = U_W'(GRID_LIMIT << U_FRAC);
  localparam int unsigned PAIR_W = 2 * U_W - U_FRAC + 1;
  localparam logic signed [FACTOR_W-1:0] FACTOR_MAX = {1'b0, {(FACTOR_W - 1) {1'b1}}};

  typedef logic signed [FACTOR_W-1:0] factor_t;

  typedef factor_t [NUM_BRANCHES-1:0][1:0] entry_t;

  // Report registered and A formed ahead of the snapshot
  scv_notch_rep_t [NUM_BRANCHES-1:0][NUM_NOTCHES-1:0]          rep_q;
  logic signed    [       NCO_W-1:0]                           derot_q;
  logic           [NUM_BRANCHES-1:0][NUM_NOTCHES-1:0][A_W-1:0] a_q;

  always_ff @(posedge clk) begin
    rep_q   <= notch_rep;
    derot_q <= derot_freq;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      for (int n = 0; n < NUM_NOTCHES; n++) begin
        logic [NOTCH_RADIUS_W:0] eps;
        eps = (NOTCH_RADIUS_W + 1)'(1 << NOTCH_RADIUS_W) - (NOTCH_RADIUS_W + 1)'(rep_q[b][n].radius);
        if (eps > (NOTCH_RADIUS_W + 1)'(EPS_MAX)) begin
          eps = (NOTCH_RADIUS_W + 1)'(EPS_MAX);
        end
        a_q[b][n] <= A_W'((EPS_W'(eps) * 32'(A_SCALE)) >> 6);
      end
    end
  end

  // Snapshot: notch position against carrier 0 of the symbol's mode
  logic                                                 active;
  logic [NUM_BRANCHES-1:0][NUM_NOTCHES-1:0]             snap_locked;
  logic [NUM_BRANCHES-1:0][NUM_NOTCHES-1:0][DIST_W-1:0] snap_offset;
  logic [NUM_BRANCHES-1:0][NUM_NOTCHES-1:0][   A_W-1:0] snap_a;
  logic                                                 snap_8k;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active      <= 1'b0;
      snap_locked <= '0;
      snap_offset <= '0;
      snap_a      <= '0;
      snap_8k     <= 1'b0;
    end else if (start) begin
      active  <= 1'b1;
      snap_8k <= (mode == MODE_8K);
      snap_a  <= a_q;
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        for (int n = 0; n < NUM_NOTCHES; n++) begin
          snap_locked[b][n] <= rep_q[b][n].locked;
          snap_offset[b][n] <= DIST_W'($signed(
              rep_q[b][n].freq
          )) - DIST_W'(derot_q) +
              ((mode == MODE_8K) ? DIST_W'((CARRIERS_8K - 1) << (NCO_W - FFT_LOG2_8K - 1)) :
               DIST_W'((CARRIERS_2K - 1) << (NCO_W - FFT_LOG2_2K - 1)));
        end
      end
    end
  end

  // Issue one carrier every SPACING cycles while the queue has room
  logic                 issue;
  logic [CARRIER_W-1:0] carrier;
  logic [          1:0] gap;
  logic [    COUNT_W:0] inflight;
  logic                 push;

  assign issue = active && !start && (gap == '0) && (32'(count) + 32'(inflight) < DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier  <= '0;
      gap      <= '0;
      inflight <= '0;
    end else if (start) begin
      carrier  <= '0;
      gap      <= '0;
      inflight <= '0;
    end else begin
      if (issue) begin
        carrier <= carrier + CARRIER_W'(CARRIER_STEP);
        gap     <= 2'(SPACING - 1);
      end else if (gap != '0) begin
        gap <= gap - 1'b1;
      end
      inflight <= inflight + (COUNT_W + 1)'(issue) - (COUNT_W + 1)'(push);
    end
  end

  // Distance D of the carrier from each notch, wrapped to one period of the response
  logic [DIST_W-1:0] carrier_freq;
  logic [NUM_BRANCHES-1:0][NUM_NOTCHES-1:0][DIST_W-1:0] dist_mag;
  logic [NUM_BRANCHES-1:0][NUM_NOTCHES-1:0] dist_neg;

  assign carrier_freq = snap_8k ? DIST_W'(carrier) << (NCO_W - FFT_LOG2_8K)
                                : DIST_W'(carrier) << (NCO_W - FFT_LOG2_2K);

  always_ff @(posedge clk) begin
    if (issue) begin
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        for (int n = 0; n < NUM_NOTCHES; n++) begin
          logic signed [DIST_W-1:0] distance;
          distance = $signed(snap_offset[b][n] - carrier_freq);
          dist_neg[b][n] <= distance[DIST_W-1];
          dist_mag[b][n] <= distance[DIST_W-1] ? DIST_W'(-distance) : DIST_W'(distance);
        end
      end
    end
  end

  // One notch per cycle into the reciprocal
  logic [NUM_NOTCHES-1:0] feed;
  logic [     SLOT_W-1:0] feed_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed <= '0;
    end else if (start) begin
      feed <= '0;
    end else begin
      feed <= {feed[NUM_NOTCHES-2:0], issue};
    end
  end

  always_comb begin
    feed_slot = '0;
    for (int n = 0; n < NUM_NOTCHES; n++) begin
      if (feed[n]) begin
        feed_slot = SLOT_W'(n);
      end
    end
  end

  // Slot tags alongside the reciprocal
  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
  } slot_tag_t;

  slot_tag_t recip_tag[RECIP_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < RECIP_LAT; i++) begin
        recip_tag[i] <= '0;
      end
    end else begin
      recip_tag[0].valid <= (feed != '0) && !start;
      recip_tag[0].slot  <= feed_slot;
      for (int i = 1; i < RECIP_LAT; i++) begin
        recip_tag[i].valid <= recip_tag[i-1].valid && !start;
        recip_tag[i].slot  <= recip_tag[i-1].slot;
      end
    end
  end

  slot_tag_t                             u_tag;
  slot_tag_t                             u_tag_m;
  slot_tag_t                             u_tag_q;
  logic      [NUM_BRANCHES-1:0][U_W-1:0] u_value;

  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_branch
    logic                   zero;
    logic [       LZ_W-1:0] lz;
    logic [    RECIP_W-1:0] recip;
    logic [NUM_NOTCHES-1:0] neg_pipe[RECIP_LAT];

    scv_ch_recip #(
        .IN_W(DIST_W)
    ) u_recip (
        .clk      (clk),
        .in_value (dist_mag[b][feed_slot]),
        .out_zero (zero),
        .out_lz   (lz),
        .out_recip(recip)
    );

    // Sign and lock of each notch wait beside the reciprocal
    always_ff @(posedge clk) begin
      neg_pipe[0] <= dist_neg[b];
      for (int i = 1; i < RECIP_LAT; i++) begin
        neg_pipe[i] <= neg_pipe[i-1];
      end
    end

    // u = A / D
    logic [A_W+RECIP_W-1:0] product;
    logic [       LZ_W-1:0] product_lz;
    logic                   product_zero;
    logic                   product_neg;
    logic                   product_locked;

    always_ff @(posedge clk) begin
      product        <= snap_a[b][recip_tag[RECIP_LAT-1].slot] * recip;
      product_lz     <= lz;
      product_zero   <= zero;
      product_neg    <= neg_pipe[RECIP_LAT-1][recip_tag[RECIP_LAT-1].slot];
      product_locked <= snap_locked[b][recip_tag[RECIP_LAT-1].slot];
    end

    logic [A_W+RECIP_W-1:0] scaled;
    logic signed [U_W-1:0] magnitude;

    // The shift runs from 8 (D = 1) to 33 (D = 2^24)
    assign scaled = product >> (6'd33 - 6'(product_lz));

    always_comb begin
      if (product_zero || (scaled > (A_W + RECIP_W)'(U_MAX))) begin
        magnitude = U_MAX;
      end else begin
        magnitude = U_W'(scaled);
      end
    end

    logic signed [U_W-1:0] magnitude_q;
    logic                  magnitude_neg;
    logic                  magnitude_locked;

    always_ff @(posedge clk) begin
      magnitude_q      <= magnitude;
      magnitude_neg    <= product_neg;
      magnitude_locked <= product_locked;
    end

    always_ff @(posedge clk) begin
      if (!magnitude_locked) begin
        u_value[b] <= '0;
      end else begin
        u_value[b] <= magnitude_neg ? -magnitude_q : magnitude_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u_tag   <= '0;
      u_tag_m <= '0;
      u_tag_q <= '0;
    end else begin
      u_tag.valid   <= recip_tag[RECIP_LAT-1].valid && !start;
      u_tag.slot    <= recip_tag[RECIP_LAT-1].slot;
      u_tag_m.valid <= u_tag.valid && !start;
      u_tag_m.slot  <= u_tag.slot;
      u_tag_q.valid <= u_tag_m.valid && !start;
      u_tag_q.slot  <= u_tag_m.slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Factor of each branch
  // ---------------------------------------------------------------------------
  entry_t push_entry;
  entry_t head;

  if (!RESPONSE) begin : g_grid
    logic signed [U_W-1:0] u_clamped   [NUM_BRANCHES][NUM_NOTCHES];
    logic        [    4:0] stage_valid;

    // Collect the three notches, each clamped to the grid limit
    always_ff @(posedge clk) begin
      if (u_tag_q.valid) begin
        for (int b = 0; b < NUM_BRANCHES; b++) begin
          logic signed [U_W-1:0] u;
          u = $signed(u_value[b]);
          u_clamped[b][u_tag_q.slot] <= (u > U_GRID) ? U_GRID : ((u < -U_GRID) ? -U_GRID : u);
        end
      end
    end

    // Stage 0 holds the collected notches of a carrier, stage 4 its factor
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid <= '0;
      end else begin
        stage_valid <= {stage_valid[3:0], u_tag_q.valid && (u_tag_q.slot == SLOT_W'(NUM_NOTCHES - 1))}
                     & {5{!start}};
      end
    end

    // (1 + j u0)(1 + j u1), then times (1 + j u2), a multiply stage and a sum stage each
    logic signed [     2*U_W-1:0] pair_product[NUM_BRANCHES];
    logic signed [    PAIR_W-1:0] pair_sum    [NUM_BRANCHES];
    logic signed [    PAIR_W-1:0] pair_re     [NUM_BRANCHES];
    logic signed [    PAIR_W-1:0] pair_im     [NUM_BRANCHES];
    logic signed [       U_W-1:0] third       [NUM_BRANCHES];
    logic signed [       U_W-1:0] third_q     [NUM_BRANCHES];
    logic signed [PAIR_W+U_W-1:0] im_third    [NUM_BRANCHES];
    logic signed [PAIR_W+U_W-1:0] re_third    [NUM_BRANCHES];
    logic signed [    PAIR_W-1:0] pair_re_q   [NUM_BRANCHES];
    logic signed [    PAIR_W-1:0] pair_im_q   [NUM_BRANCHES];

    // Two notches close together can take the factor past its range
    function automatic factor_t saturate(logic signed [PAIR_W+U_W:0] value);
      if (value > (PAIR_W + U_W + 1)'(FACTOR_MAX)) begin
        return FACTOR_MAX;
      end else if (value < -(PAIR_W + U_W + 1)'(FACTOR_MAX)) begin
        return -FACTOR_MAX;
      end
      return FACTOR_W'(value);
    endfunction

    always_ff @(posedge clk) begin
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        pair_product[b] <= u_clamped[b][0] * u_clamped[b][1];
        pair_sum[b] <= PAIR_W'(u_clamped[b][0]) + PAIR_W'(u_clamped[b][1]);
        third[b] <= u_clamped[b][2];

        pair_re[b] <= PAIR_W'(ONE_R) - PAIR_W'(pair_product[b] >>> U_FRAC);
        pair_im[b] <= pair_sum[b];
        third_q[b] <= third[b];

        im_third[b] <= pair_im[b] * third_q[b];
        re_third[b] <= pair_re[b] * third_q[b];
        pair_re_q[b] <= pair_re[b];
        pair_im_q[b] <= pair_im[b];

        push_entry[b][0] <= saturate(
            (PAIR_W + U_W + 1)'(pair_re_q[b]) - (PAIR_W + U_W + 1)'(im_third[b] >>> U_FRAC)
        );
        push_entry[b][1] <= saturate(
            (PAIR_W + U_W + 1)'(pair_im_q[b]) + (PAIR_W + U_W + 1)'(re_third[b] >>> U_FRAC)
        );
      end
    end

    assign push = stage_valid[4];

  end else begin : g_response
    // 1 / (1 + u^2) on a second reciprocal, one notch per cycle
    logic signed [2*U_W-1:0] square_product[NUM_BRANCHES];
    logic        [ SQ_W-1:0] square        [NUM_BRANCHES];
    slot_tag_t               square_tag    [           2];
    slot_tag_t               second_tag    [   RECIP_LAT];
    logic signed [  U_W-1:0] u_pipe        [ RECIP_LAT+2] [NUM_BRANCHES];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        square_tag <= '{default: '0};
        for (int i = 0; i < RECIP_LAT; i++) begin
          second_tag[i] <= '0;
        end
      end else begin
        square_tag[0].valid <= u_tag_q.valid && !start;
        square_tag[0].slot  <= u_tag_q.slot;
        square_tag[1].valid <= square_tag[0].valid && !start;
        square_tag[1].slot  <= square_tag[0].slot;
        second_tag[0].valid <= square_tag[1].valid && !start;
        second_tag[0].slot  <= square_tag[1].slot;
        for (int i = 1; i < RECIP_LAT; i++) begin
          second_tag[i].valid <= second_tag[i-1].valid && !start;
          second_tag[i].slot  <= second_tag[i-1].slot;
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        square_product[b] <= $signed(u_value[b]) * $signed(u_value[b]);
        square[b]         <= SQ_W'(square_product[b] >>> U_FRAC) + SQ_W'(1 << U_FRAC);
        u_pipe[0][b]      <= $signed(u_value[b]);
      end
      for (int i = 1; i < RECIP_LAT + 2; i++) begin
        u_pipe[i] <= u_pipe[i-1];
      end
    end

    factor_t                        q_value[NUM_BRANCHES];
    logic signed [         U_W-1:0] q_u    [NUM_BRANCHES];
    slot_tag_t                      q_tag;
    factor_t                        q_keep [NUM_BRANCHES];
    logic signed [FACTOR_W+U_W-1:0] uq     [NUM_BRANCHES];
    slot_tag_t                      uq_tag;
    factor_t                        single [NUM_BRANCHES] [NUM_NOTCHES][2];

    for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_second
      logic               zero;
      logic [SQ_LZ_W-1:0] lz;
      logic [RECIP_W-1:0] recip;

      scv_ch_recip #(
          .IN_W(SQ_W)
      ) u_recip (
          .clk      (clk),
          .in_value (square[b]),
          .out_zero (zero),
          .out_lz   (lz),
          .out_recip(recip)
      );

      // 1 + u^2 >= 1 keeps lz at 14 or less, so q = recip / 2^(15 - lz) <= 1
      always_ff @(posedge clk) begin
        q_value[b] <= zero ? FACTOR_W'(ONE_R) : FACTOR_W'(recip >> (5'd15 - 5'(lz)));
        q_u[b]     <= u_pipe[RECIP_LAT+1][b];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        q_tag  <= '0;
        uq_tag <= '0;
      end else begin
        q_tag.valid  <= second_tag[RECIP_LAT-1].valid && !start;
        q_tag.slot   <= second_tag[RECIP_LAT-1].slot;
        uq_tag.valid <= q_tag.valid && !start;
        uq_tag.slot  <= q_tag.slot;
      end
    end

    // 1 / (1 + j u) = q - j u q
    always_ff @(posedge clk) begin
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        uq[b]     <= q_value[b] * q_u[b];
        q_keep[b] <= q_value[b];
        if (uq_tag.valid) begin
          single[b][uq_tag.slot][0] <= q_keep[b];
          single[b][uq_tag.slot][1] <= -FACTOR_W'(uq[b] >>> U_FRAC);
        end
      end
    end

    // Product of the three responses, each at most 1 in magnitude, with a
    // multiply stage and a sum stage per complex product
    logic [4:0] stage_valid;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid <= '0;
      end else begin
        stage_valid <= {stage_valid[3:0], uq_tag.valid && (uq_tag.slot == SLOT_W'(NUM_NOTCHES - 1))}
                     & {5{!start}};
      end
    end

    typedef logic signed [2*FACTOR_W-1:0] wide_t;

    function automatic factor_t round_difference(wide_t a, wide_t b);
      return FACTOR_W'((a - b + (wide_t'(1) <<< (FACTOR_FRAC - 1))) >>> FACTOR_FRAC);
    endfunction

    wide_t   pair_part [NUM_BRANCHES][4];
    factor_t pair      [NUM_BRANCHES][2];
    factor_t third     [NUM_BRANCHES][2];
    factor_t third_q   [NUM_BRANCHES][2];
    wide_t   final_part[NUM_BRANCHES][4];

    always_ff @(posedge clk) begin
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        pair_part[b][0]  <= single[b][0][0] * single[b][1][0];
        pair_part[b][1]  <= single[b][0][1] * single[b][1][1];
        pair_part[b][2]  <= single[b][0][0] * single[b][1][1];
        pair_part[b][3]  <= single[b][0][1] * single[b][1][0];
        third[b]         <= single[b][2];

        pair[b][0]       <= round_difference(pair_part[b][0], pair_part[b][1]);
        pair[b][1]       <= round_difference(pair_part[b][2], -pair_part[b][3]);
        third_q[b]       <= third[b];

        final_part[b][0] <= pair[b][0] * third_q[b][0];
        final_part[b][1] <= pair[b][1] * third_q[b][1];
        final_part[b][2] <= pair[b][0] * third_q[b][1];
        final_part[b][3] <= pair[b][1] * third_q[b][0];

        push_entry[b][0] <= round_difference(final_part[b][0], final_part[b][1]);
        push_entry[b][1] <= round_difference(final_part[b][2], -final_part[b][3]);
      end
    end

    assign push = stage_valid[4];
  end

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  logic empty;
  logic full;

  scv_fifo #(
      .data_t(entry_t),
      .DEPTH (DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (start),
      .push     (push && !start),
      .push_data(push_entry),
      .pop      (pop),
      .head     (head),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  assign head_factor = head;

`ifndef SYNTHESIS
  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_radius_check
    for (genvar n = 0; n < NUM_NOTCHES; n++) begin : g_notch
      a_radius_range :
      assert property (@(posedge clk) disable iff (!rst_n)
        (start && rep_q[b][n].locked) |-> ((32'(1) << NOTCH_RADIUS_W) - 32'(rep_q[b][n].radius) <= EPS_MAX));
    end
  end

  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) issue |=> !issue [* SPACING - 1]);

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full);

  a_pop_filled :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty);

  a_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(inflight) + 32'(count) <= DEPTH);
`endif

endmodule
