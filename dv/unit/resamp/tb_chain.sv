// Chain testbench: two scv_r2c branches feeding scv_resamp, as the top connects them
module tb_chain;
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

  scv_cfg_t                                           cfg;
  logic                                               enable;
  logic                                               front_valid;
  scv_sample_t    [NUM_BRANCHES-1:0]                  front_sample;
  logic           [NUM_BRANCHES-1:0]                  r2c_valid;
  scv_sample_t    [NUM_BRANCHES-1:0]                  r2c_sample;
  scv_notch_rep_t [NUM_BRANCHES-1:0][NUM_NOTCHES-1:0] notch_rep;
  logic                                               out_valid;
  scv_rsample_t                                       out_sample;

  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_r2c
    scv_r2c #(
        .sample_t(scv_sample_t)
    ) u_r2c (
        .clk       (clk),
        .rst_n     (rst_n),
        .cfg       (cfg),
        .enable    (enable),
        .nco_freq  ('0),
        .in_valid  (front_valid),
        .in_sample (front_sample[b]),
        .out_valid (r2c_valid[b]),
        .out_sample(r2c_sample[b]),
        .notch_rep (notch_rep[b])
    );
  end

  scv_resamp #(
      .sample_t (scv_sample_t),
      .rsample_t(scv_rsample_t)
  ) u_resamp (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (enable),
      .in_valid  (r2c_valid),
      .in_sample (r2c_sample),
      .rate      ('0),
      .rate_load (1'b0),
      .derot_freq('0),
      .out_valid (out_valid),
      .out_sample(out_sample)
  );

  // Stimulus lines: "gap re0 im0 re1 im1"
  class driver;
    int handle;
    int samples;

    function new(string path);
      handle = $fopen(path, "r");
      if (handle == 0) begin
        $fatal(1, "tb_chain: cannot open stimulus %s", path);
      end
      samples = 0;
    endfunction

    task run();
      int gap;
      int value[4];
      while ($fscanf(
          handle, "%d %d %d %d %d\n", gap, value[0], value[1], value[2], value[3]
      ) == 5) begin
        repeat (gap - 1) @(posedge clk);
        for (int b = 0; b < NUM_BRANCHES; b++) begin
          front_sample[b].value.re <= SAMPLE_W'(value[2*b]);
          front_sample[b].value.im <= SAMPLE_W'(value[2*b+1]);
          front_sample[b].blank    <= 1'b0;
        end
        front_valid <= 1'b1;
        @(posedge clk);
        front_valid <= 1'b0;
        samples++;
      end
      $fclose(handle);
    endtask
  endclass

  class monitor;
    int handle;
    int outputs;

    function new(string path);
      handle = $fopen(path, "w");
      if (handle == 0) begin
        $fatal(1, "tb_chain: cannot open log %s", path);
      end
      outputs = 0;
    endfunction

    task run();
      scv_rbranch_t branch0;
      scv_rbranch_t branch1;
      forever begin
        @(posedge clk);
        if (out_valid) begin
          branch0 = out_sample.branch[0];
          branch1 = out_sample.branch[1];
          $fwrite(handle, "%0d %0d %0d %0d %0d %0d\n", $time / 2, out_sample.index,
                  $signed(branch0.value.re), $signed(branch0.value.im), $signed(branch1.value.re),
                  $signed(branch1.value.im));
          outputs++;
        end
      end
    endtask
  endclass

  driver  stim;
  monitor log;
  string  stim_path;
  string  log_path;
  int     zif;

  initial begin
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "tb_chain: +stim missing");
    if (!$value$plusargs("log=%s", log_path)) $fatal(1, "tb_chain: +log missing");
    if (!$value$plusargs("zif=%d", zif)) zif = 1;

    cfg                     = '0;
    cfg.input_zif           = zif[0];
    cfg.level_target        = 12'd3268;
    cfg.notch_lock_shift    = 4'd4;
    cfg.notch_release_shift = 4'd5;
    enable                  = 1'b0;
    front_valid             = 1'b0;
    front_sample            = '0;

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
    $fclose(log.handle);
    $display("tb_chain: %0d samples in, %0d samples out", stim.samples, log.outputs);
    $finish;
  end

endmodule
