// Unit testbench for scv_r2c: replays a stimulus file and logs the filter, notch and output streams
module tb_r2c;
  import scv_pkg::*;

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  scv_tb_harness #(
      .WATCHDOG_DEFAULT(10_000_000)
  ) harness (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  scv_cfg_t                         cfg;
  logic                             enable;
  logic signed    [      NCO_W-1:0] nco_freq;
  logic                             in_valid;
  scv_sample_t                      in_sample;
  logic                             out_valid;
  scv_sample_t                      out_sample;
  scv_notch_rep_t [NUM_NOTCHES-1:0] notch_rep;
  logic           [NUM_NOTCHES-1:0] notch_locked;

  for (genvar k = 0; k < NUM_NOTCHES; k++) begin : g_locked
    assign notch_locked[k] = notch_rep[k].locked;
  end

  scv_r2c #(
      .sample_t(scv_sample_t)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .enable    (enable),
      .nco_freq  (nco_freq),
      .in_valid  (in_valid),
      .in_sample (in_sample),
      .out_valid (out_valid),
      .out_sample(out_sample),
      .notch_rep (notch_rep)
  );

  // Stimulus lines: "S gap re im blank", "E cycles" (enable low) or "X cycles" (reset)
  class driver;
    int handle;
    int samples;
    int marker;

    function new(string path);
      handle = $fopen(path, "r");
      if (handle == 0) begin
        $fatal(1, "tb_r2c: cannot open stimulus %s", path);
      end
      samples = 0;
      marker  = 0;
    endfunction

    task run();
      string kind;
      int    gap;
      int    re;
      int    im;
      int    blank;
      int    cycles;
      while ($fscanf(
          handle, "%s", kind
      ) == 1) begin
        if (kind == "S") begin
          void'($fscanf(handle, "%d %d %d %d\n", gap, re, im, blank));
          repeat (gap - 1) @(posedge clk);
          in_valid           <= 1'b1;
          in_sample.value.re <= SAMPLE_W'(re);
          in_sample.value.im <= SAMPLE_W'(im);
          in_sample.blank    <= blank[0];
          @(posedge clk);
          in_valid <= 1'b0;
          samples++;
        end else begin
          void'($fscanf(handle, "%d\n", cycles));
          marker++;
          if (kind == "E") begin
            enable <= 1'b0;
            repeat (cycles) @(posedge clk);
            enable <= 1'b1;
          end else begin
            harness.apply_reset(cycles);
            @(posedge clk);
          end
        end
      end
      $fclose(handle);
    endtask
  endclass

  // Log of the channel filter, notch cascade and output streams
  class monitor;
    int handle;
    int outputs;

    function new(string path);
      handle = $fopen(path, "w");
      if (handle == 0) begin
        $fatal(1, "tb_r2c: cannot open log %s", path);
      end
      outputs = 0;
    endfunction

    task run();
      int               marker = 0;
      logic [      2:0] locked = '0;
      logic [NCO_W-1:0] theta_before = '0;
      forever begin
        @(posedge clk);
        if (notch_locked != locked) begin
          locked = notch_locked;
          $fwrite(handle, "K %0d 0 0\n", locked);
        end
        if (stim.marker != marker) begin
          marker = stim.marker;
          $fwrite(handle, "M %0d 0 0\n", marker);
        end
        // The first notch's a u for a sample was built from theta one sample earlier
        if (dut.u_notch.tick[0]) begin
          $fwrite(handle, "T %0d 0 0\n", theta_before);
          theta_before = dut.u_notch.theta[0];
        end
        if (dut.chan_valid) begin
          $fwrite(handle, "C %0d %0d %0d\n", dut.chan_value.re, dut.chan_value.im, dut.chan_blank);
        end
        if (dut.notch_valid) begin
          $fwrite(handle, "N %0d %0d %0d\n", dut.notch_value.re, dut.notch_value.im,
                  dut.notch_blank);
        end
        if (out_valid) begin
          $fwrite(handle, "O %0d %0d %0d\n", out_sample.value.re, out_sample.value.im,
                  out_sample.blank);
          $fwrite(handle, "B %0d %0d 0\n", out_sample.blank, $unsigned(out_sample.phase));
          outputs++;
        end
      end
    endtask

    function void close(logic [2:0] locked);
      for (int k = 0; k < NUM_NOTCHES; k++) begin
        $fwrite(handle, "R %0d %0d %0d\n", notch_rep[k].locked, $signed(notch_rep[k].freq),
                notch_rep[k].radius);
      end
      $fwrite(handle, "L %0d\n", locked);
      $fclose(handle);
    endfunction
  endclass

  driver  stim;
  monitor log;
  string  stim_path;
  string  log_path;
  int     zif;
  int     notch;
  int     nco;
  int     level_target;
  int     lock_shift;

  initial begin
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "tb_r2c: +stim missing");
    if (!$value$plusargs("log=%s", log_path)) $fatal(1, "tb_r2c: +log missing");
    if (!$value$plusargs("zif=%d", zif)) zif = 1;
    if (!$value$plusargs("notch=%d", notch)) notch = 0;
    if (!$value$plusargs("nco=%d", nco)) nco = 0;
    if (!$value$plusargs("level_target=%d", level_target)) level_target = 3268;
    if (!$value$plusargs("lock_shift=%d", lock_shift)) lock_shift = 4;

    cfg                     = '0;
    cfg.input_zif           = zif[0];
    cfg.notch_enable        = notch[0];
    cfg.level_target        = 12'(level_target);
    cfg.notch_lock_shift    = 4'(lock_shift);
    cfg.notch_release_shift = 4'(lock_shift + 1);
    nco_freq                = NCO_W'(nco);
    enable                  = 1'b0;
    in_valid                = 1'b0;
    in_sample               = '0;

    stim                    = new(stim_path);
    log                     = new(log_path);

    // The harness releases reset after its first cycles
    @(posedge rst_n);
    repeat (5) @(posedge clk);
    enable <= 1'b1;
    @(posedge clk);

    fork
      log.run();
    join_none
    stim.run();
    repeat (400) @(posedge clk);
    log.close(notch_locked);
    $display("tb_r2c: %0d samples in, %0d samples out", stim.samples, log.outputs);
    $finish;
  end

endmodule
