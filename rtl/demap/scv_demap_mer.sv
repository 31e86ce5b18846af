// MER of one symbol in 1/16 dB from its signal and error sums
//
// Both sums go through a leading-one detect and a 128-entry log2 table, and
// the difference of the logs is scaled by 160 log10(2). One symbol can enter
// every cycle, and the result leaves MER_LATENCY cycles later.
module scv_demap_mer
  import scv_pkg::*;
  import scv_demap_log_pkg::*;
#(
    parameter int unsigned SIGNAL_W = 24,
    parameter int unsigned ERROR_W = 42,
    parameter int unsigned ERROR_FRAC = 16,
    parameter type result_t = scv_mer_result_t
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic    [SYM_CNT_W-1:0] in_count,
    input  logic    [ SIGNAL_W-1:0] in_signal,
    input  logic    [  ERROR_W-1:0] in_error,
    output result_t                 result
);

  localparam int unsigned SIGNAL_LZ_W = $clog2(SIGNAL_W + 1);
  localparam int unsigned ERROR_LZ_W = $clog2(ERROR_W + 1);
  localparam int unsigned LOG_W = LOG_FRAC + 8;
  localparam int unsigned DB_SCALE_FRAC = 10;
  // 160 log10(2) in Q6.10, in 1/16 dB per unit of log2
  localparam logic [15:0] DB_SCALE = 16'd49321;
  localparam int unsigned DB_PROD_W = LOG_W + 17;
  localparam int unsigned DB_SHIFT = LOG_FRAC + DB_SCALE_FRAC;
  localparam int unsigned SUM_OUT_FRAC = 8;
  localparam int unsigned STAGES = 5;

  function automatic int leading_zeros(input logic [ERROR_W-1:0] value, input int width);
    int zeros;
    zeros = width;
    for (int i = 0; i < width; i++) begin
      if (value[i]) begin
        zeros = width - 1 - i;
      end
    end
    return zeros;
  endfunction

  logic [STAGES:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], in_valid};
    end
  end

  // Leading-one detect
  logic [  SIGNAL_W-1:0] signal_1;
  logic [   ERROR_W-1:0] error_1;
  logic [SIGNAL_LZ_W-1:0] signal_lz_1;
  logic [ ERROR_LZ_W-1:0] error_lz_1;
  logic [ SYM_CNT_W-1:0] count_1;

  always_ff @(posedge clk) begin
    signal_1    <= in_signal;
    error_1     <= in_error;
    signal_lz_1 <= SIGNAL_LZ_W'(leading_zeros(ERROR_W'(in_signal), SIGNAL_W));
    error_lz_1  <= ERROR_LZ_W'(leading_zeros(in_error, ERROR_W));
    count_1     <= in_count;
  end

  // Normalize to the table index
  logic [LOG_INDEX_W-1:0] signal_index_2;
  logic [LOG_INDEX_W-1:0] error_index_2;
  logic [SIGNAL_LZ_W-1:0] signal_lz_2;
  logic [ ERROR_LZ_W-1:0] error_lz_2;
  logic                   signal_zero_2;
  logic                   error_zero_2;
  logic [   SIGNAL_W-1:0] signal_2;
  logic [    ERROR_W-1:0] error_2;
  logic [  SYM_CNT_W-1:0] count_2;
  // Only the bits after the leading one index the table
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   SIGNAL_W-1:0] signal_norm;
  logic [    ERROR_W-1:0] error_norm;
  /* verilator lint_on UNUSEDSIGNAL */

  assign signal_norm = signal_1 << signal_lz_1;
  assign error_norm  = error_1 << error_lz_1;

  always_ff @(posedge clk) begin
    signal_index_2 <= signal_norm[SIGNAL_W-2-:LOG_INDEX_W];
    error_index_2  <= error_norm[ERROR_W-2-:LOG_INDEX_W];
    signal_lz_2    <= signal_lz_1;
    error_lz_2     <= error_lz_1;
    signal_zero_2  <= (signal_1 == '0);
    error_zero_2   <= (error_1 == '0);
    signal_2       <= signal_1;
    error_2        <= error_1;
    count_2        <= count_1;
  end

  // Table lookup
  logic [   LOG_FRAC-1:0] signal_frac_3;
  logic [   LOG_FRAC-1:0] error_frac_3;
  logic [SIGNAL_LZ_W-1:0] signal_lz_3;
  logic [ ERROR_LZ_W-1:0] error_lz_3;
  logic                   signal_zero_3;
  logic                   error_zero_3;
  logic [   SIGNAL_W-1:0] signal_3;
  logic [    ERROR_W-1:0] error_3;
  logic [  SYM_CNT_W-1:0] count_3;

  scv_rom #(
      .DEPTH   (1 << LOG_INDEX_W),
      .WIDTH   (LOG_FRAC),
      .CONTENTS(LOG2_FRAC)
  ) u_signal_log (
      .clk  (clk),
      .en   (1'b1),
      .addr (signal_index_2),
      .rdata(signal_frac_3)
  );

  scv_rom #(
      .DEPTH   (1 << LOG_INDEX_W),
      .WIDTH   (LOG_FRAC),
      .CONTENTS(LOG2_FRAC)
  ) u_error_log (
      .clk  (clk),
      .en   (1'b1),
      .addr (error_index_2),
      .rdata(error_frac_3)
  );

  always_ff @(posedge clk) begin
    signal_lz_3   <= signal_lz_2;
    error_lz_3    <= error_lz_2;
    signal_zero_3 <= signal_zero_2;
    error_zero_3  <= error_zero_2;
    signal_3      <= signal_2;
    error_3       <= error_2;
    count_3       <= count_2;
  end

  // Log difference in Q.12
  // log2(signal) = SIGNAL_W-1-lz + frac, log2(error) = ERROR_W-1-lz + frac - ERROR_FRAC
  localparam int LOG_BIAS = int'(SIGNAL_W) - int'(ERROR_W) + int'(ERROR_FRAC);

  logic signed [    LOG_W-1:0] log_diff_4;
  logic                        signal_zero_4;
  logic                        error_zero_4;
  logic        [ SIGNAL_W-1:0] signal_4;
  logic        [  ERROR_W-1:0] error_4;
  logic        [SYM_CNT_W-1:0] count_4;
  logic signed [    LOG_W-1:0] whole_diff;

  assign whole_diff = LOG_W'(signed'(int'(error_lz_3) - int'(signal_lz_3) + LOG_BIAS));

  always_ff @(posedge clk) begin
    log_diff_4    <= (whole_diff <<< LOG_FRAC) + LOG_W'(signal_frac_3) - LOG_W'(error_frac_3);
    signal_zero_4 <= signal_zero_3;
    error_zero_4  <= error_zero_3;
    signal_4      <= signal_3;
    error_4       <= error_3;
    count_4       <= count_3;
  end

  // Scale to 1/16 dB
  logic signed [DB_PROD_W-1:0] db_prod_5;
  logic                        signal_zero_5;
  logic                        error_zero_5;
  logic        [ SIGNAL_W-1:0] signal_5;
  logic        [  ERROR_W-1:0] error_5;
  logic        [SYM_CNT_W-1:0] count_5;

  always_ff @(posedge clk) begin
    db_prod_5     <= DB_PROD_W'(log_diff_4) * DB_PROD_W'($signed({1'b0, DB_SCALE}));
    signal_zero_5 <= signal_zero_4;
    error_zero_5  <= error_zero_4;
    signal_5      <= signal_4;
    error_5       <= error_4;
    count_5       <= count_4;
  end

  // Round, clamp and publish
  logic signed [DB_PROD_W-1:0] db_round;

  localparam logic signed [DB_PROD_W-1:0] DB_MAX = DB_PROD_W'(16'hFFFF);

  assign db_round = (db_prod_5 + (DB_PROD_W'(1) <<< (DB_SHIFT - 1))) >>> DB_SHIFT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result <= '0;
    end else begin
      result.valid <= valid_q[5];
      if (valid_q[5]) begin
        result.count  <= count_5;
        result.signal <= 32'(signal_5) << SUM_OUT_FRAC;
        if ((error_5 >> (ERROR_FRAC - SUM_OUT_FRAC)) > ERROR_W'(32'hFFFF_FFFF)) begin
          result.error <= '1;
        end else begin
          result.error <= 32'(error_5 >> (ERROR_FRAC - SUM_OUT_FRAC));
        end
        if (signal_zero_5 || db_round < 0) begin
          result.mer_db <= '0;
        end else if (error_zero_5 || db_round > DB_MAX) begin
          result.mer_db <= '1;
        end else begin
          result.mer_db <= 16'(db_round);
        end
      end
    end
  end

endmodule
