// Window placement: scv_ctrl_window against a framer model and a chest that reports late
module tb_ctrl_window;
  import scv_pkg::*;

  // The framer takes one sample every SAMPLE_CYCLES, the closest spacing the
  // real framer accepts. Chest reports the target of window j while window
  // j + RESULT_LAG is collected, at a random cycle of that period.
  localparam int SAMPLE_CYCLES = 3;
  localparam int RESULT_LAG = 4;
  localparam int DEAD = 2;
  localparam int JUDGE_MARGIN = 4;

  logic                                 clk;
  logic                                 rst_n;
  longint unsigned                      cycle;
  logic                                 clear;
  logic                                 active;
  logic                                 boundary;
  scv_tag_t                             boundary_tag;
  logic                                 window_bad;
  logic              [ VERDICT_W-1:0]   window_bad_index;
  scv_mode_e                            mode;
  scv_guard_e                           guard;
  scv_chest_result_t                    chest_result;
  logic                                 move_valid;
  logic signed       [ WIN_OFS_W-1:0]   move_samples;

  scv_tb_harness #(
      .RESET_CYCLES    (4),
      .WATCHDOG_DEFAULT(20_000_000)
  ) u_harness (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  scv_ctrl_window u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .active      (active),
      .boundary    (boundary),
      .boundary_tag(boundary_tag),
      .mode        (mode),
      .guard       (guard),
      .chest_result(chest_result),
      .move_valid  (move_valid),
      .move_samples    (move_samples),
      .window_bad      (window_bad),
      .window_bad_index(window_bad_index)
  );

  int errors;

  // ---------------------------------------------------------------------------
  // Framer model: the start and move arithmetic of scv_fft_framer, cycle by cycle
  // ---------------------------------------------------------------------------
  int       period;
  int       window_len;
  logic     run;
  int       sample_index;
  int       sample_timer;
  logic     in_valid;
  logic     sample_valid_q;
  logic     due_q;
  int       next_start_q;
  int       pending_q;
  int       win_offset_q;
  int       collect_left;
  logic     start_now;

  // One entry per window: where it really started and what its tag says
  int       win_phys       [$];
  int       win_tag        [$];
  int       ref_start;

  assign in_valid  = run && (sample_timer == 0);
  assign start_now = run && sample_valid_q && due_q && (collect_left == 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_timer   <= 0;
      sample_index   <= 0;
      sample_valid_q <= 1'b0;
      due_q          <= 1'b0;
      next_start_q   <= 0;
      pending_q      <= 0;
      win_offset_q   <= 0;
      collect_left   <= 0;
      boundary       <= 1'b0;
      boundary_tag   <= '0;
    end else if (!run) begin
      sample_timer   <= 0;
      sample_valid_q <= 1'b0;
      due_q          <= 1'b0;
      next_start_q   <= sample_index + period;
      pending_q      <= 0;
      win_offset_q   <= 0;
      collect_left   <= 0;
      boundary       <= 1'b0;
    end else begin
      sample_timer   <= (sample_timer == SAMPLE_CYCLES - 1) ? 0 : sample_timer + 1;
      sample_valid_q <= in_valid;
      boundary       <= start_now;
      // The tag is written the cycle after the strobe, as the framer does
      if (boundary) begin
        boundary_tag            <= '0;
        boundary_tag.count      <= SYM_CNT_W'(win_phys.size() - 1);
        boundary_tag.win_offset <= WIN_OFS_W'(win_tag[win_tag.size()-1]);
      end
      if (in_valid) begin
        sample_index <= sample_index + 1;
        due_q        <= (sample_index - next_start_q) >= 0;
      end

      if (start_now) begin
        next_start_q <= sample_index - 1 + period;
        pending_q    <= move_valid ? pending_q + int'(move_samples) : pending_q;
        collect_left <= window_len - 1;
        win_phys.push_back(sample_index - 1);
        win_tag.push_back(win_offset_q);
      end else begin
        next_start_q <= next_start_q + pending_q;
        pending_q    <= move_valid ? int'(move_samples) : 0;
        if (sample_valid_q && collect_left != 0) begin
          collect_left <= collect_left - 1;
        end
      end
      if (move_valid) begin
        win_offset_q <= win_offset_q + int'(move_samples);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Chest model: the target of a window, measured on its real position and
  // shifted back by its tag, reported RESULT_LAG windows later
  // ---------------------------------------------------------------------------
  int   first_path;
  int   spread;
  int   jitter;
  int   result_at;
  int   reported;
  int   first_report;

  function automatic int target_of(int window);
    int delay;
    delay = (ref_start + window * period + first_path) - win_phys[window];
    return delay - (guard_len(mode, guard) - spread) / 2 + win_tag[window];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chest_result <= '0;
      result_at    <= -1;
      reported     <= 0;
    end else begin
      chest_result.valid <= 1'b0;
      if (boundary && run) begin
        if (win_phys.size() == 1) begin
          ref_start <= win_phys[0];
        end
        // The next report falls somewhere in this window's period
        result_at <= $urandom_range(period * SAMPLE_CYCLES - 2, 0);
      end else if (result_at > 0) begin
        result_at <= result_at - 1;
      end else if (result_at == 0) begin
        result_at <= -1;
        if (win_phys.size() > RESULT_LAG) begin
          chest_result.valid  <= 1'b1;
          chest_result.target <= WIN_OFS_W'(target_of(win_phys.size() - 1 - RESULT_LAG)
                                            + $urandom_range(2 * jitter, 0) - jitter);
          chest_result.spread <= SPREAD_W'(spread);
          reported            <= reported + 1;
          if (reported == 0) first_report <= win_phys.size() - 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks on every move
  // ---------------------------------------------------------------------------
  int total;
  int goal;
  int moves;
  bit reported_bad[int];

  // A reported index names the latest window with that count modulo the map
  always @(posedge clk) begin
    int w;
    if (rst_n && window_bad) begin
      w = win_phys.size() - 1;
      while (w >= 0 && (w % NUM_VERDICTS) != int'(window_bad_index)) w--;
      if (w >= 0) reported_bad[w] = 1'b1;
    end
  end

  always @(posedge clk) begin
    int step;
    int guard_samples;
    int left;
    step          = int'(move_samples);
    guard_samples = int'(guard_len(mode, guard));
    if (rst_n && move_valid) begin
      moves <= moves + 1;
      total <= total + step;
      if (!$past(boundary)) begin
        $error("move %0d not in the cycle after a strobe", step);
        errors++;
      end
      if (step == 0 || step >= guard_samples || step <= -guard_samples) begin
        $error("move %0d beyond one guard of %0d", step, guard_samples);
        errors++;
      end
      // No move may pass the target: the committed moves that no result has
      // measured yet are already counted
      left = goal - total - step;
      if ((goal - total) * left < 0 && (left > DEAD + jitter || left < -DEAD - jitter)) begin
        $error("move %0d overshoots: target %0d, total before %0d", step, goal, total);
        errors++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  // A case runs from acquisition for a number of windows. Every window must
  // start where its tag says. Every window must sit at the target from the
  // third after the one in which the first result arrived, plus one window
  // per extra guard of distance. The slack of one window covers a result that
  // a shortened period pushes past the next strobe.
  task automatic run_case(input string name, input scv_mode_e case_mode, input scv_guard_e case_guard,
                          input int case_first, input int case_spread, input int case_jitter,
                          input int windows, input int max_moves);
    int guard_samples;
    int window_error;
    int settle;
    int reach;
    int half;
    int distance;
    mode       = case_mode;
    guard      = case_guard;
    window_len = 1 << fft_log2(case_mode);
    period     = window_len + int'(guard_len(case_mode, case_guard));
    first_path = case_first;
    spread     = case_spread;
    jitter     = case_jitter;
    goal       = case_first - (int'(guard_len(case_mode, case_guard)) - case_spread) / 2;
    total      = 0;
    moves      = 0;
    reported   = 0;
    reported_bad.delete();
    win_phys.delete();
    win_tag.delete();
    @(negedge clk);
    run    = 1'b0;
    active = 1'b0;
    clear  = 1'b1;
    repeat (4) @(negedge clk);
    clear  = 1'b0;
    run    = 1'b1;
    active = 1'b1;
    wait (win_phys.size() == windows);
    @(negedge clk);
    run    = 1'b0;
    active = 1'b0;
    repeat (4) @(negedge clk);

    guard_samples = int'(guard_len(case_mode, case_guard));
    reach         = goal < 0 ? -goal : goal;
    settle        = first_report + 3 + (reach - 1) / (guard_samples - 1);
    for (int w = 0; w < win_phys.size(); w++) begin
      window_error = (win_phys[w] - win_phys[0] - w * period) - win_tag[w];
      if (window_error != 0) begin
        $error("%s: window %0d starts %0d samples away from its tag", name, w, window_error);
        errors++;
      end
      if (w >= settle && (win_tag[w] - goal > DEAD + jitter || win_tag[w] - goal < -DEAD - jitter)) begin
        $error("%s: window %0d at %0d, target %0d", name, w, win_tag[w], goal);
        errors++;
      end
    end
    // Window verdicts: every window outside the span free of intersymbol
    // interference and still among the last eight at a result is reported,
    // and no window inside it is
    half = (guard_samples - case_spread) / 2 + JUDGE_MARGIN;
    for (int w = 0; w < win_phys.size(); w++) begin
      distance = win_tag[w] - goal;
      if (distance < 0) distance = -distance;
      if (reported_bad.exists(w) && (distance <= half - jitter || case_spread > guard_samples)) begin
        $error("%s: window %0d reported at %0d from the target, half span %0d", name, w, distance,
               half);
        errors++;
      end
      if (!reported_bad.exists(w) && case_spread <= guard_samples && distance > half + jitter
          && w + 7 >= first_report
          && w < win_phys.size() - 2) begin
        $error("%s: window %0d at %0d from the target not reported, half span %0d", name, w,
               distance, half);
        errors++;
      end
    end
    if (settle >= win_phys.size()) begin
      $error("%s: the run ends before the window can settle", name);
      errors++;
    end
    if (moves > max_moves) begin
      $error("%s: %0d moves, at most %0d expected", name, moves, max_moves);
      errors++;
    end
    $display("%s: guard %0d, target %0d, %0d moves, last window %0d, settled from window %0d of %0d, %0d reported bad",
             name, guard_samples, goal, moves, win_tag[win_tag.size()-1], settle, win_phys.size(),
             reported_bad.size());
  endtask

  initial begin
    errors = 0;
    run    = 1'b0;
    active = 1'b0;
    clear  = 1'b0;
    mode   = MODE_2K;
    guard  = GUARD_1_4;
    period = 2560;
    window_len = 2048;
    @(posedge rst_n);
    repeat (4) @(posedge clk);

    // A single path on the first window: one move to the guard centre
    run_case("2k_g4_single", MODE_2K, GUARD_1_4, 0, 0, 0, 12, 1);
    // Review R3: 300 samples off the first path at guard 1/32 needs several
    // guard-bounded steps, and none may overshoot while results lag
    run_case("2k_g32_far", MODE_2K, GUARD_1_32, -300, 0, 0, 20, 6);
    // Use case 1 from the later path: one move of 1842 samples
    run_case("8k_g4_later_path", MODE_8K, GUARD_1_4, -1638, 1638, 0, 10, 1);
    // A window that starts early moves later
    run_case("2k_g8_early", MODE_2K, GUARD_1_8, 228, 40, 0, 12, 1);
    // Targets that jitter by a sample cause no moves after the first
    run_case("2k_g16_jitter", MODE_2K, GUARD_1_16, -40, 10, 1, 20, 1);
    // Paths wider than the guard: no window is free of intersymbol
    // interference, so none is reported
    run_case("2k_g32_long_echo", MODE_2K, GUARD_1_32, -50, 96, 0, 12, 1);

    if (errors == 0) begin
      $display("tb_ctrl_window PASSED");
    end else begin
      $display("tb_ctrl_window FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
