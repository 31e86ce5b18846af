// Frequency interpolator for one branch: real coefficients over the taps of
// the pilot grid. A cell comes at most every four cycles, so we take two taps
// per cycle on two multipliers per component and accumulate over four cycles.
// The estimate is ready FI_TAPS/2 + 3 cycles after start, and taps and
// coefficients must stay put for the four cycles from start.
module scv_ch_fir
  import scv_pkg::*;
  import scv_fi_coeff_pkg::*;
#(
    localparam int unsigned STEPS = FI_TAPS / 2
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     start,
    input  scv_chan_val_t [FI_TAPS-1:0]              taps,
    input  logic          [FI_TAPS-1:0][COEFF_W-1:0] coeff,
    output scv_chan_val_t                            h
);

  localparam int unsigned PROD_W = CHAN_W + COEFF_W;
  localparam int unsigned SUM_W = PROD_W + 3;
  localparam int unsigned STEP_W = $clog2(STEPS);

  // Step through the tap pairs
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

  // Products of one tap pair
  logic signed [PROD_W-1:0] prod_re    [2];
  logic signed [PROD_W-1:0] prod_im    [2];
  logic                     prod_valid;
  logic                     prod_first;
  logic                     prod_last;

  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      prod_re[i] <= taps[2*step+i].re * $signed(coeff[2*step+i]);
      prod_im[i] <= taps[2*step+i].im * $signed(coeff[2*step+i]);
    end
    prod_first <= (step == '0);
    prod_last  <= (32'(step) == STEPS - 1);
  end

  // Pair sum, then the accumulator
  logic signed [SUM_W-1:0] pair_re;
  logic signed [SUM_W-1:0] pair_im;
  logic                    pair_valid;
  logic                    pair_first;
  logic                    pair_last;
  logic signed [SUM_W-1:0] total_re;
  logic signed [SUM_W-1:0] total_im;
  logic                    total_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid <= 1'b0;
      pair_valid <= 1'b0;
      total_done <= 1'b0;
    end else begin
      prod_valid <= step_valid;
      pair_valid <= prod_valid;
      total_done <= pair_valid && pair_last;
    end
  end

  always_ff @(posedge clk) begin
    pair_re    <= SUM_W'(prod_re[0]) + SUM_W'(prod_re[1]);
    pair_im    <= SUM_W'(prod_im[0]) + SUM_W'(prod_im[1]);
    pair_first <= prod_first;
    pair_last  <= prod_last;
    if (pair_valid) begin
      if (pair_first) begin
        total_re <= pair_re + (SUM_W'(1) <<< (COEFF_FRAC - 1));
        total_im <= pair_im + (SUM_W'(1) <<< (COEFF_FRAC - 1));
      end else begin
        total_re <= total_re + pair_re;
        total_im <= total_im + pair_im;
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

  a_done_after_last_pair :
  assert property (@(posedge clk) disable iff (!rst_n) total_done |-> $past(
      pair_valid && pair_last
  ));
`endif

endmodule
