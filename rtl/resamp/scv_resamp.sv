// Timing correction for all branches on the 2x stream from the channel filters.
//
// One timing NCO counts input samples against the rate word (input samples per output,
// nominally 2.0) and starts a Farrow job in every branch when an output is due. Each
// output is derotated by a phase that advances by derot_freq per output and carries the
// resampled-sample index (RSI). Dropping enable restarts the NCO, the derotator and the
// RSI, but the last loaded rate word stays until a reset. Every input sample is
// reported with exactly one output, the one whose interpolation instant t_n
// satisfies t_n <= k < t_n + rate, so blanked instants are neither lost nor doubled.
module scv_resamp
  import scv_pkg::*;
  import scv_sine_pkg::SINE_ADDR_W;
  import scv_sine_pkg::SINE_W;
  import scv_sine_pkg::SINE_QUARTER;
#(
    parameter type sample_t  = scv_sample_t,
    parameter type rsample_t = scv_rsample_t
) (
    input  logic                           clk,
    // The reset also disables the concurrent assertions, which Verilator sees
    // as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                           enable,
    input  logic        [NUM_BRANCHES-1:0] in_valid,
    input  sample_t     [NUM_BRANCHES-1:0] in_sample,
    input  logic        [      RATE_W-1:0] rate,
    input  logic                           rate_load,
    input  logic signed [       NCO_W-1:0] derot_freq,
    output logic                           out_valid,
    output rsample_t                       out_sample
);

  localparam int unsigned MU_W = RATE_W - 2;
  localparam logic [RATE_W-1:0] RATE_NOMINAL = RATE_W'(1) << (RATE_W - 1);
  localparam int unsigned PHASE_IDX_W = SINE_ADDR_W + 2;

  // Rate word, kept until the next load
  logic [RATE_W-1:0] rate_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_word <= RATE_NOMINAL;
    end else if (rate_load) begin
      rate_word <= rate;
    end
  end

  // Timing NCO: an output is due on the input that completes its taps
  logic              shift;
  logic              due;
  logic [       1:0] remaining;
  logic [  MU_W-1:0] mu;
  logic [RATE_W-1:0] position;
  logic              job_start;
  logic [  MU_W-1:0] job_mu;
  logic [       1:0] next_whole;
  logic              next_on_input;

  assign shift    = in_valid[0] && enable;
  assign due      = shift && (remaining == 2'd1);
  // A word loaded in the cycle of a due output already applies to it
  assign position = RATE_W'(mu) + (rate_load ? rate : rate_word);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining <= 2'd1;
      mu        <= '0;
      job_start <= 1'b0;
    end else if (!enable) begin
      remaining <= 2'd1;
      mu        <= '0;
      job_start <= 1'b0;
    end else begin
      job_start <= due;
      if (due) begin
        remaining <= (position[RATE_W-1-:2] == 2'd0) ? 2'd1 : position[RATE_W-1-:2];
        mu        <= position[MU_W-1:0];
      end else if (shift) begin
        remaining <= remaining - 1'b1;
      end
    end
  end

  assign next_whole    = position[RATE_W-1-:2];
  assign next_on_input = (position[MU_W-1:0] == '0);

  // Input slots of this output: slot 0 only when t_n falls on an input, the
  // last one only when t_n+1 does not
  logic [ BLANK_SLOTS-1:0] job_slots;
  logic [BLANK_FRAC_W-1:0] job_frac;

  always_ff @(posedge clk) begin
    if (due) begin
      job_mu       <= mu;
      job_slots[0] <= (mu == '0);
      for (int s = 1; s < BLANK_SLOTS; s++) begin
        job_slots[s] <= (2'(s) < next_whole) || ((2'(s) == next_whole) && !next_on_input);
      end
      job_frac <= BLANK_FRAC_W'(mu[MU_W-1-:BLANK_FRAC_W-1]) + BLANK_FRAC_W'(mu[MU_W-BLANK_FRAC_W:0] != '0);
    end
  end

  // m = mu - 1/2 in Q0.16
  logic signed [15:0] job_m;

  assign job_m = {!job_mu[MU_W-1], job_mu[MU_W-2-:15]};

  // Derotator phase and its table lookups, sine then cosine
  logic        [      NCO_W-1:0] rot_phase;
  logic        [            1:0] lookup;
  logic        [PHASE_IDX_W-1:0] lookup_phase;
  logic        [SINE_ADDR_W-1:0] rom_addr;
  logic        [     SINE_W-1:0] rom_data;
  logic                          rom_negate;
  logic signed [     SINE_W-1:0] rot_sin;
  logic signed [     SINE_W-1:0] rot_cos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_phase <= '0;
      lookup    <= '0;
    end else if (!enable) begin
      rot_phase <= '0;
      lookup    <= '0;
    end else begin
      lookup <= {lookup[0], job_start};
      if (lookup[1]) begin
        rot_phase <= rot_phase + $unsigned(derot_freq);
      end
    end
  end

  assign lookup_phase = job_start ? rot_phase[NCO_W-1-:PHASE_IDX_W]
                                  : rot_phase[NCO_W-1-:PHASE_IDX_W] + PHASE_IDX_W'(1 << SINE_ADDR_W);
  assign rom_addr = lookup_phase[SINE_ADDR_W] ? ~lookup_phase[SINE_ADDR_W-1:0]
                                              : lookup_phase[SINE_ADDR_W-1:0];

  scv_rom #(
      .DEPTH   (1 << SINE_ADDR_W),
      .WIDTH   (SINE_W),
      .CONTENTS(SINE_QUARTER)
  ) u_sine (
      .clk  (clk),
      .en   (job_start || lookup[0]),
      .addr (rom_addr),
      .rdata(rom_data)
  );

  always_ff @(posedge clk) begin
    rom_negate <= lookup_phase[PHASE_IDX_W-1];
    if (lookup[0]) begin
      rot_sin <= rom_negate ? -$signed(rom_data) : $signed(rom_data);
    end
    if (lookup[1]) begin
      rot_cos <= rom_negate ? -$signed(rom_data) : $signed(rom_data);
    end
  end

  // Farrow and derotator per branch
  logic             [NUM_BRANCHES-1:0] branch_valid;
  scv_cplx_t        [NUM_BRANCHES-1:0] branch_value;
  logic             [NUM_BRANCHES-1:0] branch_blank;
  scv_blank_slots_t [NUM_BRANCHES-1:0] branch_instants;

  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_branch
    scv_resamp_branch u_branch (
        .clk         (clk),
        .rst_n       (rst_n),
        .enable      (enable),
        .shift       (shift),
        .in_value    (in_sample[b].value),
        .in_blank    (in_sample[b].blank),
        .in_phase    (in_sample[b].phase),
        .job_start   (job_start),
        .job_m       (job_m),
        .job_slots   (job_slots),
        .job_frac    (job_frac),
        .job_turn    (rot_phase[NCO_W-1-:PHASE_W]),
        .rot_cos     (rot_cos),
        .rot_sin     (rot_sin),
        .out_valid   (branch_valid[b]),
        .out_value   (branch_value[b]),
        .out_blank   (branch_blank[b]),
        .out_instants(branch_instants[b])
    );
  end

  // Resampled-sample index
  logic [RSI_W-1:0] index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index <= '0;
    end else if (!enable) begin
      index <= '0;
    end else if (branch_valid[0]) begin
      index <= index + 1'b1;
    end
  end

  assign out_valid = branch_valid[0] && enable;

  always_comb begin
    out_sample       = '0;
    out_sample.index = index;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      out_sample.branch[b].value    = branch_value[b];
      out_sample.branch[b].blank    = branch_blank[b];
      out_sample.branch[b].instants = branch_instants[b];
    end
  end

`ifndef SYNTHESIS
  // Branches in lockstep, outputs at least 16 cycles apart, rate above one input per output
  a_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n)
    enable |-> (in_valid == '0 || in_valid == '1))
  else $error("scv_resamp: branch inputs out of step");

  a_out_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |=> !out_valid [* 15])
  else $error("scv_resamp: outputs closer than 16 cycles");

  a_rate_range :
  assert property (@(posedge clk) disable iff (!rst_n) rate_word[RATE_W-1-:2] != 2'd0)
  else $error("scv_resamp: rate word below one input sample per output");

  a_branches_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) branch_valid == '0 || branch_valid == '1)
  else $error("scv_resamp: branch outputs out of step");
`endif

endmodule
