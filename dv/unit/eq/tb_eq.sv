// Unit testbench for scv_eq
interface eq_if (
    input logic clk
);
  import scv_pkg::*;
  logic                              in_valid;
  logic                              in_ready;
  scv_chcell_t                       in_cell;
  logic                              out_valid;
  logic                              out_ready;
  scv_eqcell_t                       out_cell;
  logic                              mon_valid;
  logic                              mon_ready;
  logic        [     AXIS_MON_W-1:0] mon_data;
  logic        [AXIS_MON_USER_W-1:0] mon_user;
  logic                              mon_last;
  logic                              mon_drop;
  logic        [                1:0] busy_modes;
endinterface

package tb_eq_pkg;
  import scv_pkg::*;

  class eq_driver;
    virtual eq_if vif;
    scv_chcell_t  cells[$];

    function new(virtual eq_if bus);
      vif = bus;
    endfunction

    function void load(string path);
      int fd;
      int n;
      int v  [22];
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      void'($fscanf(fd, "%d", n));
      for (int i = 0; i < n; i++) begin
        scv_chcell_t c;
        for (int k = 0; k < 22; k++) void'($fscanf(fd, "%d", v[k]));
        c = '0;
        c.hdr.tag.count = SYM_CNT_W'(v[0]);
        c.hdr.carrier = CARRIER_W'(v[1]);
        c.hdr.kind = scv_cell_type_e'(v[2]);
        c.hdr.first = v[3][0];
        c.hdr.last = v[4][0];
        c.hdr.tag.flags.restart = v[5][0];
        c.hdr.tag.cfg.mode = scv_mode_e'(v[6][0]);
        c.hdr.tag.cfg.constel = scv_const_e'(v[15][1:0]);
        c.hdr.tag.cfg.alpha = scv_alpha_e'(v[16][1:0]);
        c.hdr.ref_bit = v[17][0];
        c.hdr.tag.blank_count = BLANK_CNT_W'(v[19]);
        for (int b = 0; b < 2; b++) begin
          c.y[b].re = CELL_W'(v[7+2*b]);
          c.y[b].im = CELL_W'(v[8+2*b]);
          c.h[b].re = CHAN_W'(v[11+2*b]);
          c.h[b].im = CHAN_W'(v[12+2*b]);
        end
        cells.push_back(c);
      end
      $fclose(fd);
    endfunction

    // Send the cells in order, or only the first stop_after of them
    task run(int stop_after = -1);
      foreach (cells[i]) begin
        int gap;
        if (i == stop_after) break;
        gap = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 12) : 0;
        repeat (gap) @(negedge vif.clk);
        vif.in_valid = 1'b1;
        vif.in_cell  = cells[i];
        #0.1;
        while (!vif.in_ready) begin
          @(negedge vif.clk);
          #0.1;
        end
        @(negedge vif.clk);
        vif.in_valid = 1'b0;
      end
    endtask
  endclass

  function automatic int sext12(logic [11:0] value);
    logic signed [11:0] signed_value;
    signed_value = value;
    return int'(signed_value);
  endfunction

  class eq_sink;
    virtual eq_if vif;
    int           fd_out;
    int           fd_mon;
    int           cells_out;
    int           mon_beats;
    int           drop_pulses;
    int           split;
    bit           flush;
    bit           recording;

    function new(virtual eq_if bus, string out_path, string mon_path, int stall_after);
      vif = bus;
      split = stall_after;
      fd_out = $fopen(out_path, "w");
      fd_mon = $fopen(mon_path, "w");
      if (fd_out == 0 || fd_mon == 0) $fatal(1, "cannot open output files");
    endfunction

    // The cell sink is ready at random. The monitor is always ready until the
    // split and then stalls in long bursts, so that its FIFO fills and drops.
    task run();
      forever begin
        @(negedge vif.clk);
        vif.out_ready = ($urandom_range(0, 3) != 0);
        if (flush || cells_out < split) begin
          vif.mon_ready = 1'b1;
        end else begin
          vif.mon_ready = ($urandom_range(0, 99) < 10);
        end
        // Both sides are settled at the falling edge, so a handshake seen
        // here completes on the next rising edge
        if (vif.out_valid && vif.out_ready && recording) begin
          scv_eqcell_t c;
          c = vif.out_cell;
          $fdisplay(fd_out, "%0d %0d %0d %0d %0d %0d %0d", c.hdr.tag.count, c.hdr.carrier,
                    c.hdr.first, c.hdr.last, sext12(c.x.re), sext12(c.x.im), c.csi);
          cells_out++;
        end
        if (vif.mon_valid && vif.mon_ready && recording) begin
          $fdisplay(fd_mon, "%0d %0d %0d %0d %0d %0d %0d %0d", vif.mon_user[15:0],
                    vif.mon_user[28:16], vif.mon_user[29], vif.mon_user[31:30], vif.mon_last,
                    sext12(vif.mon_data[11:0]), sext12(vif.mon_data[23:12]), vif.mon_data[31:24]);
          mon_beats++;
        end
        if (vif.mon_drop && recording) drop_pulses++;
      end
    endtask

    function void close();
      $fclose(fd_out);
      $fclose(fd_mon);
    endfunction
  endclass
endpackage

module tb_eq;
  import scv_pkg::*;
  import tb_eq_pkg::*;

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;
  scv_cfg_t        cfg;

  scv_tb_harness #(
      .WATCHDOG_DEFAULT(200_000)
  ) u_harness (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  eq_if vif (.clk(clk));

  scv_eq u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (vif.in_valid),
      .in_ready         (vif.in_ready),
      .in_cell          (vif.in_cell),
      .out_valid        (vif.out_valid),
      .out_ready        (vif.out_ready),
      .out_cell         (vif.out_cell),
      .m_axis_mon_tvalid(vif.mon_valid),
      .m_axis_mon_tready(vif.mon_ready),
      .m_axis_mon_tdata (vif.mon_data),
      .m_axis_mon_tuser (vif.mon_user),
      .m_axis_mon_tlast (vif.mon_last),
      .mon_drop         (vif.mon_drop),
      .busy_modes       (vif.busy_modes),
      .cfg              (cfg)
  );

  // Cycle of every accepted cell, which places the running branch levels
  int fd_fire;
  bit record_fire;

  always @(posedge clk) begin
    if (rst_n && record_fire && vif.in_valid && vif.in_ready) begin
      $fdisplay(fd_fire, "%0d", cycle);
    end
  end

  // A symbol inside the equalizer keeps its mode busy
  a_busy_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    vif.out_valid |-> vif.busy_modes[vif.out_cell.hdr.tag.cfg.mode]);

  // No port accepts or presents anything in reset, once the first edge has
  // cleared the random start state
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (cycle == 0)
    !rst_n |-> !vif.out_valid && !vif.mon_valid);

  initial begin
    eq_driver driver;
    eq_sink   sink;
    string    stim;
    string    out_path;
    string    mon_path;
    string    summary;
    string    fire_path;
    int       split;
    int       fd;
    int       reset_at;
    int       noise_shift;

    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("noise_shift=%d", noise_shift)) noise_shift = 3;
    cfg = '0;
    cfg.noise_shift = 4'(noise_shift);
    if (!$value$plusargs("stim=%s", stim)) $fatal(1, "missing +stim");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "missing +out");
    if (!$value$plusargs("mon=%s", mon_path)) $fatal(1, "missing +mon");
    if (!$value$plusargs("summary=%s", summary)) $fatal(1, "missing +summary");
    if (!$value$plusargs("split=%d", split)) $fatal(1, "missing +split");
    if (!$value$plusargs("fire=%s", fire_path)) $fatal(1, "missing +fire");
    fd_fire = $fopen(fire_path, "w");
    if (fd_fire == 0) $fatal(1, "cannot open %s", fire_path);

    driver = new(vif);
    driver.load(stim);
    sink = new(vif, out_path, mon_path, split);

    vif.in_valid = 1'b0;
    vif.in_cell = '0;
    vif.out_ready = 1'b0;
    vif.mon_ready = 1'b0;
    @(posedge rst_n);

    fork
      sink.run();
    join_none

    // A reset in mid-traffic discards everything before it, and the full run
    // starts in the first cycle after the reset ends
    if (reset_at > 0) begin
      driver.run(reset_at);
      repeat ($urandom_range(0, 20)) @(negedge clk);
      vif.in_valid = 1'b0;
      u_harness.apply_reset(5);
    end

    sink.recording = 1'b1;
    record_fire = 1'b1;
    fork
      driver.run();
    join_none

    while (sink.cells_out < driver.cells.size()) @(negedge clk);
    sink.flush = 1'b1;
    repeat (64) @(negedge clk);
    if (vif.mon_valid) $fatal(1, "monitor still holds beats after the flush");
    if (vif.busy_modes != 2'b00)
      $fatal(1, "busy_modes %b with the equalizer empty", vif.busy_modes);
    sink.close();
    $fclose(fd_fire);
    fd = $fopen(summary, "w");
    $fdisplay(fd, "%0d %0d %0d", sink.cells_out, sink.mon_beats, sink.drop_pulses);
    $fclose(fd);
    $display("tb_eq: %0d cells, %0d monitor beats, %0d drops, %0d cycles", sink.cells_out,
             sink.mon_beats, sink.drop_pulses, cycle);
    $finish;
  end

endmodule
