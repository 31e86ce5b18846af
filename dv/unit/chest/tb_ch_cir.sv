// Impulse response placement: candidate choice, long echoes, hysteresis, restart
`timescale 1ns / 100ps
module tb_ch_cir;
  import scv_pkg::*;

  localparam int FFT_SIZE = 2048;
  localparam int CIR_SIZE = 1024;
  localparam int GRID_VALUES = 16;
  localparam int READ_LATENCY = 2;
  localparam int MAX_PATHS = 2;
  // N/512 samples, the hysteresis of the window target in 2K
  localparam int HYSTERESIS = FFT_SIZE / 512;
  // Bin and threshold allowance, in samples
  localparam int TOLERANCE = 2;
  localparam logic [RSI_W-1:0] WINDOW_INDEX = RSI_W'(32'hffff_f000);

  // Channel of the run: delays in thirds of a sample, amplitudes at the aux port
  int                                 path_count;
  int                                 delay_3         [     MAX_PATHS];
  int                                 level           [     MAX_PATHS];
  // Noise on every bin, with every 97th bin above 1/32 of the path power
  bit                                 noise_on;
  // A dead branch: no path, and every 97th bin 14 dB over the others, which
  // still leaves the strongest bin under 15 dB over the response's mean
  bit                                 dead_on;

  logic                               clk;
  logic                               rst_n;
  longint unsigned                    cycle;
  logic                               restart;
  logic                               capture_start;
  scv_guard_e                         guard;
  logic              [     RSI_W-1:0] plateau_lead;
  logic              [     RSI_W-1:0] plateau_trail;
  logic                               grid_valid;
  scv_chan_val_t                      grid_h;
  logic                               cir_start_valid;
  logic                               cir_start_ready;
  scv_cir_start_t                     cir_start;
  logic                               aux_req_valid;
  logic                               aux_req_ready;
  scv_aux_req_t                       aux_req;
  logic                               aux_rsp_valid;
  scv_aux_rsp_t                       aux_rsp;
  logic                               cir_done;
  scv_chest_result_t                  result;
  logic              [           1:0] auto_set;
  logic signed       [ WIN_OFS_W-1:0] centre;
  logic              [READ_LATENCY:1] read_pipe;
  logic              [ CARRIER_W-1:0] read_addr       [READ_LATENCY+1];
  int                                 errors;

  scv_tb_harness #(
      .RESET_CYCLES    (4),
      .WATCHDOG_DEFAULT(5_000_000)
  ) u_harness (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  scv_ch_cir u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .spread_thr     ({SPREAD_W'(400), SPREAD_W'(100), SPREAD_W'(20)}),
      .abort          (1'b0),
      .restart        (restart),
      .capture_start  (capture_start),
      .capture_mode   (MODE_2K),
      .capture_guard  (guard),
      .capture_count  ($bits(u_dut.capture_count)'(GRID_VALUES)),
      .capture_offset ('0),
      .capture_index  (WINDOW_INDEX),
      .plateau_lead   (plateau_lead),
      .plateau_trail  (plateau_trail),
      .grid_valid     (grid_valid),
      .grid_held      (1'b0),
      .grid_h         (grid_h),
      .cir_start_valid(cir_start_valid),
      .cir_start_ready(cir_start_ready),
      .cir_start      (cir_start),
      .aux_req_valid  (aux_req_valid),
      .aux_req_ready  (aux_req_ready),
      .aux_req        (aux_req),
      .aux_rsp_valid  (aux_rsp_valid),
      .aux_rsp        (aux_rsp),
      .cir_done       (cir_done),
      .cir_exponent   ('0),
      .result         (result),
      .auto_set       (auto_set),
      .centre         (centre)
  );

  function automatic int guard_samples(scv_guard_e code);
    return FFT_SIZE >> (5 - int'(code));
  endfunction

  // CIR bin of a delay: 2/3 sample per bin, modulo the transform size
  function automatic int bin_of(int delay_in_thirds);
    return ((delay_in_thirds >>> 1) % CIR_SIZE + CIR_SIZE) % CIR_SIZE;
  endfunction

  // Aux port: writes are taken and dropped, reads return the paths
  assign aux_req_ready = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe <= '0;
    end else begin
      read_pipe <= {read_pipe[READ_LATENCY-1:1], aux_req_valid && !aux_req.write};
    end
  end

  always_ff @(posedge clk) begin
    read_addr[1] <= aux_req.addr;
    for (int i = 2; i <= READ_LATENCY; i++) begin
      read_addr[i] <= read_addr[i-1];
    end
  end

  always_comb begin
    aux_rsp_valid = read_pipe[READ_LATENCY];
    aux_rsp       = '0;
    if (dead_on) begin
      aux_rsp.data.im = FFT_W'((int'(read_addr[READ_LATENCY]) % 97 == 50) ? 10000 : 2000);
    end else begin
      if (noise_on) begin
        aux_rsp.data.im = FFT_W'((int'(read_addr[READ_LATENCY]) % 97 == 50) ? 5800 : 2560);
      end
      for (int p = 0; p < path_count; p++) begin
        if (int'(read_addr[READ_LATENCY]) == bin_of(delay_3[p])) begin
          aux_rsp.data.re = FFT_W'(level[p]);
        end
      end
    end
  end

  // The transform finishes +done_delay cycles after it is started. Runs with
  // an even and an odd delay start the profile scans on either cycle of the
  // free-running read pair.
  int unsigned done_delay;

  initial begin
    if (!$value$plusargs("done_delay=%d", done_delay)) done_delay = 21;
    cir_start_ready = 1'b0;
    cir_done        = 1'b0;
    forever begin
      @(posedge clk);
      cir_done        <= 1'b0;
      cir_start_ready <= 1'b1;
      if (cir_start_valid && cir_start_ready) begin
        cir_start_ready <= 1'b0;
        repeat (done_delay) @(posedge clk);
        cir_done <= 1'b1;
      end
    end
  end

  // The plateau is reported some periods after the window, with its middle
  // at the given delay in samples from the window start
  task automatic set_plateau(int middle, int half_width, int shift);
    int period = FFT_SIZE + guard_samples(guard);
    plateau_lead  = WINDOW_INDEX + RSI_W'(5 * period + shift + middle - half_width);
    plateau_trail = WINDOW_INDEX + RSI_W'(5 * period + shift + middle + half_width);
  endtask

  task automatic pulse_restart();
    @(posedge clk);
    restart <= 1'b1;
    @(posedge clk);
    restart <= 1'b0;
  endtask

  // One grid capture, transform and result
  task automatic measure(output scv_chest_result_t measured);
    repeat (4) @(posedge clk);
    capture_start <= 1'b1;
    @(posedge clk);
    capture_start <= 1'b0;
    for (int g = 0; g < GRID_VALUES; g++) begin
      grid_valid <= 1'b1;
      grid_h.re  <= CELL_W'(100 + g);
      @(posedge clk);
      grid_valid <= 1'b0;
      repeat (3) @(posedge clk);
    end
    // A missing result ends the run at the harness watchdog
    do @(posedge clk); while (!result.valid);
    measured = result;
  endtask

  // One capture of the dead branch. Its response must not reach the
  // profile, so a result, if one comes, must still read the live path alone.
  task automatic dead_capture(string what, int path);
    repeat (4) @(posedge clk);
    dead_on <= 1'b1;
    capture_start <= 1'b1;
    @(posedge clk);
    capture_start <= 1'b0;
    for (int g = 0; g < GRID_VALUES; g++) begin
      grid_valid <= 1'b1;
      grid_h.re  <= CELL_W'(100 + g);
      @(posedge clk);
      grid_valid <= 1'b0;
      repeat (3) @(posedge clk);
    end
    for (int c = 0; c < 20_000; c++) begin
      @(posedge clk);
      if (result.valid) begin
        check_near({what, " spread"}, int'(result.spread), 0, TOLERANCE);
        check_near({what, " target"}, int'(result.target), path - guard_samples(guard) / 2,
                   TOLERANCE);
      end
    end
    dead_on <= 1'b0;
    @(posedge clk);
  endtask

  task automatic check_near(string what, int value, int expected, int tolerance);
    if (value < expected - tolerance || value > expected + tolerance) begin
      $display("ERROR: %s %0d, expected %0d +- %0d", what, value, expected, tolerance);
      errors++;
    end else begin
      $display("tb_ch_cir: %s %0d (expected %0d)", what, value, expected);
    end
  endtask

  // Two paths 0.6 N/3 apart. Read after the larger gap they would look
  // N/3 - d apart with the later path first. The plateau middle picks the
  // placement whose power-weighted centre lies nearer to it.
  task automatic two_paths(int shift, int middle, int early_level, bit expect_first_on_early);
    scv_chest_result_t measured;
    int first_3;
    int spread_3;
    guard      = GUARD_1_4;
    path_count = 2;
    delay_3[0] = 3 * shift;
    delay_3[1] = 3 * shift + 1229;
    level[0]   = early_level;
    level[1]   = 30000;
    set_plateau(middle + shift, 300, 0);
    pulse_restart();
    measure(measured);
    if (expect_first_on_early) begin
      first_3  = delay_3[0];
      spread_3 = delay_3[1] - delay_3[0];
    end else begin
      first_3  = delay_3[1];
      spread_3 = delay_3[0] + 3 * FFT_SIZE / 3 - delay_3[1];
    end
    check_near("two-path spread", int'(measured.spread), spread_3 / 3, TOLERANCE);
    check_near("two-path target", int'(measured.target), (first_3 - (3 * guard_samples(guard
               ) - spread_3) / 2) / 3, TOLERANCE);
    check_near("two-path centre", int'(centre), (first_3 + spread_3 / 2) / 3, TOLERANCE);
  endtask

  initial begin
    scv_chest_result_t measured;
    scv_chest_result_t held;
    int shift;
    errors        = 0;
    restart       = 1'b0;
    capture_start = 1'b0;
    grid_valid    = 1'b0;
    grid_h        = '0;
    guard         = GUARD_1_4;
    path_count    = 0;
    noise_on      = 1'b0;
    dead_on       = 1'b0;
    plateau_lead  = '0;
    plateau_trail = '0;
    if (!$value$plusargs("edge_shift=%d", shift)) shift = 0;
    // Reset is high for a moment at time zero, so wait for its release later
    wait ($time > 0 && rst_n === 1'b1);
    @(posedge clk);

    // Use case 1 in 2K: the plateau middle between the two paths picks the
    // early path, and a middle near the other span picks the other reading
    two_paths(shift, 205, 30000, 1'b1);

    // The echo then fades from presync's plateau, whose middle moves onto the
    // first path, while the average still holds it: the placement stays
    set_plateau(shift, 150, 0);
    measure(measured);
    check_near("faded-plateau spread", int'(measured.spread), 409, TOLERANCE);
    check_near("faded-plateau target", int'(measured.target), shift - (guard_samples(guard
               ) - 410) / 2, TOLERANCE);

    two_paths(shift, 546, 30000, 1'b0);
    // The early path faded 8 dB at the start of the fill. The plateau middle
    // then lies just before the strong late path, nearer the span centre of
    // the wrong reading (546) than of the right one (205), but nearer the
    // weighted centre of the right one (353) than of the wrong one (447).
    two_paths(shift, 380, 12000, 1'b1);

    // An echo longer than the guard: the strongest guard-length window holds
    // the strong path and not the weak one
    guard      = GUARD_1_32;
    path_count = 2;
    delay_3[0] = 3 * shift;
    delay_3[1] = 3 * shift + 288;
    level[0]   = 30000;
    level[1]   = 20000;
    set_plateau(shift, 16, 0);
    pulse_restart();
    measure(measured);
    check_near("long-echo spread", int'(measured.spread), 96, TOLERANCE);
    $display("tb_ch_cir: long-echo target %0d", int'(measured.target));
    if (!(int'(measured.target) <= shift + 1 && shift - 1 < int'(measured.target) + guard_samples(
            guard
        ))) begin
      $display("ERROR: window at %0d misses the strong path at %0d", measured.target, shift);
      errors++;
    end
    if (int'(measured.target) <= shift + 96 && shift + 96 < int'(measured.target) + guard_samples(
            guard
        )) begin
      $display("ERROR: window at %0d holds the weak path at %0d", measured.target, shift + 96);
      errors++;
    end

    // Hysteresis: a single path that moves by one sample leaves the target
    // where it was, and one that moves by 30 samples moves it
    guard      = GUARD_1_4;
    path_count = 1;
    delay_3[0] = 3 * (shift + 100);
    level[0]   = 30000;
    set_plateau(shift + 100, 300, 0);
    pulse_restart();
    measure(held);
    check_near("single-path target", int'(held.target), shift + 100 - guard_samples(guard) / 2,
               TOLERANCE);
    delay_3[0] = 3 * (shift + 101);
    for (int i = 0; i < 12; i++) begin
      measure(measured);
      if (measured.target != held.target) begin
        $display("ERROR: target moved from %0d to %0d within the hysteresis", held.target,
                 measured.target);
        errors++;
      end
    end
    delay_3[0] = 3 * (shift + 130);
    for (int i = 0; i < 16; i++) begin
      measure(measured);
    end
    check_near("moved-path target", int'(measured.target), shift + 130 - guard_samples(guard) / 2,
               HYSTERESIS + TOLERANCE);

    // A restart takes the next profile alone, whatever the average held
    delay_3[0] = 3 * (shift - 200);
    set_plateau(shift - 200, 300, 0);
    pulse_restart();
    measure(measured);
    check_near("restarted target", int'(measured.target), shift - 200 - guard_samples(guard) / 2,
               TOLERANCE);
    check_near("restarted spread", int'(measured.spread), 0, TOLERANCE);

    // Noise on the pilots raises the floor: bins 11 dB above the quiet mean
    // but over 1/32 of the path do not count for the spread, and the
    // narrowest set is kept
    noise_on   = 1'b1;
    delay_3[0] = 3 * (shift + 60);
    set_plateau(shift + 60, 300, 0);
    pulse_restart();
    measure(measured);
    check_near("noisy spread", int'(measured.spread), 0, TOLERANCE);
    check_near("noisy target", int'(measured.target), shift + 60 - guard_samples(guard) / 2,
               TOLERANCE);
    check_near("noisy set", int'(measured.fi_set), 0, 0);
    noise_on   = 1'b0;

    // Branch 1 dead, branches alternating. The dead branch's first response
    // after a restart does not start the average, and later ones leave it.
    delay_3[0] = 3 * (shift + 40);
    level[0]   = 30000;
    set_plateau(shift + 40, 300, 0);
    pulse_restart();
    dead_capture("dead-first", shift + 40);
    for (int i = 0; i < 4; i++) begin
      measure(measured);
      check_near("live spread", int'(measured.spread), 0, TOLERANCE);
      check_near("live target", int'(measured.target), shift + 40 - guard_samples(guard) / 2,
                 TOLERANCE);
      dead_capture("dead", shift + 40);
    end

    // A faded branch whose path stands 20 dB over the noise of each bin
    // still shows it, so it starts the average alone
    noise_on = 1'b1;
    level[0] = 2560 * 10;
    pulse_restart();
    measure(measured);
    check_near("faded spread", int'(measured.spread), 0, TOLERANCE);
    check_near("faded target", int'(measured.target), shift + 40 - guard_samples(guard) / 2,
               TOLERANCE);
    noise_on = 1'b0;

    if (errors != 0) begin
      $fatal(1, "tb_ch_cir: FAIL");
    end
    $display("tb_ch_cir: PASS");
    $finish;
  end

endmodule
