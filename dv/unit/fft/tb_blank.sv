// Blank-position chain: front flags through two scv_r2c, scv_resamp, the framer and its blank records
module tb_blank;
  import scv_pkg::*;
  import scv_fft_pkg::*;

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  scv_tb_harness #(
      .WATCHDOG_DEFAULT(50_000_000)
  ) harness (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  scv_cfg_t                                             cfg;
  logic                                                 enable;
  logic signed      [       NCO_W-1:0]                  nco_freq;
  logic signed      [       NCO_W-1:0]                  derot_freq;
  logic             [      RATE_W-1:0]                  rate;
  logic                                                 rate_load;
  logic                                                 front_valid;
  scv_sample_t      [NUM_BRANCHES-1:0]                  front_sample;
  logic             [NUM_BRANCHES-1:0]                  r2c_valid;
  scv_sample_t      [NUM_BRANCHES-1:0]                  r2c_sample;
  scv_notch_rep_t   [NUM_BRANCHES-1:0][NUM_NOTCHES-1:0] notch_rep;
  logic                                                 rs_valid;
  scv_rsample_t                                         rs_sample;
  scv_framer_cmd_t                                      framer_cmd;
  logic                                                 boundary;
  scv_tag_t                                             boundary_tag;
  logic                                                 overrun;
  logic                                                 gap_drop;
  logic                                                 win_claim;
  logic                                                 win_done;
  logic                                                 win_abort;
  scv_mode_e                                            win_mode;
  scv_tag_t                                             win_tag;
  logic             [NUM_BRANCHES-1:0][      MAG_W-1:0] win_magnitude;
  logic                                                 wr_valid;
  fft_addr_t                                            wr_addr;
  scv_fft_word_t    [NUM_BRANCHES-1:0]                  wr_data;
  scv_blank_slots_t [NUM_BRANCHES-1:0]                  wr_instants;
  logic                                                 blank_valid;
  logic                                                 blank_ready;
  scv_blank_rec_t                                       blank_rec;

  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_r2c
    scv_r2c #(
        .sample_t(scv_sample_t)
    ) u_r2c (
        .clk       (clk),
        .rst_n     (rst_n),
        .cfg       (cfg),
        .enable    (enable),
        .nco_freq  (nco_freq),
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
      .rate      (rate),
      .rate_load (rate_load),
      .derot_freq(derot_freq),
      .out_valid (rs_valid),
      .out_sample(rs_sample)
  );

  scv_fft_framer #(
      .rsample_t(scv_rsample_t)
  ) u_framer (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .in_valid     (rs_valid),
      .in_sample    (rs_sample),
      .gap          (1'b0),
      .framer_cmd   (framer_cmd),
      .move_valid   (1'b0),
      .move_samples ('0),
      .boundary     (boundary),
      .boundary_tag (boundary_tag),
      .overrun      (overrun),
      .gap_drop     (gap_drop),
      .slot_free    (1'b1),
      .win_claim    (win_claim),
      .win_done     (win_done),
      .win_abort    (win_abort),
      .win_mode     (win_mode),
      .win_tag      (win_tag),
      .win_magnitude(win_magnitude),
      .wr_valid     (wr_valid),
      .wr_addr      (wr_addr),
      .wr_data      (wr_data),
      .wr_instants  (wr_instants)
  );

  scv_fft_blank u_blank (
      .clk        (clk),
      .rst_n      (rst_n),
      .win_claim  (win_claim),
      .win_mode   (win_mode),
      .win_abort  (win_abort),
      .win_done   (win_done),
      .win_count  (win_tag.count),
      .wr_valid   (wr_valid),
      .wr_addr    (wr_addr),
      .wr_instants(wr_instants),
      .blank_valid(blank_valid),
      .blank_ready(blank_ready),
      .blank_rec  (blank_rec)
  );

  // Stimulus lines: "S gap blank0 blank1", values are a fixed small tone
  int   stim;
  int   log;
  int   samples;
  int   windows;
  int   stall_window;
  int   ready_percent;
  logic stalling;

  // Records and window ends
  always @(posedge clk) begin
    if (blank_valid && blank_ready) begin
      $fwrite(log, "R %0d %0d %0d %0d %0d %0d %0d\n", blank_rec.count, blank_rec.instant,
              blank_rec.branches, blank_rec.position, $unsigned(blank_rec.phase), blank_rec.overflow,
              blank_rec.last);
    end
    if (win_done) begin
      $fwrite(log, "W %0d %0d\n", win_tag.count, win_tag.win_start);
      windows <= windows + 1;
    end
  end

  // Refill side: random readiness, and one long stall across a whole window
  always @(posedge clk) begin
    if (win_done && windows == stall_window) stalling <= 1'b1;
    if (win_done && windows == stall_window + 1) stalling <= 1'b0;
    blank_ready <= !stalling && ($urandom_range(99) < ready_percent);
  end

  int zif;
  int nco;
  int derot;
  longint rate_word;
  int mode;
  int guard;
  longint start;
  int limit;
  string stim_path;
  string log_path;

  initial begin
    int gap;
    int flag[2];
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "tb_blank: +stim missing");
    if (!$value$plusargs("log=%s", log_path)) $fatal(1, "tb_blank: +log missing");
    if (!$value$plusargs("zif=%d", zif)) zif = 1;
    if (!$value$plusargs("nco=%d", nco)) nco = 0;
    if (!$value$plusargs("derot=%d", derot)) derot = 0;
    if (!$value$plusargs("rate=%d", rate_word)) rate_word = 64'd1 << 31;
    if (!$value$plusargs("mode=%d", mode)) mode = 0;
    if (!$value$plusargs("guard=%d", guard)) guard = 0;
    if (!$value$plusargs("start=%d", start)) start = 100;
    if (!$value$plusargs("windows=%d", limit)) limit = 2;
    if (!$value$plusargs("stall=%d", stall_window)) stall_window = -10;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 60;

    cfg                     = '0;
    cfg.input_zif           = zif[0];
    cfg.level_target        = 12'd3268;
    cfg.notch_lock_shift    = 4'd4;
    cfg.notch_release_shift = 4'd5;
    nco_freq                = NCO_W'(nco);
    derot_freq              = NCO_W'(derot);
    rate                    = '0;
    rate_load               = 1'b0;
    enable                  = 1'b0;
    front_valid             = 1'b0;
    front_sample            = '0;
    framer_cmd              = '0;
    windows                 = 0;
    samples                 = 0;
    stalling                = 1'b0;

    stim                    = $fopen(stim_path, "r");
    if (stim == 0) $fatal(1, "tb_blank: cannot open %s", stim_path);
    log = $fopen(log_path, "w");
    if (log == 0) $fatal(1, "tb_blank: cannot open %s", log_path);

    // Reset starts high at time zero, so wait for its real release
    wait (cycle > 20 && rst_n);
    @(posedge clk);
    rate      <= RATE_W'(rate_word);
    rate_load <= 1'b1;
    @(posedge clk);
    rate_load        <= 1'b0;
    enable           <= 1'b1;
    framer_cmd.run   <= 1'b1;
    framer_cmd.mode  <= scv_mode_e'(mode[0]);
    framer_cmd.guard <= scv_guard_e'(guard[1:0]);
    framer_cmd.start <= RSI_W'(start);
    @(posedge clk);

    while (windows < limit && $fscanf(
        stim, "S %d %d %d\n", gap, flag[0], flag[1]
    ) == 3) begin
      repeat (gap - 1) @(posedge clk);
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        front_sample[b].value.re <= SAMPLE_W'(flag[b] != 0 ? 0 : 400 * (b + 1));
        front_sample[b].value.im <= SAMPLE_W'(flag[b] != 0 ? 0 : -300);
        front_sample[b].blank    <= flag[b][0];
      end
      front_valid <= 1'b1;
      @(posedge clk);
      front_valid <= 1'b0;
      samples++;
    end

    // Let the last list leave
    repeat (2000) @(posedge clk);
    $fclose(log);
    $fclose(stim);
    $display("tb_blank: %0d samples, %0d windows", samples, windows);
    $finish;
  end

endmodule
