// Mixer from the input frequency to zero, with one multiplier folded over four products.
//
// Every input sample is rotated by exp(-j phase) with the current NCO phase, then the
// phase advances by the IF step (a quarter turn at low IF) plus nco_freq. The table
// points sit half an index above the truncated phase, which only adds a constant
// rotation of 2 pi / 8192. The rotated sample is scaled by 1/2, so a full-scale input
// at any angle fits the sample width and the filters keep 6 dB of headroom for a clipped
// or adjacent-heavy ADC stream.
module scv_r2c_mixer
  import scv_pkg::*;
  import scv_sine_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      enable,
    input  logic                      input_zif,
    input  logic signed [  NCO_W-1:0] nco_freq,
    input  logic                      in_valid,
    input  scv_cplx_t                 in_value,
    input  logic                      in_blank,
    output logic                      out_valid,
    output scv_cplx_t                 out_value,
    output logic                      out_blank,
    output logic signed [PHASE_W-1:0] out_phase
);

  localparam int unsigned PHASE_IDX_W = SINE_ADDR_W + 2;
  localparam int unsigned PROD_W = SAMPLE_W + SINE_W;
  localparam int unsigned ACC_W = PROD_W + 1;
  localparam int unsigned STEPS = 4;
  localparam logic [NCO_W-1:0] QUARTER_TURN = NCO_W'(1) << (NCO_W - 2);
  localparam logic signed [ACC_W-1:0] ROUND = ACC_W'(1) << (SINE_W - 1);

  // Phase accumulator
  logic      [      NCO_W-1:0] phase;
  logic      [      NCO_W-1:0] phase_step;
  logic      [PHASE_IDX_W-1:0] sample_phase;
  logic      [    PHASE_W-1:0] sample_turn;
  scv_cplx_t                   sample_value;
  logic                        sample_blank;

  // The step is registered, so a new nco_freq applies one cycle late and the
  // accumulator sees only one add after its input. It has no reset, so it is
  // already valid in the first cycle after a reset.
  always_ff @(posedge clk) begin
    phase_step <= (input_zif ? '0 : QUARTER_TURN) + $unsigned(nco_freq);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
    end else if (!enable) begin
      phase <= '0;
    end else if (in_valid) begin
      phase <= phase + phase_step;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      sample_phase <= phase[NCO_W-1-:PHASE_IDX_W];
      sample_turn  <= phase[NCO_W-1-:PHASE_W];
      sample_value <= in_value;
      sample_blank <= in_blank;
    end
  end

  // Table lookups: sine in the cycle after the sample, cosine one cycle later
  logic        [            2:0] lookup;
  logic        [PHASE_IDX_W-1:0] lookup_phase;
  logic        [SINE_ADDR_W-1:0] rom_addr;
  logic        [     SINE_W-1:0] rom_data;
  logic                          rom_negate;
  logic signed [     SINE_W-1:0] sin_value;
  logic signed [     SINE_W-1:0] cos_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup <= '0;
    end else if (!enable) begin
      lookup <= '0;
    end else begin
      lookup <= {lookup[1:0], in_valid};
    end
  end

  // cos(p) = sin(p + quarter turn)
  assign lookup_phase = lookup[0] ? sample_phase : sample_phase + PHASE_IDX_W'(1 << SINE_ADDR_W);
  assign rom_addr = lookup_phase[SINE_ADDR_W] ? ~lookup_phase[SINE_ADDR_W-1:0]
                                              : lookup_phase[SINE_ADDR_W-1:0];

  scv_rom #(
      .DEPTH   (1 << SINE_ADDR_W),
      .WIDTH   (SINE_W),
      .CONTENTS(SINE_QUARTER)
  ) u_sine (
      .clk  (clk),
      .en   (lookup[0] || lookup[1]),
      .addr (rom_addr),
      .rdata(rom_data)
  );

  always_ff @(posedge clk) begin
    rom_negate <= lookup_phase[PHASE_IDX_W-1];
    if (lookup[1]) begin
      sin_value <= rom_negate ? -$signed(rom_data) : $signed(rom_data);
    end
    if (lookup[2]) begin
      cos_value <= rom_negate ? -$signed(rom_data) : $signed(rom_data);
    end
  end

  // Product sequence: re cos, im sin, im cos, re sin
  logic        [   STEPS-1:0] step;
  logic signed [SAMPLE_W-1:0] operand_data;
  logic signed [  SINE_W-1:0] operand_trig;
  logic        [   STEPS-1:0] operand_step;
  logic signed [  PROD_W-1:0] product;
  logic        [   STEPS-1:0] product_step;
  logic signed [   ACC_W-1:0] acc_re;
  logic signed [   ACC_W-1:0] acc_im;
  logic                       acc_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step         <= '0;
      operand_step <= '0;
      product_step <= '0;
      acc_done     <= 1'b0;
    end else if (!enable) begin
      step         <= '0;
      operand_step <= '0;
      product_step <= '0;
      acc_done     <= 1'b0;
    end else begin
      step         <= {step[STEPS-2:0], lookup[2]};
      operand_step <= step;
      product_step <= operand_step;
      acc_done     <= product_step[STEPS-1];
    end
  end

  always_ff @(posedge clk) begin
    case (1'b1)
      step[0]: begin
        operand_data <= sample_value.re;
        operand_trig <= cos_value;
      end
      step[1]: begin
        operand_data <= sample_value.im;
        operand_trig <= sin_value;
      end
      step[2]: begin
        operand_data <= sample_value.im;
        operand_trig <= cos_value;
      end
      step[3]: begin
        operand_data <= sample_value.re;
        operand_trig <= sin_value;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    product <= PROD_W'(operand_data) * PROD_W'(operand_trig);
  end

  always_ff @(posedge clk) begin
    case (1'b1)
      product_step[0]: acc_re <= ACC_W'(product);
      product_step[1]: acc_re <= acc_re + ACC_W'(product);
      product_step[2]: acc_im <= ACC_W'(product);
      product_step[3]: acc_im <= acc_im - ACC_W'(product);
      default: ;
    endcase
  end

  // Round and halve
  logic signed [ACC_W-SINE_W-1:0] scaled_re;
  logic signed [ACC_W-SINE_W-1:0] scaled_im;

  assign scaled_re = (ACC_W - SINE_W)'((acc_re + ROUND) >>> SINE_W);
  assign scaled_im = (ACC_W - SINE_W)'((acc_im + ROUND) >>> SINE_W);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= acc_done && enable;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_done) begin
      out_value.re <= SAMPLE_W'(scaled_re);
      out_value.im <= SAMPLE_W'(scaled_im);
      out_blank    <= sample_blank;
      out_phase    <= sample_turn;
    end
  end

`ifndef SYNTHESIS
  // Input spacing and lookup ordering
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid [* 7])
  else $error("scv_r2c_mixer: input samples closer than 8 cycles");

  a_single_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({lookup[0], lookup[1], lookup[2]}))
  else $error("scv_r2c_mixer: overlapping table lookups");

  // |re cos + im sin| stays below sqrt(2) 2^30, so the halved sum needs no saturation
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_done |-> (scaled_re[ACC_W-SINE_W-1:SAMPLE_W-1] inside {'0, '1})
              && (scaled_im[ACC_W-SINE_W-1:SAMPLE_W-1] inside {'0, '1}))
  else $error("scv_r2c_mixer: halved product out of the sample range");
`endif

endmodule
