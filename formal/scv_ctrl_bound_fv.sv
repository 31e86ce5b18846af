// Proof harness: the sequencer reaches SEARCH or TRACK within a bound from any state
module scv_ctrl_bound_fv
  import scv_pkg::*;
#(
    parameter int unsigned TIMEOUT_SHIFT = 10,
    parameter int unsigned SETTLE_MAX = 3
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input scv_cfg_t                             cfg,
    input logic                                 enable,
    input logic                                 resync,
    input logic                                 sample_valid,
    input logic                                 sample_gap,
    input logic                                 presync_valid,
    input scv_presync_result_t                  presync_result,
    input logic                                 boundary,
    input scv_tag_t                             boundary_tag,
    input logic                                 overrun,
    input logic                                 gap_drop,
    input scv_postsync_result_t                 postsync_result,
    input scv_tps_cell_t                        tps_cell,
    input scv_chest_result_t                    chest_result,
    input logic                                 tps_pop,
    input logic                                 verdict_read,
    input logic                 [SYM_CNT_W-1:0] verdict_count
);

  scv_presync_cmd_t                    presync_cmd;
  scv_framer_cmd_t                     framer_cmd;
  logic                                move_valid;
  logic signed      [   WIN_OFS_W-1:0] move_samples;
  logic signed      [     PHASE_W-1:0] timing_drift;
  logic                                int_search;
  logic                                int_wide;
  logic                                chest_flush;
  logic signed      [       NCO_W-1:0] nco_freq;
  logic             [      RATE_W-1:0] resamp_rate;
  logic                                resamp_rate_load;
  logic signed      [       NCO_W-1:0] derot_freq;
  logic signed      [       NCO_W-1:0] afc_word;
  logic             [NUM_VERDICTS-1:0] deliver_ok;
  logic             [  APB_DATA_W-1:0] tps_word;
  scv_ctrl_status_t                    status;

  scv_ctrl #(
      .TIMEOUT_SHIFT(TIMEOUT_SHIFT)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .enable          (enable),
      .resync          (resync),
      .sample_valid    (sample_valid),
      .sample_gap      (sample_gap),
      .presync_cmd     (presync_cmd),
      .presync_valid   (presync_valid),
      .presync_result  (presync_result),
      .framer_cmd      (framer_cmd),
      .move_valid      (move_valid),
      .move_samples    (move_samples),
      .boundary        (boundary),
      .boundary_tag    (boundary_tag),
      .overrun         (overrun),
      .gap_drop        (gap_drop),
      .postsync_result (postsync_result),
      .tps_cell        (tps_cell),
      .timing_drift    (timing_drift),
      .int_search      (int_search),
      .int_wide        (int_wide),
      .chest_result    (chest_result),
      .chest_flush     (chest_flush),
      .nco_freq        (nco_freq),
      .resamp_rate     (resamp_rate),
      .resamp_rate_load(resamp_rate_load),
      .derot_freq      (derot_freq),
      .afc_word        (afc_word),
      .deliver_ok      (deliver_ok),
      .verdict_read    (verdict_read),
      .verdict_count   (verdict_count),
      .tps_pop         (tps_pop),
      .tps_word        (tps_word),
      .status          (status)
  );

  // Bound from the timeouts, computed here from the build sizes
  localparam int unsigned LONGEST_SYMBOL = ((1 << FFT_LOG2_8K) + guard_len(
      MODE_8K, GUARD_1_4
  )) * CYCLES_PER_SAMPLE;
  localparam int unsigned WINDOW = (4 * LONGEST_SYMBOL) >> TIMEOUT_SHIFT;
  localparam int unsigned AGC = (((1 << FFT_LOG2_2K) / 2) * CYCLES_PER_SAMPLE) >> TIMEOUT_SHIFT;
  localparam int unsigned SETTLE = (SETTLE_MAX << 10) >> TIMEOUT_SHIFT;
  localparam int unsigned BOUND = WINDOW + AGC + SETTLE + 8;
  localparam int unsigned AWAY_W = 10;

  // Start in reset, and keep the tuner settling short
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
    assume (32'(cfg.tuner_settle) <= SETTLE_MAX);
  end

  // Cycles since the sequencer was last idle, searching or tracking
  logic [AWAY_W-1:0] away_q = '0;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable || status.state == SEQ_IDLE || status.state == SEQ_SEARCH
        || status.state == SEQ_TRACK) begin
      away_q <= '0;
    end else if (!(&away_q)) begin
      away_q <= away_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (started_q) begin
      assert (32'(away_q) <= BOUND);
    end
  end

  // Acquisition must be reachable
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (status.state == SEQ_TRACK && status.locked);
      cover (status.state == SEQ_SETTLE);
    end
  end

endmodule
