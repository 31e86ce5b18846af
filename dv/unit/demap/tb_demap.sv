// Unit testbench for scv_demap
interface demap_if (
    input logic clk
);
  import scv_pkg::*;
  logic                  in_valid;
  logic                  in_ready;
  scv_eqcell_t           in_cell;
  logic                  out_valid;
  logic                  out_ready;
  scv_softcell_t         out_cell;
  scv_mer_result_t       mer;
  logic            [1:0] busy_modes;
endinterface

package tb_demap_pkg;
  import scv_pkg::*;

  class demap_driver;
    virtual demap_if vif;
    scv_eqcell_t     cells [$];
    int              pauses[$];

    function new(virtual demap_if bus);
      vif = bus;
    endfunction

    function void load(string path);
      int fd;
      int n;
      int v  [14];
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      void'($fscanf(fd, "%d", n));
      for (int i = 0; i < n; i++) begin
        scv_eqcell_t c;
        for (int k = 0; k < 14; k++) void'($fscanf(fd, "%d", v[k]));
        c = '0;
        c.hdr.tag.count = SYM_CNT_W'(v[0]);
        c.hdr.carrier = CARRIER_W'(v[1]);
        c.hdr.kind = scv_cell_type_e'(v[2]);
        c.hdr.first = v[3][0];
        c.hdr.last = v[4][0];
        c.hdr.last_data = v[13][0];
        c.hdr.tag.cfg.constel = scv_const_e'(v[5]);
        c.hdr.tag.cfg.alpha = scv_alpha_e'(v[6]);
        c.hdr.tag.cfg.soft4 = v[7][0];
        c.hdr.tag.cfg.mode = scv_mode_e'(v[8][0]);
        c.x.re = EQ_W'(v[9]);
        c.x.im = EQ_W'(v[10]);
        c.csi = CSI_W'(v[11]);
        cells.push_back(c);
        pauses.push_back(v[12]);
      end
      $fclose(fd);
    endfunction

    // Send the cells in order, or only the first stop_after of them
    task run(int stop_after = -1);
      foreach (cells[i]) begin
        int gap;
        if (i == stop_after) break;
        gap = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 8) : 0;
        repeat (gap) @(negedge vif.clk);
        // After a long pause a symbol cut short holds nothing in the demapper
        if (pauses[i] > 0) begin
          repeat (pauses[i]) @(negedge vif.clk);
          if (vif.busy_modes != 2'b00)
            $fatal(1, "busy_modes %b after a symbol cut short", vif.busy_modes);
        end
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

  function automatic int sext4(logic [3:0] value);
    logic signed [3:0] signed_value;
    signed_value = value;
    return int'(signed_value);
  endfunction

  class demap_sink;
    virtual demap_if vif;
    int              fd_cells;
    int              fd_mer;
    int              cells_out;
    int              mer_out;
    bit              recording;

    function new(virtual demap_if bus, string cells_path, string mer_path);
      vif = bus;
      fd_cells = $fopen(cells_path, "w");
      fd_mer = $fopen(mer_path, "w");
      if (fd_cells == 0 || fd_mer == 0) $fatal(1, "cannot open output files");
    endfunction

    // Ready at random, with long stalls now and then
    task run();
      int stall;
      stall = 0;
      forever begin
        @(negedge vif.clk);
        if (stall > 0) begin
          stall--;
          vif.out_ready = 1'b0;
        end else if ($urandom_range(0, 199) == 0) begin
          stall = $urandom_range(20, 80);
          vif.out_ready = 1'b0;
        end else begin
          vif.out_ready = ($urandom_range(0, 3) != 0);
        end
        if (vif.out_valid && vif.out_ready && recording) begin
          scv_softcell_t c;
          c = vif.out_cell;
          $fwrite(fd_cells, "%0d %0d %0d %0d", c.tag.count, c.index, c.first, c.last);
          for (int e = 0; e < int'(BITS_PER_CELL); e++) begin
            $fwrite(fd_cells, " %0d", sext4(c.soft_bits[e]));
          end
          $fwrite(fd_cells, "\n");
          cells_out++;
        end
        if (vif.mer.valid && recording) begin
          $fdisplay(fd_mer, "%0d %0d %0d %0d", vif.mer.count, vif.mer.mer_db, vif.mer.signal,
                    vif.mer.error);
          mer_out++;
        end
      end
    endtask

    function void close();
      $fclose(fd_cells);
      $fclose(fd_mer);
    endfunction
  endclass
endpackage

module tb_demap;
  import scv_pkg::*;
  import tb_demap_pkg::*;

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  scv_tb_harness #(
      .WATCHDOG_DEFAULT(200_000)
  ) u_harness (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  demap_if vif (.clk(clk));

  scv_demap u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (vif.in_valid),
      .in_ready  (vif.in_ready),
      .in_cell   (vif.in_cell),
      .out_valid (vif.out_valid),
      .out_ready (vif.out_ready),
      .out_cell  (vif.out_cell),
      .mer       (vif.mer),
      .busy_modes(vif.busy_modes)
  );

  // A symbol inside the demapper keeps its mode busy
  a_busy_out :
  assert property (@(posedge clk) disable iff (!rst_n)
    vif.out_valid |-> vif.busy_modes[vif.out_cell.tag.cfg.mode]);

  // Checked from the first edge on, which clears the random start state
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (cycle == 0)
    !rst_n |-> !vif.out_valid && !vif.in_ready && !vif.mer.valid);

  initial begin
    demap_driver driver;
    demap_sink   sink;
    string       stim;
    string       cells_path;
    string       mer_path;
    int          expected;
    int          reset_at;

    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("stim=%s", stim)) $fatal(1, "missing +stim");
    if (!$value$plusargs("cells=%s", cells_path)) $fatal(1, "missing +cells");
    if (!$value$plusargs("mer=%s", mer_path)) $fatal(1, "missing +mer");

    driver = new(vif);
    driver.load(stim);
    sink = new(vif, cells_path, mer_path);
    expected = 0;
    foreach (driver.cells[i]) begin
      if (driver.cells[i].hdr.kind == CELL_DATA) expected++;
    end

    vif.in_valid = 1'b0;
    vif.in_cell = '0;
    vif.out_ready = 1'b0;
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
    fork
      driver.run();
    join_none

    while (sink.cells_out < expected) @(negedge clk);
    repeat (32) @(negedge clk);
    if (vif.busy_modes != 2'b00) $fatal(1, "busy_modes %b with the demapper empty", vif.busy_modes);
    sink.close();
    $display("tb_demap: %0d soft cells, %0d MER results, %0d cycles", sink.cells_out, sink.mer_out,
             cycle);
    $finish;
  end

endmodule
