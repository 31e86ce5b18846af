// Reciprocal of an unsigned value by a 64-entry seed and one Newton step,
// six cycles from the value to the result
module scv_ch_recip #(
    parameter  int unsigned IN_W    = 25,
    localparam int unsigned LZ_W    = $clog2(IN_W + 1),
    localparam int unsigned RECIP_W = 18
) (
    input  logic               clk,
    input  logic [   IN_W-1:0] in_value,
    output logic               out_zero,
    output logic [   LZ_W-1:0] out_lz,
    output logic [RECIP_W-1:0] out_recip
);

  localparam int unsigned MANT_W = 17;
  localparam int unsigned MANT_FRAC = MANT_W - 1;
  localparam int unsigned RECIP_FRAC = RECIP_W - 1;
  localparam int unsigned SEED_INDEX_W = 6;
  localparam int unsigned SEEDS = 1 << SEED_INDEX_W;
  localparam int unsigned PROD_W = MANT_W + RECIP_W;

  // 1/m at the middle of each mantissa interval, m = 1 + (i + 0.5) / 64, Q1.17
  typedef logic [SEEDS-1:0][RECIP_W-1:0] seed_table_t;

  function automatic seed_table_t seed_table();
    seed_table_t table_out;
    for (int i = 0; i < int'(SEEDS); i++) begin
      longint unsigned divisor;
      divisor = 2 * SEEDS + 2 * i + 1;
      table_out[i] = RECIP_W'(((longint'(1) << (RECIP_FRAC + SEED_INDEX_W + 2)) + divisor) / (2 * divisor));
    end
    return table_out;
  endfunction

  localparam seed_table_t SEED = seed_table();

  // Leading-one detect
  logic [IN_W-1:0] value_1;
  logic [LZ_W-1:0] lz_1;
  logic [LZ_W-1:0] lz_comb;

  always_comb begin
    lz_comb = LZ_W'(IN_W);
    for (int i = 0; i < int'(IN_W); i++) begin
      if (in_value[i]) begin
        lz_comb = LZ_W'(int'(IN_W) - 1 - i);
      end
    end
  end

  always_ff @(posedge clk) begin
    value_1 <= in_value;
    lz_1    <= lz_comb;
  end

  // Normalize
  // The bits below the mantissa are dropped, so IN_W must be at least MANT_W
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  IN_W-1:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MANT_W-1:0] mant_2;
  logic [  LZ_W-1:0] lz_2;
  logic              zero_2;

  assign shifted = value_1 << lz_1;

  always_ff @(posedge clk) begin
    mant_2 <= shifted[IN_W-1-:MANT_W];
    lz_2   <= lz_1;
    zero_2 <= (lz_1 == LZ_W'(IN_W));
  end

  // Seed
  logic [RECIP_W-1:0] seed_3;
  logic [ MANT_W-1:0] mant_3;
  logic [   LZ_W-1:0] lz_3;
  logic               zero_3;

  always_ff @(posedge clk) begin
    seed_3 <= SEED[mant_2[MANT_FRAC-1-:SEED_INDEX_W]];
    mant_3 <= mant_2;
    lz_3   <= lz_2;
    zero_3 <= zero_2;
  end

  // m r, close to one
  logic [ PROD_W-1:0] product_4;
  logic [RECIP_W-1:0] seed_4;
  logic [   LZ_W-1:0] lz_4;
  logic               zero_4;

  always_ff @(posedge clk) begin
    product_4 <= mant_3 * seed_3;
    seed_4    <= seed_3;
    lz_4      <= lz_3;
    zero_4    <= zero_3;
  end

  // 2 - m r
  logic [RECIP_W+1:0] scaled;
  logic [RECIP_W-1:0] error_5;
  logic [RECIP_W-1:0] seed_5;
  logic [   LZ_W-1:0] lz_5;
  logic               zero_5;

  assign scaled = (RECIP_W + 2)'(product_4 >> MANT_FRAC);

  always_ff @(posedge clk) begin
    error_5 <= RECIP_W'(((RECIP_W + 2)'(2) << RECIP_FRAC) - scaled);
    seed_5  <= seed_4;
    lz_5    <= lz_4;
    zero_5  <= zero_4;
  end

  // r (2 - m r)
  logic [2*RECIP_W-1:0] refined;

  assign refined = seed_5 * error_5;

  always_ff @(posedge clk) begin
    out_recip <= RECIP_W'(refined >> RECIP_FRAC);
    out_lz    <= lz_5;
    out_zero  <= zero_5;
  end

endmodule
