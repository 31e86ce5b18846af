// Guard correlator against generated OFDM signals with known timing and offset
module tb_presync;
  import scv_pkg::*;

  localparam int FRAC_TOLERANCE = 3277;  // 0.05 carrier
  localparam int EDGE_LATE = 3;
  localparam int WEIGHT_ONE = 16;

  logic                clk;
  logic                rst_n;
  logic                in_valid;
  scv_rsample_t        in_sample;
  scv_presync_cmd_t    cmd;
  logic                result_valid;
  scv_presync_result_t result;

  longint unsigned     cycle;

  scv_tb_harness #(
      .HALF_PERIOD     (1),
      .RESET_CYCLES    (3),
      .WATCHDOG_DEFAULT(30_000_000)
  ) u_harness (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  scv_presync #(
      .rsample_t(scv_rsample_t),
      .cmd_t    (scv_presync_cmd_t),
      .result_t (scv_presync_result_t)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_sample   (in_sample),
      .cmd         (cmd),
      .result_valid(result_valid),
      .result      (result)
  );

  // One generated case: header and samples
  class signal_case;
    string  name;
    int     blind;
    int     mode;
    int     guard;
    longint base;
    longint first_start;
    int     period;
    longint period_milli;
    int     frac;
    int     deadline;
    int     track;
    int     edge_low;
    int     start_low;
    int     start_high;
    int     expect_found;
    int     noise_symbols;
    int     reset_at;
    longint step_at;
    int     step;
    int     wide;
    int     retry_at;
    int     must_retry;
    int     length;
    int     weights_from;
    int     fd;

    // The last header field is optional: from that sample on, both branch
    // weights of the case's lag must be one
    function bit open(string path);
      string header;
      int    fields;
      fd = $fopen(path, "r");
      if (fd == 0 || $fgets(header, fd) == 0) begin
        return 1'b0;
      end
      fields = $sscanf(
          header,
          "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          name,
          blind,
          mode,
          guard,
          base,
          first_start,
          period,
          frac,
          deadline,
          track,
          edge_low,
          start_low,
          start_high,
          expect_found,
          noise_symbols,
          period_milli,
          reset_at,
          step_at,
          step,
          wide,
          retry_at,
          must_retry,
          length,
          weights_from
      );
      if (fields == 24) begin
        return 1'b1;
      end
      weights_from = -1;
      fields = $sscanf(
          header,
          "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          name,
          blind,
          mode,
          guard,
          base,
          first_start,
          period,
          frac,
          deadline,
          track,
          edge_low,
          start_low,
          start_high,
          expect_found,
          noise_symbols,
          period_milli,
          reset_at,
          step_at,
          step,
          wide,
          retry_at,
          must_retry,
          length
      );
      return fields == 23;
    endfunction

    function bit next(output scv_rsample_t sample, input longint index);
      int re[2];
      int im[2];
      int blank[2];
      if ($fscanf(
              fd, "%h %h %h %h %h %h\n", re[0], im[0], blank[0], re[1], im[1], blank[1]
          ) != 6) begin
        return 1'b0;
      end
      sample.index = RSI_W'(index);
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        sample.branch[b].value.re = SAMPLE_W'(re[b]);
        sample.branch[b].value.im = SAMPLE_W'(im[b]);
        sample.branch[b].blank    = blank[b][0];
      end
      return 1'b1;
    endfunction
  endclass

  // Checks every result against the expected timing, offset and mode
  class scoreboard;
    signal_case expected;
    int         found_count;
    int         track_count;
    int         lost_count;
    int         reset_sample;
    int         found_after_reset;
    int         first_found_sample;
    int         errors;

    function new(signal_case c);
      expected           = c;
      found_count        = 0;
      track_count        = 0;
      lost_count         = 0;
      reset_sample       = -1;
      found_after_reset  = 0;
      first_found_sample = -1;
      errors             = 0;
    endfunction

    // Distance from the nearest expected symbol start, with the received
    // period stretched by the clock offset. Symbols after a timing step
    // start later by the step.
    function int offset_in_period(longint value);
      longint origin = expected.first_start;
      longint delta;
      longint symbol;
      if (expected.step_at >= 0 && ((value - expected.step_at) & 64'hFFFF_FFFF) < 64'h8000_0000) begin
        origin += longint'(expected.step);
      end
      delta = (value - origin) & 64'hFFFF_FFFF;
      if (delta >= 64'h8000_0000) begin
        delta -= 64'h1_0000_0000;
      end
      symbol = (delta * 1000 + expected.period_milli / 2) / expected.period_milli;
      return int'(delta - (symbol * expected.period_milli + 500) / 1000);
    endfunction

    function int step_tolerance();
      return (expected.period - ((expected.mode != 0) ? 8192 : 2048)) / 8;
    endfunction

    function void check(scv_presync_result_t r, int samples, bit searching);
      int start_offset;
      int edge_offset;
      int trail_offset;
      int frac_error;
      int frac_value;
      if (!r.found) begin
        if (searching) begin
          $display("ERROR: %s: result without a confirmed peak during search", expected.name);
          errors++;
        end else begin
          $display("  %s: track window without a confirmed peak, metric %0d at sample %0d",
                   expected.name, r.metric, samples);
          lost_count++;
          // Across a timing step every window still holds a guard peak, and
          // the start must follow it at once rather than split the step
          if (expected.step_at >= 0) begin
            start_offset = offset_in_period(longint'(r.start));
            if (start_offset < -step_tolerance() || start_offset > step_tolerance()) begin
              $display("ERROR: %s: unconfirmed window start off by %0d samples", expected.name,
                       start_offset);
              errors++;
            end
          end
        end
        return;
      end
      if (expected.expect_found == 0) begin
        $display("ERROR: %s: peak confirmed in noise, mode %0d guard %0d at sample %0d",
                 expected.name, r.mode, r.guard, samples);
        errors++;
        return;
      end
      start_offset = offset_in_period(longint'(r.start));
      edge_offset  = offset_in_period(longint'(r.plateau_edge));
      trail_offset = offset_in_period(longint'(r.plateau_trail));
      frac_error   = int'(16'(r.frac_freq - 16'(expected.frac)));
      if (frac_error >= 32768) begin
        frac_error -= 65536;
      end
      frac_value = int'(r.frac_freq);
      if (frac_value >= 32768) begin
        frac_value -= 65536;
      end
      $display(
          "  %s: %s mode %0d guard %0d start %0d edge %0d trail %0d frac %0d (err %0d) metric %0d at sample %0d",
          expected.name, searching ? "search" : "track", r.mode, r.guard, start_offset,
          edge_offset, trail_offset, frac_value, frac_error, r.metric, samples);
      if (int'(r.mode) != expected.mode || int'(r.guard) != expected.guard) begin
        $display("ERROR: %s: mode %0d guard %0d, expected %0d %0d", expected.name, r.mode, r.guard,
                 expected.mode, expected.guard);
        errors++;
      end
      if (start_offset < -expected.start_low || start_offset > expected.start_high) begin
        $display("ERROR: %s: start off by %0d samples", expected.name, start_offset);
        errors++;
      end
      if (edge_offset < -expected.edge_low || edge_offset > EDGE_LATE
          || edge_offset > start_offset) begin
        $display("ERROR: %s: plateau edge off by %0d samples", expected.name, edge_offset);
        errors++;
      end
      // The trailing edge mirrors the leading one about the path span: at or
      // after the start, and late by no more than the last path plus the
      // leading edge's own allowance
      if (trail_offset < start_offset - expected.start_low
          || trail_offset > expected.start_high + expected.edge_low) begin
        $display("ERROR: %s: plateau trailing edge off by %0d samples", expected.name,
                 trail_offset);
        errors++;
      end
      if (frac_error > FRAC_TOLERANCE || frac_error < -FRAC_TOLERANCE) begin
        $display("ERROR: %s: fractional frequency error %0d", expected.name, frac_error);
        errors++;
      end
      if (reset_sample >= 0) begin
        found_after_reset++;
      end
      if (searching) begin
        found_count++;
        if (first_found_sample < 0) begin
          first_found_sample = samples;
        end
      end else begin
        track_count++;
      end
    endfunction
  endclass

  int samples_driven;
  int total_errors;
  int seed;

  task automatic run_case(string path);
    signal_case   c = new();
    scoreboard    board;
    scv_rsample_t sample;
    bit           searching = 1'b1;
    bit           retried;
    int           gap;
    int           weights_checked;
    int           weights_wrong;

    if (!c.open(path)) begin
      $display("ERROR: cannot read %s", path);
      total_errors++;
      return;
    end
    board = new(c);
    $display("case %s: mode %0d guard %0d blind %0d, %0d samples", c.name, c.mode, c.guard,
             c.blind, c.length);

    // Fresh correlator for every case
    in_valid = 1'b0;
    cmd = '0;
    u_harness.apply_reset(3);
    @(posedge clk);
    cmd.search <= 1'b1;
    cmd.blind  <= (c.blind != 0);
    cmd.mode   <= (c.blind != 0) ? MODE_2K : scv_mode_e'(c.mode);
    cmd.guard  <= (c.blind != 0) ? GUARD_1_32 : scv_guard_e'(c.guard);
    cmd.wide   <= (c.wide != 0);
    samples_driven = 0;
    retried = 1'b0;
    weights_checked = 0;
    weights_wrong = 0;

    fork
      begin : drive
        while (c.next(
            sample, c.base + samples_driven
        )) begin
          in_valid  <= 1'b1;
          in_sample <= sample;
          samples_driven++;
          @(posedge clk);
          in_valid <= 1'b0;
          gap = 15 + $urandom_range(60);
          repeat (gap) @(posedge clk);

          // Branch weights of a case with two live branches
          if (c.weights_from >= 0 && samples_driven >= c.weights_from) begin
            weights_checked++;
            for (int b = 0; b < NUM_BRANCHES; b++) begin
              if (int'(u_dut.weight[c.mode][b]) != WEIGHT_ONE) begin
                if (weights_wrong == 0) begin
                  $display("ERROR: %s: branch %0d weight %0d/16 at sample %0d, both live", c.name,
                           b, u_dut.weight[c.mode][b], samples_driven);
                end
                weights_wrong++;
              end
            end
          end

          // Reset in mid-traffic, with a sample in the first cycle after it
          if (samples_driven == c.reset_at) begin
            u_harness.apply_reset(4);
            board.reset_sample = samples_driven;
            @(posedge clk);
          end

          // A first attempt without a confirmed peak is retried with the
          // wider timing window, as the sequencer does
          if (samples_driven == c.retry_at && board.first_found_sample < 0) begin
            cmd.search <= 1'b0;
            @(posedge clk);
            cmd.search <= 1'b1;
            cmd.wide   <= 1'b1;
            retried = 1'b1;
            $display("  %s: no peak in the first attempt, retry with the wide window", c.name);
          end
        end
      end
      begin : monitor
        forever begin
          @(posedge clk);
          if (result_valid) begin
            board.check(result, samples_driven, searching);
            if (searching && result.found && c.track != 0) begin
              searching = 1'b0;
              cmd.search <= 1'b0;
            end
          end
        end
      end
    join_any
    disable fork;
    repeat (200) @(posedge clk);
    $fclose(c.fd);

    if (c.weights_from >= 0 && (weights_checked == 0 || weights_wrong != 0)) begin
      $display("ERROR: %s: %0d wrong branch weights in %0d samples checked", c.name, weights_wrong,
               weights_checked);
      board.errors++;
    end

    if (samples_driven != c.length || c.length == 0) begin
      $display("ERROR: %s: drove %0d of %0d samples", c.name, samples_driven, c.length);
      board.errors++;
    end

    if (c.expect_found != 0
        && (board.first_found_sample < 0 || board.first_found_sample > c.deadline)) begin
      $display("ERROR: %s: first confirmed peak at sample %0d, deadline %0d", c.name,
               board.first_found_sample, c.deadline);
      board.errors++;
    end
    if (c.must_retry != 0 && !retried) begin
      $display("ERROR: %s: peak confirmed in the first attempt, outside its tolerance", c.name);
      board.errors++;
    end
    if (c.retry_at >= 0 && !retried && board.first_found_sample > c.retry_at) begin
      $display("ERROR: %s: first attempt ran past its end without a retry", c.name);
      board.errors++;
    end
    if (c.reset_at >= 0 && board.found_after_reset == 0) begin
      $display("ERROR: %s: no confirmed peak after the reset in mid-traffic", c.name);
      board.errors++;
    end
    if (c.track != 0 && c.noise_symbols > 0 && board.lost_count == 0) begin
      $display("ERROR: %s: no unconfirmed window after the signal stopped", c.name);
      board.errors++;
    end
    if (c.track != 0 && board.track_count < 2) begin
      $display("ERROR: %s: only %0d confirmed peaks while tracking", c.name, board.track_count);
      board.errors++;
    end
    begin
      // Sample index of the first generated symbol
      automatic longint fft_size = (c.mode != 0) ? 8192 : 2048;
      automatic longint lead = ((c.first_start - c.base) & 64'hFFFF_FFFF) - (c.period - fft_size);
      if (board.first_found_sample >= 0) begin
        $display(
            "case %s: %0d peaks in search, %0d in tracking, first %0.2f periods after the first symbol began: %s",
            c.name, board.found_count, board.track_count,
            real'(longint'(board.first_found_sample) - lead) / c.period,
            board.errors == 0 ? "PASS" : "FAIL");
      end else begin
        $display("case %s: no peak confirmed: %s", c.name, board.errors == 0 ? "PASS" : "FAIL");
      end
    end
    total_errors += board.errors;
  endtask

  initial begin
    string list_path;
    string path;
    int    list_fd;
    int    case_count;
    total_errors = 0;
    case_count   = 0;
    in_valid     = 1'b0;
    cmd          = '0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    if (!$value$plusargs("cases=%s", list_path)) begin
      $fatal(1, "tb_presync: +cases=<list> missing");
    end
    list_fd = $fopen(list_path, "r");
    if (list_fd == 0) begin
      $fatal(1, "tb_presync: cannot open %s", list_path);
    end
    while ($fscanf(
        list_fd, "%s\n", path
    ) == 1) begin
      run_case(path);
      case_count++;
    end
    $fclose(list_fd);
    if (case_count == 0) begin
      $fatal(1, "tb_presync: no cases");
    end
    if (total_errors != 0) begin
      $display("tb_presync: FAIL (%0d errors in %0d cases)", total_errors, case_count);
      $fatal(1, "tb_presync failed");
    end
    $display("tb_presync: PASS (%0d cases)", case_count);
    $finish;
  end

endmodule
