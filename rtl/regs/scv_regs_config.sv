// Shadow and active configuration, the active copy taking the shadow on the boundary strobe
module scv_regs_config
  import scv_pkg::*;
  import scv_regs_pkg::*;
(
    input logic clk,
    // rst_n also feeds the assertions' disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic                 write,
    input logic [CFG_IDX_W-1:0] word,
    input logic [   DATA_W-1:0] wdata,
    input logic [   DATA_W-1:0] strobe_mask,
    input logic                 commit_write,
    input logic                 boundary,

    output scv_cfg_t shadow,
    output scv_cfg_t active,
    output logic     commit_pending
);

  scv_cfg_t shadow_q;
  scv_cfg_t active_q;
  scv_cfg_t shadow_next;
  logic     commit_pending_q;

  // Byte-lane merge into the addressed word
  always_comb begin
    shadow_next = shadow_q;
    if (write) begin
      shadow_next = cfg_load(shadow_q, word,
                             (cfg_word(shadow_q, word) & ~strobe_mask) | (wdata & strobe_mask));
    end
  end

  // A commit written in the strobe cycle stays pending for the next strobe,
  // while a shadow write in that cycle joins the pending commit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q         <= CFG_RESET;
      active_q         <= CFG_RESET;
      commit_pending_q <= 1'b0;
    end else begin
      shadow_q <= shadow_next;
      if (boundary && commit_pending_q) begin
        active_q <= shadow_next;
      end
      if (commit_write) begin
        commit_pending_q <= 1'b1;
      end else if (boundary) begin
        commit_pending_q <= 1'b0;
      end
    end
  end

  assign shadow = shadow_q;
  assign active = active_q;
  assign commit_pending = commit_pending_q;

`ifndef SYNTHESIS
  a_cfg_on_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) !boundary |=> $stable(active_q));

  a_pending_applies :
  assert property (@(posedge clk) disable iff (!rst_n)
    boundary && commit_pending_q |=> active_q == $past(
      shadow_next
  ));

  a_commit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_pending_q && !boundary |=> commit_pending_q);
`endif

endmodule
