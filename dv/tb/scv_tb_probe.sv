// Internal events of the sequencer, postsync and window placement, logged for tracing

`timescale 1ps / 1ps

// Built only with PROBE=1. The paths reach into the units' RTL, which a
// mixed-level run replaces with netlists, so the normal bench stays at the ports.
module scv_tb_probe;
  int    fd;
  string dir;

  initial begin
    if (!$value$plusargs("case_dir=%s", dir)) dir = ".";
    fd = $fopen({dir, "/probe.txt"}, "w");
    if (fd == 0) $error("cannot write %s/probe.txt", dir);
  end

  final if (fd != 0) $fclose(fd);

  // Postsync results: count, jumped, slope valid, slope, combined CPE, pilot
  // correlation, and the lock rule's running reference. Verilator prints a
  // signed struct field here with stray bits above it, so scv_model.trace
  // keeps the low 16 bits of the slope, the CPE and the window offset.
  always @(posedge scv_tb_top.clk) begin
    if (fd != 0 && scv_tb_top.dut.postsync_result.valid)
      $fdisplay(fd, "R %0t %0d %0d %0d %0d %0d %0d %0d", $time,
                scv_tb_top.dut.postsync_result.count, scv_tb_top.dut.postsync_result.jumped,
                scv_tb_top.dut.postsync_result.slope_valid,
                $signed(scv_tb_top.dut.postsync_result.slope),
                $signed(scv_tb_top.dut.postsync_result.cpe_combined),
                scv_tb_top.dut.postsync_result.cp_metric, scv_tb_top.dut.u_ctrl.u_lock.cp_ref_q);
  end

  // Delivery verdicts as written, with their reasons
  always @(posedge scv_tb_top.clk) begin
    if (fd != 0 && scv_tb_top.dut.u_ctrl.u_deliver.write)
      $fdisplay(fd, "V %0t %0d good %0d pilots %0d jumped %0d entry %0d entered %0d after_bad %0d first %0d",
                $time, scv_tb_top.dut.u_ctrl.u_deliver.pending_count_q,
                scv_tb_top.dut.u_ctrl.u_deliver.good, scv_tb_top.dut.u_ctrl.u_deliver.pending_pilots_q,
                scv_tb_top.dut.u_ctrl.u_deliver.pending_jumped_q,
                scv_tb_top.dut.u_ctrl.u_deliver.pending_entry_q, scv_tb_top.dut.u_ctrl.u_deliver.entered_q,
                scv_tb_top.dut.u_ctrl.u_deliver.after_bad_q, scv_tb_top.dut.u_ctrl.u_deliver.pending_first_q);
  end

  // Final reads at the deinterleaver
  always @(posedge scv_tb_top.clk) begin
    if (fd != 0 && scv_tb_top.dut.u_ctrl.u_deliver.read)
      $fdisplay(fd, "D %0t %0d delivered %0d", $time, scv_tb_top.dut.u_ctrl.u_deliver.read_count,
                scv_tb_top.dut.u_ctrl.u_deliver.delivered);
  end

  // Window vetoes and steps, with the chest target and the committed sum
  always @(posedge scv_tb_top.clk) begin
    if (fd != 0 && scv_tb_top.dut.u_ctrl.u_window.window_bad)
      $fdisplay(fd, "X %0t %0d", $time, scv_tb_top.dut.u_ctrl.u_window.window_bad_index);
    if (fd != 0 && scv_tb_top.dut.u_ctrl.u_window.move_valid)
      $fdisplay(fd, "M %0t %0d target %0d total %0d", $time,
                $signed(scv_tb_top.dut.u_ctrl.u_window.move_samples),
                $signed(scv_tb_top.dut.u_ctrl.u_window.target_q),
                $signed(scv_tb_top.dut.u_ctrl.u_window.total_q));
  end

  // Window starts as framed
  logic boundary_seen;

  always @(posedge scv_tb_top.clk) begin
    boundary_seen <= scv_tb_top.dut.boundary;
    if (fd != 0 && boundary_seen)
      $fdisplay(fd, "B %0t %0d start %0d offset %0d flags %0d", $time,
                scv_tb_top.dut.boundary_tag.count, scv_tb_top.dut.boundary_tag.win_start,
                $signed(scv_tb_top.dut.boundary_tag.win_offset), scv_tb_top.dut.boundary_tag.flags);
  end
endmodule

bind scv_tb_top scv_tb_probe u_probe ();
