// Digital AGC measurement and tuner gain word for one branch
//
// The mean power of the sample (I^2 + Q^2 at zero IF, I^2 at low IF) is
// measured over blocks of 256 samples in 12-bit ADC units and compared with
// (agc_target x 8)^2. The error, shifted
// right by agc_shift, moves an accumulator whose top GAIN_W bits are the gain
// word, so more gain is asked for while the level is below the target. The
// word starts at mid-scale and holds while the receiver is disabled, and
// saturated marks a block that clipped with the word at either end. Once the
// level is within 1/16 of the target power the word holds until two blocks
// in a row miss the target by more than 1/4 on the same side.
module scv_front_agc
  import scv_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    // Only the AGC fields of the configuration are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  scv_cfg_t                  cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      enable,
    input  logic                      in_valid,
    input  logic     [2*SAMPLE_W-1:0] in_square_re,
    input  logic     [2*SAMPLE_W-1:0] in_square_im,
    input  logic                      in_clip,
    output logic     [    GAIN_W-1:0] agc_word,
    output logic                      saturated
);

  localparam int unsigned BLOCK_LOG2 = 8;
  localparam int unsigned WORD_FRAC = 6;
  localparam int unsigned ACC_W = GAIN_W + WORD_FRAC;
  localparam int unsigned SQUARE_W = 2 * ADC_W;
  localparam int unsigned POWER_SUM_W = SQUARE_W + BLOCK_LOG2 + 1;
  localparam int unsigned ERROR_W = SQUARE_W + 2;
  localparam int unsigned SUM_W = ERROR_W + 1;
  localparam int unsigned ADC_SHIFT = SAMPLE_W - ADC_W;
  localparam logic [ACC_W-1:0] ACC_MAX = '1;
  localparam logic [ACC_W-1:0] ACC_RESET = ACC_W'(1) << (ACC_W - 1);
  localparam logic [GAIN_W-1:0] WORD_MAX = '1;

  // Stage 1: sample power in ADC units. The squares come from the branch at
  // sample scale, which is 2^8 above ADC scale. At zero IF both components
  // count, so each sits 3 dB below the target and Gaussian peaks of an
  // adjacent channel clip less often.
  logic [SQUARE_W:0] power_1;
  logic              clip_1;
  logic [       1:1] stage_valid;
  logic [SQUARE_W:0] square_sum;

  assign square_sum = (SQUARE_W + 1)'(in_square_re >> (2 * ADC_SHIFT))
      + (SQUARE_W + 1)'(in_square_im >> (2 * ADC_SHIFT));

  always_ff @(posedge clk) begin
    if (in_valid) begin
      power_1 <= cfg.input_zif ? square_sum : (SQUARE_W + 1)'(in_square_re >> (2 * ADC_SHIFT));
      clip_1  <= in_clip;
    end
  end

  // Target power, (agc_target x 8)^2, and the hold band around it
  logic        [SQUARE_W-1:0] target_power;
  logic signed [ ERROR_W-1:0] hold_enter;
  logic signed [ ERROR_W-1:0] hold_leave;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_power <= '0;
      hold_enter   <= '0;
      hold_leave   <= '0;
    end else begin
      target_power <= SQUARE_W'(cfg.agc_target * cfg.agc_target) << 6;
      hold_enter   <= signed'(ERROR_W'(target_power >> 4));
      hold_leave   <= signed'(ERROR_W'(target_power >> 2));
    end
  end

  // Block accumulation and loop update
  logic        [POWER_SUM_W-1:0] power_sum;
  logic        [ BLOCK_LOG2-1:0] block_count;
  logic                          block_clip;
  logic                          block_done;
  logic        [     SQUARE_W:0] block_power;
  logic                          block_clipped;
  logic signed [    ERROR_W-1:0] error_4;
  logic                          update_4;
  logic signed [    ERROR_W-1:0] step_5;
  logic                          update_5;
  logic                          near_5;
  logic                          high_5;
  logic                          low_5;
  logic                          high_last;
  logic                          low_last;
  logic                          leave;
  logic                          hold;
  logic                          clipped_4;
  logic                          clipped_5;
  logic        [      ACC_W-1:0] gain_acc;
  logic signed [      SUM_W-1:0] gain_sum;
  logic                          update_6;
  logic                          clipped_6;
  logic        [      ACC_W-1:0] gain_next;

  always_comb begin
    if (gain_sum < 0) begin
      gain_next = '0;
    end else if (gain_sum > signed'(SUM_W'(ACC_MAX))) begin
      gain_next = ACC_MAX;
    end else begin
      gain_next = ACC_W'(gain_sum);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid   <= '0;
      power_sum     <= '0;
      block_count   <= '0;
      block_clip    <= 1'b0;
      block_done    <= 1'b0;
      block_clipped <= 1'b0;
      update_4      <= 1'b0;
      clipped_4     <= 1'b0;
      update_5      <= 1'b0;
      high_last     <= 1'b0;
      low_last      <= 1'b0;
      hold          <= 1'b0;
      clipped_5     <= 1'b0;
      update_6      <= 1'b0;
      clipped_6     <= 1'b0;
      gain_acc      <= ACC_RESET;
      saturated     <= 1'b0;
    end else begin
      stage_valid <= in_valid;

      // Stage 3: accumulate a block
      block_done  <= 1'b0;
      if (!enable) begin
        power_sum   <= '0;
        block_count <= '0;
        block_clip  <= 1'b0;
      end else if (stage_valid[1]) begin
        if (block_count == '1) begin
          block_clipped <= block_clip || clip_1;
          block_done    <= 1'b1;
          power_sum     <= '0;
          block_clip    <= 1'b0;
        end else begin
          power_sum  <= power_sum + POWER_SUM_W'(power_1);
          block_clip <= block_clip || clip_1;
        end
        block_count <= block_count + 1'b1;
      end

      // Stage 4: error against the target
      update_4  <= block_done;
      clipped_4 <= block_clipped;

      // Stage 5: loop gain
      update_5  <= update_4;
      clipped_5 <= clipped_4;

      // Hold band
      // The power of a 256-sample block scatters by about 10 %, and a word that
      // follows it moves the tuner gain inside every FFT window, which costs
      // more MER than a level error of up to 1 dB. A single outlying block
      // therefore never releases the hold.
      if (!enable) begin
        hold      <= 1'b0;
        high_last <= 1'b0;
        low_last  <= 1'b0;
      end else if (update_5) begin
        hold      <= hold ? !leave : near_5;
        high_last <= high_5;
        low_last  <= low_5;
      end

      // Stage 6: loop sum
      update_6  <= update_5;
      clipped_6 <= clipped_5;

      // Stage 7: gain word, clamped at both ends
      if (update_6) begin
        gain_acc <= gain_next;
        saturated <= clipped_6 && ((gain_next[ACC_W-1-:GAIN_W] == '0)
            || (gain_next[ACC_W-1-:GAIN_W] == WORD_MAX));
      end
    end
  end

  // Block level, error, loop gain and loop sum, each qualified by its update
  // strobe, so they carry no reset
  always_ff @(posedge clk) begin
    if (enable && stage_valid[1] && block_count == '1) begin
      block_power <= (SQUARE_W + 1)'((power_sum + POWER_SUM_W'(power_1)) >> BLOCK_LOG2);
    end
    if (block_done) begin
      error_4 <= signed'(ERROR_W'(target_power)) - signed'(ERROR_W'(block_power));
    end
    if (update_4) begin
      step_5 <= error_4 >>> cfg.agc_shift;
      near_5 <= (error_4 < hold_enter) && (error_4 > -hold_enter);
      high_5 <= (error_4 < -hold_leave);
      low_5  <= (error_4 > hold_leave);
    end
    if (update_5) begin
      gain_sum <= signed'(SUM_W'(gain_acc)) + ((hold && !leave) ? '0 : SUM_W'(step_5));
    end
  end

  assign leave    = (high_5 && high_last) || (low_5 && low_last);
  assign agc_word = gain_acc[ACC_W-1-:GAIN_W];

`ifndef SYNTHESIS
  // Checks start once the reset has been released. A flop is used instead of
  // the reset net itself, which Verilator would report as a synchronous use.
  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  a_one_update_per_block :
  assert property (@(posedge clk) disable iff (!checks_on) block_done |=> !block_done)
  else $error("scv_front_agc: block closed twice");
`endif

endmodule
