// Frequency interpolator for one branch: real coefficients over the taps of
// the pilot grid. A cell comes at most every four cycles, so we take LANES
// taps per cycle on LANES multipliers per component and accumulate over
// FI_TAPS / LANES cycles. A mirrored row reads the stored coefficients in
// reverse tap order. The estimate is ready STEPS + 4 cycles after start, and
// taps, coefficients and the mirror flag must stay put from start on until
// the last step has read them.
module scv_ch_fir
  import scv_pkg::*;
  import scv_fi_coeff_pkg::*;
#(
    parameter  int unsigned LANES = 4,
    localparam int unsigned STEPS = FI_TAPS / LANES
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     start,
    input  logic                                     mirror,
    input  scv_chan_val_t [FI_TAPS-1:0]              taps,
    input  logic          [FI_TAPS-1:0][COEFF_W-1:0] coeff,
    output scv_chan_val_t                            h
);

  localparam int unsigned PROD_W = CHAN_W + COEFF_W;
  localparam int unsigned SUM_W = PROD_W + $clog2(FI_TAPS) + 1;
  localparam int unsigned STEP_W = (STEPS > 1) ? $clog2(STEPS) : 1;
  localparam int unsigned TAP_W = $clog2(FI_TAPS);

  // Step through the tap groups
  logic [ STEPS-2:0] running;
  logic [STEP_W-1:0] step;
  logic              step_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= '0;
    end else begin
      running <= {running[STEPS-3:0], start};
    end
  end

  always_comb begin
    step = '0;
    for (int i = 0; i < STEPS - 1; i++) begin
      if (running[i]) begin
        step = STEP_W'(i + 1);
      end
    end
    step_valid = start || (running != '0);
  end

  // Products of one tap group
  logic signed [PROD_W-1:0] prod_re    [LANES];
  logic signed [PROD_W-1:0] prod_im    [LANES];
  logic                     prod_valid;
  logic                     prod_first;
  logic                     prod_last;

  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      logic [TAP_W-1:0] tap;
      logic [TAP_W-1:0] entry;
      tap   = TAP_W'(LANES * 32'(step) + i);
      entry = mirror ? TAP_W'(FI_TAPS - 1) - tap : tap;
      prod_re[i] <= taps[tap].re * $signed(coeff[entry]);
      prod_im[i] <= taps[tap].im * $signed(coeff[entry]);
    end
    prod_first <= (step == '0);
    prod_last  <= (32'(step) == STEPS - 1);
  end

  // Pair sums, the group sum, then the accumulator
  logic signed [SUM_W-1:0] pair_re     [LANES/2];
  logic signed [SUM_W-1:0] pair_im     [LANES/2];
  logic                    pair_valid;
  logic                    pair_first;
  logic                    pair_last;
  logic signed [SUM_W-1:0] group_re;
  logic signed [SUM_W-1:0] group_im;
  logic                    group_valid;
  logic                    group_first;
  logic                    group_last;
  logic signed [SUM_W-1:0] total_re;
  logic signed [SUM_W-1:0] total_im;
  logic                    total_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid  <= 1'b0;
      pair_valid  <= 1'b0;
      group_valid <= 1'b0;
      total_done  <= 1'b0;
    end else begin
      prod_valid  <= step_valid;
      pair_valid  <= prod_valid;
      group_valid <= pair_valid;
      total_done  <= group_valid && group_last;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES / 2; i++) begin
      pair_re[i] <= SUM_W'(prod_re[2*i]) + SUM_W'(prod_re[2*i+1]);
      pair_im[i] <= SUM_W'(prod_im[2*i]) + SUM_W'(prod_im[2*i+1]);
    end
    pair_first  <= prod_first;
    pair_last   <= prod_last;
    group_re    <= pair_re[0] + pair_re[1];
    group_im    <= pair_im[0] + pair_im[1];
    group_first <= pair_first;
    group_last  <= pair_last;
    if (group_valid) begin
      if (group_first) begin
        total_re <= group_re + (SUM_W'(1) <<< (COEFF_FRAC - 1));
        total_im <= group_im + (SUM_W'(1) <<< (COEFF_FRAC - 1));
      end else begin
        total_re <= total_re + group_re;
        total_im <= total_im + group_im;
      end
    end
  end

  // Scale and saturate
  // The fraction below COEFF_FRAC was consumed by the rounding constant
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [CHAN_W-1:0] saturate(logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-COEFF_FRAC-1:0] scaled;
    scaled = value[SUM_W-1:COEFF_FRAC];
    if (scaled > (SUM_W - COEFF_FRAC)'((1 << (CHAN_W - 1)) - 1)) begin
      return CHAN_W'((1 << (CHAN_W - 1)) - 1);
    end else if (scaled < -(SUM_W - COEFF_FRAC)'(1 << (CHAN_W - 1))) begin
      return -CHAN_W'(1 << (CHAN_W - 1));
    end
    return CHAN_W'(scaled);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (total_done) begin
      h.re <= saturate(total_re);
      h.im <= saturate(total_im);
    end
  end

`ifndef SYNTHESIS
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !start [* (STEPS - 1)]);

  a_done_after_last_group :
  assert property (@(posedge clk) disable iff (!rst_n) total_done |-> $past(
      group_valid && group_last
  ));
`endif

endmodule
