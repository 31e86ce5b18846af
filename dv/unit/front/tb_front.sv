// Front unit: capture, crossing, DC, I/Q, blanker and AGC with a tuner model
`timescale 1ps / 1ps

module tb_front;
  import scv_pkg::*;

  localparam int unsigned ADC_HALF = 27345;
  localparam int unsigned CLK_HALF = 1189;
  localparam int unsigned ADC_PER_CLK_ROUNDED = 23;
  localparam longint unsigned WATCHDOG_CYCLES = 60_000_000;
  localparam logic [GAIN_W-1:0] GAIN_MID = GAIN_W'(1 << (GAIN_W - 1));
  localparam real TUNER_DB_PER_STEP = 0.025;
  localparam int SUBSCALE = 16;
  localparam int HOLD_OFFSET = 6000;
  localparam int HOLD_SAMPLES = 400;
  localparam int AGC_BLOCK = 256;

  logic                                           clk_adc;
  logic                                           rst_adc_n;
  logic            [NUM_BRANCHES-1:0][ ADC_W-1:0] adc_i;
  logic            [NUM_BRANCHES-1:0][ ADC_W-1:0] adc_q;
  logic                                           clk;
  logic                                           rst_n;
  scv_cfg_t                                       cfg;
  logic                                           enable;
  logic                                           out_valid;
  scv_sample_t     [NUM_BRANCHES-1:0]             out_sample;
  logic                                           gap;
  logic                                           adc_in_reset;
  logic            [NUM_BRANCHES-1:0][GAIN_W-1:0] agc_word;
  logic            [NUM_BRANCHES-1:0]             clip;
  logic            [NUM_BRANCHES-1:0]             agc_saturated;

  longint unsigned                                cycles;
  longint unsigned                                adc_cycles;

  // Processing and ADC clocks, each with its reset and watchdog
  scv_tb_harness #(
      .HALF_PERIOD     (CLK_HALF),
      .RESET_CYCLES    (4),
      .WATCHDOG_DEFAULT(WATCHDOG_CYCLES)
  ) u_core (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycles)
  );

  scv_tb_harness #(
      .HALF_PERIOD     (ADC_HALF),
      .RESET_CYCLES    (3),
      .WATCHDOG_DEFAULT(WATCHDOG_CYCLES / ADC_PER_CLK_ROUNDED)
  ) u_adc (
      .clk  (clk_adc),
      .rst_n(rst_adc_n),
      .cycle(adc_cycles)
  );

  scv_front #(
      .word_t  (scv_afifo_word_t),
      .sample_t(scv_sample_t)
  ) u_dut (
      .clk_adc      (clk_adc),
      .rst_adc_n    (rst_adc_n),
      .adc_i        (adc_i),
      .adc_q        (adc_q),
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .enable       (enable),
      .out_valid    (out_valid),
      .out_sample   (out_sample),
      .gap          (gap),
      .adc_in_reset (adc_in_reset),
      .agc_word     (agc_word),
      .clip         (clip),
      .agc_saturated(agc_saturated)
  );

  // Case header as written by gen_front.py
  class front_case;
    string name;
    int    zif;
    int    iq_enable;
    int    blank_enable;
    int    blank_factor;
    int    agc_target;
    int    agc_shift;
    int    dc_i;
    int    dc_q;
    int    adc_reset_at;
    int    adc_reset_len;
    int    core_reset_at;
    int    length;
    int    dc_trim;
    int    disable_at;
    int    disable_len;
    int    blank_pre;
    int    blank_post;
    int    switch_at;
    int    switch_pre;
    int    switch_post;
    int    fd;

    function bit open(string path);
      fd = $fopen(path, "r");
      if (fd == 0) begin
        return 1'b0;
      end
      return $fscanf(
          fd,
          "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
          name,
          zif,
          iq_enable,
          blank_enable,
          blank_factor,
          agc_target,
          agc_shift,
          dc_i,
          dc_q,
          adc_reset_at,
          adc_reset_len,
          core_reset_at,
          length,
          dc_trim,
          disable_at,
          disable_len,
          blank_pre,
          blank_post,
          switch_at,
          switch_pre,
          switch_post
      ) == 21;
    endfunction
  endclass

  // Tuner gain and ADC quantizer for one branch
  class tuner_model;
    static function int quantize(real value);
      int word = $rtoi(value >= 0.0 ? value + 0.5 : value - 0.5);
      if (word > 2047) begin
        return 2047;
      end
      if (word < -2048) begin
        return -2048;
      end
      return word;
    endfunction

    static function real gain(logic [GAIN_W-1:0] word);
      return 10.0 ** ((real'(int'(word)) - 2048.0) * TUNER_DB_PER_STEP / 20.0);
    endfunction
  endclass

  // Expected and observed events
  class event_counter;
    int expected_clips [NUM_BRANCHES];
    int observed_clips [NUM_BRANCHES];
    int gaps;
    int outputs;
    int saturated_seen;
    int errors;

    function new();
      foreach (expected_clips[b]) begin
        expected_clips[b] = 0;
        observed_clips[b] = 0;
      end
      gaps           = 0;
      outputs        = 0;
      saturated_seen = 0;
      errors         = 0;
    endfunction
  endclass

  front_case    current;
  string        case_name;
  event_counter counts;
  int           sample_index;
  bit           stimulus_done;
  bit           adc_counting;
  int           out_fd;
  int           adc_fd;
  int           agc_fd;

  // ADC driver: the next stimulus sample through the tuner model
  task automatic drive_adc();
    int re[NUM_BRANCHES];
    int im[NUM_BRANCHES];
    int word_i[NUM_BRANCHES];
    int word_q[NUM_BRANCHES];
    real g;
    if (current == null || stimulus_done) begin
      adc_i <= '0;
      adc_q <= '0;
      return;
    end
    if ($fscanf(current.fd, "%d %d %d %d\n", re[0], im[0], re[1], im[1]) != 4) begin
      stimulus_done = 1'b1;
      adc_i <= '0;
      adc_q <= '0;
      return;
    end
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      g         = tuner_model::gain(agc_word[b]);
      word_i[b] = tuner_model::quantize(real'(re[b]) * g / SUBSCALE + current.dc_i);
      word_q[b] = tuner_model::quantize(real'(im[b]) * g / SUBSCALE + current.dc_q);
      adc_i[b] <= ADC_W'(word_i[b]);
      adc_q[b] <= ADC_W'(word_q[b]);
      if (adc_counting && (word_i[b] == 2047 || word_i[b] == -2048
          || (current.zif != 0 && (word_q[b] == 2047 || word_q[b] == -2048)))) begin
        counts.expected_clips[b]++;
      end
    end
    $fdisplay(adc_fd, "%0d %0d %0d %0d %0d %0d %0d %0d", word_i[0], word_q[0], word_i[1], word_q[1],
              int'(agc_word[0]), int'(agc_word[1]), int'(agc_saturated[0]), int'(agc_saturated[1]));
    sample_index++;
  endtask

  always @(negedge clk_adc) begin
    drive_adc();
  end

  // Output monitor
  logic signed [SAMPLE_W-1:0] logged_re[NUM_BRANCHES];
  logic signed [SAMPLE_W-1:0] logged_im[NUM_BRANCHES];

  always @(posedge clk) begin
    if (current != null) begin
      if (out_valid) begin
        counts.outputs++;
        for (int b = 0; b < NUM_BRANCHES; b++) begin
          logged_re[b] = out_sample[b].value.re;
          logged_im[b] = out_sample[b].value.im;
        end
        $fdisplay(out_fd, "%0d %0d %0d %0d %0d %0d", logged_re[0], logged_im[0],
                  out_sample[0].blank, logged_re[1], logged_im[1], out_sample[1].blank);
      end
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        if (clip[b] && adc_counting) begin
          counts.observed_clips[b]++;
        end
      end
      if (gap) begin
        counts.gaps++;
      end
      if (agc_saturated != '0) begin
        counts.saturated_seen++;
      end
    end
  end

  task automatic check(bit condition, string what);
    if (!condition) begin
      $display("ERROR: %s: %s", case_name, what);
      counts.errors++;
    end else begin
      $display("  ok: %s: %s", case_name, what);
    end
  endtask

  // The gain word restarts at mid-scale and moves only when the first block
  // of 256 samples after the reset has been measured
  task automatic check_word_after_reset(string what);
    bit moved = 1'b0;
    repeat (64) begin
      @(posedge clk);
      moved |= (agc_word != {NUM_BRANCHES{GAIN_MID}});
    end
    check(!moved, $sformatf("gain word at mid-scale after the %s", what));
  endtask

  // The word holds while the receiver is disabled, and the enable that
  // follows leaves the hold band, so the first block moves the word
  task automatic check_reenable(int disable_at, int disable_len);
    logic [NUM_BRANCHES-1:0][GAIN_W-1:0] word_before;
    bit                                  held;
    wait_samples(disable_at - sample_index);
    enable      = 1'b0;
    word_before = agc_word;
    held        = 1'b1;
    while (sample_index < disable_at + disable_len && !stimulus_done) begin
      @(posedge clk_adc);
      held &= (agc_word == word_before);
    end
    check(held, "gain word held while disabled");
    enable = 1'b1;
    wait_samples(AGC_BLOCK + 64);
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      check(agc_word[b] < word_before[b], $sformatf(
            "branch %0d gain word lowered by the first block after a re-enable (%0d to %0d)",
            b,
            word_before[b],
            agc_word[b]
            ));
    end
  endtask

  task automatic wait_samples(int count);
    int target = sample_index + count;
    while (sample_index < target && !stimulus_done) begin
      @(posedge clk_adc);
    end
  endtask

  task automatic run_case(string path, string out_dir, output int errors);
    front_case c = new();
    if (!c.open(path)) begin
      $display("ERROR: cannot read %s", path);
      errors = 1;
      return;
    end
    counts           = new();
    case_name        = c.name;
    out_fd           = $fopen({out_dir, "/out_", c.name, ".txt"}, "w");
    adc_fd           = $fopen({out_dir, "/adc_", c.name, ".txt"}, "w");

    // Configuration as firmware would write it
    cfg              = '0;
    cfg.input_zif    = (c.zif != 0);
    cfg.iq_enable    = (c.iq_enable != 0);
    cfg.blank_enable = (c.blank_enable != 0);
    cfg.blank_factor = 4'(c.blank_factor);
    cfg.agc_target   = 8'(c.agc_target);
    cfg.agc_shift    = 4'(c.agc_shift);
    cfg.dc_trim      = 3'(c.dc_trim);
    cfg.blank_pre    = 3'(c.blank_pre);
    cfg.blank_post   = 3'(c.blank_post);

    // Both resets, then enable
    enable           = 1'b0;
    stimulus_done    = 1'b0;
    adc_counting     = 1'b0;
    sample_index     = 0;
    fork
      u_adc.apply_reset(3);
      u_core.apply_reset(3 * 2 * ADC_PER_CLK_ROUNDED);
    join
    @(posedge clk);
    check(!out_valid, "no sample in the first cycle after reset");
    check_word_after_reset("reset");
    enable  = 1'b1;
    current = c;
    repeat (20) @(posedge clk_adc);
    adc_counting = 1'b1;

    if (c.adc_reset_at >= 0) begin
      automatic int outputs_before;
      automatic int gaps_before;

      // ADC reset alone in mid-traffic
      wait_samples(c.adc_reset_at - sample_index);
      gaps_before  = counts.gaps;
      adc_counting = 1'b0;
      u_adc.apply_reset(c.adc_reset_len);
      wait_samples(200);
      check(counts.gaps == gaps_before + 1, "one gap after an ADC reset");
      outputs_before = counts.outputs;
      wait_samples(200);
      check(counts.outputs > outputs_before + 150, "samples resume after an ADC reset");

      // ADC domain held in reset
      wait_samples(HOLD_OFFSET);
      fork
        u_adc.apply_reset(HOLD_SAMPLES);
        begin
          repeat (HOLD_SAMPLES / 2) @(negedge clk_adc);
          outputs_before = counts.outputs;
          check(adc_in_reset, "ADC reset reported while held");
          repeat (HOLD_SAMPLES / 2 - 1) @(negedge clk_adc);
          check(counts.outputs == outputs_before, "no samples while the ADC is held in reset");
          check(counts.gaps == gaps_before + 1, "no gap while the ADC is held in reset");
        end
      join
      wait_samples(200);
      check(!adc_in_reset, "ADC reset released");
      check(counts.gaps == gaps_before + 2, "one gap after the held reset");
      outputs_before = counts.outputs;
      wait_samples(200);
      check(counts.outputs > outputs_before + 150, "samples resume after the held reset");

      // Processing reset alone: no gap, samples resume, gain word back at mid-scale
      wait_samples(c.core_reset_at - sample_index);
      u_core.apply_reset(10);
      @(posedge clk);
      check(!out_valid, "no sample in the first cycle after a processing reset");
      check_word_after_reset("processing reset");
      gaps_before = counts.gaps;
      outputs_before = counts.outputs;
      wait_samples(300);
      check(counts.gaps == gaps_before, "no gap after a processing reset");
      check(counts.outputs > outputs_before + 250, "samples resume after a processing reset");
    end

    if (c.disable_at >= 0) begin
      check_reenable(c.disable_at, c.disable_len);
    end

    // Run counts changed in mid-stream, as a commit would
    if (c.switch_at >= 0) begin
      wait_samples(c.switch_at - sample_index);
      cfg.blank_pre  = 3'(c.switch_pre);
      cfg.blank_post = 3'(c.switch_post);
    end

    while (!stimulus_done) begin
      @(posedge clk_adc);
    end
    repeat (40) @(posedge clk_adc);
    current = null;

    if (c.adc_reset_at < 0) begin
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        check(counts.observed_clips[b] == counts.expected_clips[b], $sformatf(
              "branch %0d clip pulses %0d, clipped ADC words %0d",
              b,
              counts.observed_clips[b],
              counts.expected_clips[b]
              ));
      end
      check(counts.gaps == 0, "no gap without a reset");
    end
    $display("  %s: %0d samples out, clip pulses %0d/%0d, saturated cycles %0d", c.name,
             counts.outputs, counts.observed_clips[0], counts.observed_clips[1],
             counts.saturated_seen);
    $fclose(out_fd);
    $fclose(adc_fd);
    $fclose(c.fd);
    errors = counts.errors;
  endtask

  initial begin
    string list_path;
    string out_dir;
    string path;
    int    list_fd;
    int    errors;
    int    total_errors;
    int    case_count;
    total_errors = 0;
    case_count   = 0;
    current      = null;
    enable       = 1'b0;
    cfg          = '0;
    adc_i        = '0;
    adc_q        = '0;
    if (!$value$plusargs("cases=%s", list_path) || !$value$plusargs("outdir=%s", out_dir)) begin
      $fatal(1, "tb_front: +cases=<list> and +outdir=<dir> are required");
    end
    list_fd = $fopen(list_path, "r");
    if (list_fd == 0) begin
      $fatal(1, "tb_front: cannot open %s", list_path);
    end
    while ($fscanf(
        list_fd, "%s\n", path
    ) == 1) begin
      run_case(path, out_dir, errors);
      total_errors += errors;
      case_count++;
    end
    $fclose(list_fd);
    if (case_count == 0) begin
      $fatal(1, "tb_front: no cases");
    end
    if (total_errors != 0) begin
      $display("tb_front: FAIL (%0d errors)", total_errors);
      $fatal(1, "tb_front failed");
    end
    $display("tb_front: PASS (%0d cases)", case_count);
    $finish;
  end

endmodule
