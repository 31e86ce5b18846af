// Position of the continual-pilot centroid against the band centre, as a
// fraction of the distance between the half-band centroids that the phase
// slope is measured over, and the scale from the distance between the lowest
// and highest quarter-band centroids to N/2. We sum the carrier offsets of the
// pilots that the pilot pass actually reads, so a firmware-loaded list is
// followed, and after the pass one shift-and-subtract divider turns the sums
// into the ratio and then into the scale. Each reads 0 when a band it needs
// holds no pilot.
module scv_ps_centroid
  import scv_pkg::*;
  import scv_ps_pkg::*;
#(
    parameter int unsigned RATIO_FRAC = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                 clear,
    input logic                 in_valid,
    input logic [CARRIER_W-1:0] in_carrier,
    input logic [CARRIER_W-1:0] centre,
    input logic [CARRIER_W-1:0] quarter_low,
    input logic [CARRIER_W-1:0] quarter_high,
    input logic [          3:0] fft_bits,
    input logic                 start,

    output logic                         ready,
    output logic signed [RATIO_FRAC+1:0] ratio,
    output logic                         scale_ready,
    output logic        [RATIO_FRAC-1:0] scale
);

  localparam int unsigned OFFSET_W = CARRIER_W + 1;
  localparam int unsigned COUNT_W = LIST_W;
  localparam int unsigned SUM_W = OFFSET_W + COUNT_W;
  localparam int unsigned PROD_W = SUM_W + COUNT_W + 1;
  localparam int unsigned DEN_W = PROD_W + COUNT_W + 2;
  localparam int unsigned QUOT_W = RATIO_FRAC + 1;
  localparam int unsigned STEP_W = $clog2(2 * QUOT_W + 6);
  localparam int unsigned RATIO_END = 4 + QUOT_W;
  localparam int unsigned SCALE_END = RATIO_END + 1 + QUOT_W;

  // Carrier offsets of the pilots, by half band and outer quarter
  logic                       pilot_q;
  logic                       upper_q;
  logic                       bottom_q;
  logic                       top_q;
  logic signed [OFFSET_W-1:0] offset_q;
  logic        [ COUNT_W-1:0] lower_count;
  logic        [ COUNT_W-1:0] upper_count;
  logic        [ COUNT_W-1:0] total_count;
  logic        [ COUNT_W-1:0] bottom_count;
  logic        [ COUNT_W-1:0] top_count;
  logic signed [   SUM_W-1:0] lower_sum;
  logic signed [   SUM_W-1:0] upper_sum;
  logic signed [   SUM_W-1:0] bottom_sum;
  logic signed [   SUM_W-1:0] top_sum;

  always_ff @(posedge clk) begin
    upper_q  <= in_carrier > centre;
    bottom_q <= in_carrier <= quarter_low;
    top_q    <= in_carrier > quarter_high;
    offset_q <= $signed({1'b0, in_carrier}) - $signed({1'b0, centre});
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pilot_q      <= 1'b0;
      lower_count  <= '0;
      upper_count  <= '0;
      total_count  <= '0;
      bottom_count <= '0;
      top_count    <= '0;
      lower_sum    <= '0;
      upper_sum    <= '0;
      bottom_sum   <= '0;
      top_sum      <= '0;
    end else begin
      pilot_q <= in_valid && !clear;
      if (clear) begin
        lower_count  <= '0;
        upper_count  <= '0;
        total_count  <= '0;
        bottom_count <= '0;
        top_count    <= '0;
        lower_sum    <= '0;
        upper_sum    <= '0;
        bottom_sum   <= '0;
        top_sum      <= '0;
      end else if (pilot_q) begin
        if (bottom_q) begin
          bottom_count <= bottom_count + 1'b1;
          bottom_sum   <= bottom_sum + SUM_W'(offset_q);
        end
        if (top_q) begin
          top_count <= top_count + 1'b1;
          top_sum   <= top_sum + SUM_W'(offset_q);
        end
        total_count <= total_count + 1'b1;
        if (upper_q) begin
          upper_count <= upper_count + 1'b1;
          upper_sum   <= upper_sum + SUM_W'(offset_q);
        end else begin
          lower_count <= lower_count + 1'b1;
          lower_sum   <= lower_sum + SUM_W'(offset_q);
        end
      end
    end
  end

  // Numerators and denominators
  // With n pilots, of which n_l below and n_u above the centre, and offset
  // sums s_l and s_u, the ratio is (s_l + s_u) n_l n_u / (n (s_u n_l - s_l n_u)).
  // The outer quarters with n_b and n_t pilots and sums s_b and s_t give the
  // scale N/(2 (T - B)) as N n_b n_t / (2 (s_t n_b - s_b n_t)). One product
  // per stage keeps every stage within the cycle.
  logic signed [COUNT_W:0] lower_n;
  logic signed [COUNT_W:0] upper_n;
  logic signed [COUNT_W:0] total_n;
  logic signed [COUNT_W:0] bottom_n;
  logic signed [COUNT_W:0] top_n;

  assign lower_n  = $signed({1'b0, lower_count});
  assign upper_n  = $signed({1'b0, upper_count});
  assign total_n  = $signed({1'b0, total_count});
  assign bottom_n = $signed({1'b0, bottom_count});
  assign top_n    = $signed({1'b0, top_count});

  logic signed [   SUM_W:0] offset_total;
  logic signed [PROD_W-1:0] upper_cross;
  logic signed [PROD_W-1:0] lower_cross;
  logic signed [  PROD_W:0] spread;
  logic signed [  PROD_W:0] partial;
  logic signed [ DEN_W-1:0] numerator;
  logic signed [ DEN_W-1:0] denominator;
  logic signed [PROD_W-1:0] top_cross;
  logic signed [PROD_W-1:0] bottom_cross;
  logic signed [  PROD_W:0] outer_spread;
  logic signed [ DEN_W-1:0] outer_product;

  // Division
  logic        [STEP_W-1:0] step;
  logic                     busy;
  logic                     negative;
  logic        [   DEN_W:0] remainder;
  logic        [   DEN_W:0] divisor;
  logic        [QUOT_W-1:0] quotient;
  logic        [   DEN_W:0] difference;
  logic                     quotient_bit;

  assign difference   = remainder - divisor;
  assign quotient_bit = !difference[DEN_W];

  always_ff @(posedge clk) begin
    offset_total  <= (SUM_W + 1)'(lower_sum) + (SUM_W + 1)'(upper_sum);
    upper_cross   <= upper_sum * lower_n;
    lower_cross   <= lower_sum * upper_n;
    spread        <= (PROD_W + 1)'(upper_cross) - (PROD_W + 1)'(lower_cross);
    partial       <= offset_total * lower_n;
    denominator   <= spread * total_n;
    numerator     <= partial * upper_n;
    top_cross     <= top_sum * bottom_n;
    bottom_cross  <= bottom_sum * top_n;
    outer_spread  <= (PROD_W + 1)'(top_cross) - (PROD_W + 1)'(bottom_cross);
    outer_product <= bottom_n * top_n;
  end

  logic dividing;
  assign dividing = (32'(step) >= 4 && 32'(step) < RATIO_END)
                 || (32'(step) > RATIO_END && 32'(step) < SCALE_END);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step        <= '0;
      busy        <= 1'b0;
      ready       <= 1'b0;
      scale_ready <= 1'b0;
      negative    <= 1'b0;
      remainder   <= '0;
      divisor     <= '0;
      quotient    <= '0;
      ratio       <= '0;
      scale       <= '0;
    end else if (clear) begin
      busy        <= 1'b0;
      ready       <= 1'b0;
      scale_ready <= 1'b0;
    end else if (start) begin
      step        <= '0;
      busy        <= 1'b1;
      ready       <= 1'b0;
      scale_ready <= 1'b0;
    end else if (busy) begin
      step <= step + 1'b1;

      // The sums are final at the start, and the products three cycles later
      if (32'(step) == 3) begin
        negative  <= numerator[DEN_W-1];
        remainder <= numerator[DEN_W-1] ? (DEN_W + 1)'(-numerator) : (DEN_W + 1)'(numerator);
        divisor   <= (DEN_W + 1)'(denominator);
        quotient  <= '0;
      end

      // One quotient bit per cycle, the remainder stays below twice the divisor
      if (dividing) begin
        remainder <= (quotient_bit ? difference : remainder) << 1;
        quotient  <= {quotient[QUOT_W-2:0], quotient_bit};
      end

      // The outer spread is positive whenever both outer quarters hold a
      // pilot. Its divisor is eight times the spread, so the quotient is
      // scale / 4.
      if (32'(step) == RATIO_END) begin
        ready <= 1'b1;
        if (divisor == '0) begin
          ratio <= '0;
        end else begin
          ratio <= negative ? -(RATIO_FRAC + 2)'(quotient) : (RATIO_FRAC + 2)'(quotient);
        end
        remainder <= (DEN_W + 1)'(outer_product) << fft_bits;
        divisor   <= (DEN_W + 1)'(outer_spread) << 3;
        quotient  <= '0;
      end

      // The quotient bits below its top one are the scale with RATIO_FRAC - 2
      // fraction bits, and a scale of four or more saturates
      if (32'(step) == SCALE_END) begin
        busy        <= 1'b0;
        scale_ready <= 1'b1;
        if (divisor == '0) begin
          scale <= '0;
        end else if (quotient[QUOT_W-1]) begin
          scale <= '1;
        end else begin
          scale <= quotient[QUOT_W-2:0];
        end
      end
    end
  end

`ifndef SYNTHESIS
  // The centroid lies between the half-band centroids, so the ratio stays within one
  localparam logic signed [RATIO_FRAC+1:0] RATIO_ONE = (RATIO_FRAC + 2)'(1) <<< RATIO_FRAC;

  a_ratio_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ready |-> (ratio <= RATIO_ONE) && (ratio >= -RATIO_ONE));

  a_start_settled :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !pilot_q);

  a_scale_after_ratio :
  assert property (@(posedge clk) disable iff (!rst_n) scale_ready |-> ready);
`endif

endmodule
