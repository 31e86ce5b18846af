// Unit testbench for scv_resamp: replays samples and rate or derotator commands, logs every output
module tb_resamp;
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

  logic                            enable;
  logic         [NUM_BRANCHES-1:0] in_valid;
  scv_sample_t  [NUM_BRANCHES-1:0] in_sample;
  logic         [      RATE_W-1:0] rate;
  logic                            rate_load;
  logic signed  [       NCO_W-1:0] derot_freq;
  logic                            out_valid;
  scv_rsample_t                    out_sample;

  scv_resamp #(
      .sample_t (scv_sample_t),
      .rsample_t(scv_rsample_t)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (enable),
      .in_valid  (in_valid),
      .in_sample (in_sample),
      .rate      (rate),
      .rate_load (rate_load),
      .derot_freq(derot_freq),
      .out_valid (out_valid),
      .out_sample(out_sample)
  );

  // Stimulus lines: "S gap re0 im0 re1 im1 blank0 blank1", "R rate", "D freq",
  // "E cycles" (enable low) or "X cycles" (reset)
  class driver;
    int handle;
    int samples;
    int marker;

    function new(string path);
      handle = $fopen(path, "r");
      if (handle == 0) begin
        $fatal(1, "tb_resamp: cannot open stimulus %s", path);
      end
      samples = 0;
      marker  = 0;
    endfunction

    task run();
      int    cycles;
      string kind;
      int    gap;
      int    value[8];
      longint word;
      while ($fscanf(
          handle, "%s", kind
      ) == 1) begin
        if (kind == "S") begin
          void'($fscanf(
              handle,
              "%d %d %d %d %d %d %d %d %d\n",
              gap,
              value[0],
              value[1],
              value[2],
              value[3],
              value[4],
              value[5],
              value[6],
              value[7]
          ));
          repeat (gap - 1) @(posedge clk);
          for (int b = 0; b < NUM_BRANCHES; b++) begin
            in_sample[b].value.re <= SAMPLE_W'(value[2*b]);
            in_sample[b].value.im <= SAMPLE_W'(value[2*b+1]);
            in_sample[b].blank    <= value[4+b][0];
            in_sample[b].phase    <= PHASE_W'(value[6+b]);
          end
          in_valid <= '1;
          @(posedge clk);
          in_valid <= '0;
          samples++;
        end else if (kind == "R") begin
          void'($fscanf(handle, "%d\n", word));
          rate      <= RATE_W'(word);
          rate_load <= 1'b1;
          @(posedge clk);
          rate_load <= 1'b0;
          rate      <= '0;
        end else if (kind == "D") begin
          void'($fscanf(handle, "%d\n", word));
          derot_freq <= NCO_W'(word);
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

  class monitor;
    int handle;
    int outputs;

    function new(string path);
      handle = $fopen(path, "w");
      if (handle == 0) begin
        $fatal(1, "tb_resamp: cannot open log %s", path);
      end
      outputs = 0;
    endfunction

    task run();
      scv_rbranch_t branch0;
      scv_rbranch_t branch1;
      int           marker = 0;
      forever begin
        @(posedge clk);
        if (stim.marker != marker) begin
          marker = stim.marker;
          $fwrite(handle, "-1 %0d 0 0 0 0 0 0 0 0 0 0 0 0 0 0 0 0 0 0\n", marker);
        end
        if (out_valid) begin
          branch0 = out_sample.branch[0];
          branch1 = out_sample.branch[1];
          $fwrite(handle, "%0d %0d %0d %0d %0d %0d %0d %0d", $time / 2, out_sample.index,
                  $signed(branch0.value.re), $signed(branch0.value.im), $signed(branch1.value.re),
                  $signed(branch1.value.im), branch0.blank, branch1.blank);
          $fwrite(handle, " %0d %0d %0d %0d", branch0.instants.hit, branch1.instants.hit,
                  branch0.instants.frac, branch1.instants.frac);
          for (int s = 0; s < BLANK_SLOTS; s++) begin
            $fwrite(handle, " %0d %0d", $unsigned(branch0.instants.phase[s]),
                    $unsigned(branch1.instants.phase[s]));
          end
          $fwrite(handle, "\n");
          outputs++;
        end
      end
    endtask

    function void close();
      $fclose(handle);
    endfunction
  endclass

  driver  stim;
  monitor log;
  string  stim_path;
  string  log_path;

  initial begin
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "tb_resamp: +stim missing");
    if (!$value$plusargs("log=%s", log_path)) $fatal(1, "tb_resamp: +log missing");

    enable     = 1'b0;
    in_valid   = '0;
    in_sample  = '0;
    rate       = '0;
    rate_load  = 1'b0;
    derot_freq = '0;

    stim       = new(stim_path);
    log        = new(log_path);

    // The harness releases reset after its first cycles
    @(posedge rst_n);
    repeat (5) @(posedge clk);
    enable <= 1'b1;
    @(posedge clk);

    fork
      log.run();
    join_none
    stim.run();
    repeat (100) @(posedge clk);
    log.close();
    $display("tb_resamp: %0d samples in, %0d samples out", stim.samples, log.outputs);
    $finish;
  end

endmodule
