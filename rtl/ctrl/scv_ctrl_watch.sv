// Sample starvation and configuration changes that force a resync
module scv_ctrl_watch
  import scv_pkg::*;
#(
    // Divides the starvation timeout by 2^TIMEOUT_SHIFT, for proofs only
    parameter int unsigned TIMEOUT_SHIFT = 0
) (
    input logic clk,
    // rst_n also feeds the assertions' disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only the resync fields and the starvation timeout are read
    /* verilator lint_off UNUSEDSIGNAL */
    input scv_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic resync,
    input logic sample_valid,

    output logic starving,
    output logic resync_change
);

  localparam int unsigned STARVE_W = 24;

  // Fields that alter the sample stream or the search
  typedef struct packed {
    logic       blind;
    scv_mode_e  mode;
    scv_guard_e guard;
    logic       input_zif;
    logic       afc_tuner;
    logic       iq_enable;
    logic       notch_enable;
    logic       blank_enable;
    logic [2:0] blank_pre;
    logic [2:0] blank_post;
  } resync_fields_t;

  resync_fields_t                resync_fields;
  resync_fields_t                resync_prev_q;
  logic           [STARVE_W-1:0] starve_q;
  logic                          starve_fired_q;
  logic           [STARVE_W-1:0] starve_limit;

  always_comb begin
    resync_fields.blind        = cfg.blind;
    resync_fields.mode         = cfg.mode;
    resync_fields.guard        = cfg.guard;
    resync_fields.input_zif    = cfg.input_zif;
    resync_fields.afc_tuner    = cfg.afc_tuner;
    resync_fields.iq_enable    = cfg.iq_enable;
    resync_fields.notch_enable = cfg.notch_enable;
    resync_fields.blank_enable = cfg.blank_enable;
    resync_fields.blank_pre    = cfg.blank_pre;
    resync_fields.blank_post   = cfg.blank_post;
  end

  assign starve_limit = STARVE_W'(({8'b0, cfg.starve_timeout} << 6) >> TIMEOUT_SHIFT);
  assign starving = (cfg.starve_timeout != '0) && !starve_fired_q && (starve_q >= starve_limit);
  assign resync_change = (resync_fields != resync_prev_q) || resync;

  // One starvation event per gap in the samples
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resync_prev_q  <= '0;
      starve_q       <= '0;
      starve_fired_q <= 1'b0;
    end else begin
      resync_prev_q <= resync_fields;
      if (sample_valid) begin
        starve_q       <= '0;
        starve_fired_q <= 1'b0;
      end else begin
        starve_q <= (&starve_q) ? starve_q : starve_q + 1'b1;
        if (starving) begin
          starve_fired_q <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_starve_once :
  assert property (@(posedge clk) disable iff (!rst_n) starving |=> !starving);
`endif

endmodule
