// Peak tracker for one mode and guard hypothesis of the guard correlator
//
// The running correlation sum is examined in windows of one symbol period.
// Each window keeps its largest magnitude and two runs of samples around it,
// measured against the previous window's peak: the run above 3/4 gives the
// plateau's leading and trailing edges, and the centre of the run above 1/2 gives a position that,
// unlike the maximum, does not wander across the flat top that a wrong guard
// length produces. A peak is significant when it is more than twice the
// window mean and 4.5 times the mean of the quiet samples (those below half
// the running maximum), and confirmed when its run centre also repeats one
// period after the last significant one, so only the right guard repeats at
// its own period. On a retry (wide) the repeat may be off by twice as much.
// The first significant window after a restart has no thresholds yet, so its
// centre is only its maximum. With the mode and guard known (plateau_rule),
// the next window confirms when its run above 1/2 holds that maximum and is
// wider than a single path's triangle can be at that threshold, because the
// maximum of two strong paths far apart wanders over the whole plateau. The
// first peak must lie between 15/16 and 5/4 of this one, because a weak first
// window (a symbol cut by a gap in the samples) sets low thresholds and widens
// the run of the next one. When the first peak was the higher one, such a
// window reports the edges of its run above 11/16 of that peak instead of 3/4,
// so the edges stay near 3/4 of its own peak.
// Position and correlation are averaged over the last two windows when both
// were significant. After a significant peak the next window is placed with
// the expected peak in its middle. It starts at once and is shorter when the
// peak lay in the first half of its own window, and otherwise the samples up
// to its start are skipped, so no window is longer than one period. The trackers
// share one multiplier, each in its own cycle after a window closes (SLOT),
// and all report together.
module scv_presync_peak
  import scv_pkg::*;
#(
    parameter  int unsigned LAG     = 2048,
    parameter  int unsigned GUARD   = 64,
    parameter  int unsigned SUM_W   = 16,
    parameter  int unsigned SLOT    = 0,
    parameter  int unsigned SLOTS   = 1,
    parameter  int unsigned COUNT_W = 16,
    // Positions inside the tracker keep only the low bits of the sample index,
    // which is enough because every difference taken spans less than two
    // periods. Full indices are rebuilt from the window's last sample.
    localparam int unsigned IDX_W   = $clog2(4 * (LAG + GUARD)) + 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    restart,
    input  logic                    wide,
    input  logic                    plateau_rule,
    input  logic                    in_valid,
    // Held by the caller from in_valid until the next sample's in_valid
    input  logic        [RSI_W-1:0] in_index,
    input  logic signed [SUM_W-1:0] in_sum_re,
    input  logic signed [SUM_W-1:0] in_sum_im,
    input  logic                    in_sums_ready,
    output logic                    out_valid,
    output logic                    out_confirmed,
    output logic        [  SUM_W:0] out_metric,
    output logic        [RSI_W-1:0] out_reference,
    output logic signed [IDX_W-1:0] out_peak_offset,
    output logic signed [IDX_W-1:0] out_edge_offset,
    output logic signed [IDX_W-1:0] out_trail_offset,
    output logic signed [  SUM_W:0] out_peak_re,
    output logic signed [  SUM_W:0] out_peak_im,

    // Shared multiplier, product registered outside
    output logic                   mul_valid,
    output logic [        SUM_W:0] mul_magnitude,
    output logic [    COUNT_W-1:0] mul_count,
    // Bits above this tracker's own sum width are zero, because its quiet
    // count is narrower than the shared one
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [SUM_W+COUNT_W:0] mul_product
    /* verilator lint_on UNUSEDSIGNAL */
);

  function automatic int unsigned isqrt(int unsigned value);
    int unsigned root = 0;
    while ((root + 1) * (root + 1) <= value) begin
      root++;
    end
    return root;
  endfunction

  localparam int unsigned PERIOD = LAG + GUARD;
  localparam int unsigned TOLERANCE = GUARD / 8 + 2;
  // Six noise standard deviations of the magnitude, sqrt(NUM_BRANCHES x GUARD / 2)
  localparam int unsigned PEAK_FLOOR = 6 * isqrt(NUM_BRANCHES * GUARD / 2);
  localparam int unsigned LAG_LOG2 = $clog2(LAG);
  localparam int unsigned GUARD_LOG2 = $clog2(GUARD);
  localparam int unsigned MAG_W = SUM_W + 1;
  localparam int unsigned POS_W = $clog2(2 * PERIOD) + 1;
  localparam int unsigned MEAN_W = MAG_W + $clog2(2 * PERIOD) + 2;
  localparam int unsigned ALIGN = SLOTS - 1 - SLOT;
  localparam logic signed [POS_W-1:0] POS_LAST = POS_W'(PERIOD - 1);
  localparam logic signed [POS_W-1:0] POS_MIDDLE = POS_W'(PERIOD / 2);
  localparam logic signed [POS_W-1:0] POS_LOW = -POS_W'(PERIOD / 2);
  localparam int unsigned EARLY = (PERIOD / 4 < 2 * GUARD) ? PERIOD / 4 : 2 * GUARD;
  localparam logic signed [POS_W-1:0] POS_EARLY = POS_W'(EARLY);
  localparam logic signed [IDX_W-1:0] TOLERANCE_HIGH = IDX_W'(TOLERANCE);
  localparam logic signed [IDX_W-1:0] TOLERANCE_LOW = -IDX_W'(TOLERANCE);

  // Plateau width test, threshold over peak in 1/32 steps
  localparam int unsigned RATIO_W = 6;
  localparam int unsigned RATIO_ONE = 32;
  localparam int unsigned SPAN_W = RATIO_W + GUARD_LOG2;
  localparam int unsigned WIDTH_MARGIN = GUARD / 16 + 2;
  localparam int unsigned WIDTH_FLOOR = GUARD / 4;
  // The width test needs the first peak between 15/16 and 5/4 of this one.
  // A lower first peak puts the run above 3/4 of it low on the flank and the
  // edge early, and a higher one puts even the run above 11/16 of it high on
  // the noisy top.
  localparam logic [RATIO_W-1:0] RATIO_WIDE_MIN = RATIO_W'(15);
  localparam logic [RATIO_W-1:0] RATIO_WIDE_MAX = RATIO_W'(19);
  // Edges from the run above 11/16 once the first peak is 1/16 above this one
  localparam logic [RATIO_W-1:0] RATIO_MIDDLE = RATIO_W'(17);

  // One step of restoring division, quotient bit on top
  function automatic logic [MAG_W:0] divide_step(logic [MAG_W-1:0] remainder,
                                                 logic [MAG_W-1:0] divisor);
    logic [MAG_W:0] doubled;
    doubled = {remainder, 1'b0};
    if (doubled >= {1'b0, divisor}) begin
      return {1'b1, MAG_W'(doubled - {1'b0, divisor})};
    end
    return {1'b0, doubled[MAG_W-1:0]};
  endfunction

  // Stage A: absolute values
  logic        [SUM_W-1:0] abs_re_a;
  logic        [SUM_W-1:0] abs_im_a;
  logic signed [SUM_W-1:0] sum_re_a;
  logic signed [SUM_W-1:0] sum_im_a;
  logic        [IDX_W-1:0] index_low;

  assign index_low = in_index[IDX_W-1:0];
  logic ready_a;
  logic valid_a;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      abs_re_a <= in_sum_re[SUM_W-1] ? SUM_W'(-in_sum_re) : SUM_W'(in_sum_re);
      abs_im_a <= in_sum_im[SUM_W-1] ? SUM_W'(-in_sum_im) : SUM_W'(in_sum_im);
      sum_re_a <= in_sum_re;
      sum_im_a <= in_sum_im;
      ready_a  <= in_sums_ready;
    end
  end

  // Stage B: larger and smaller part
  logic [SUM_W-1:0] larger_b;
  logic [SUM_W-1:0] smaller_b;
  logic             valid_b;

  always_ff @(posedge clk) begin
    if (valid_a) begin
      larger_b  <= (abs_re_a > abs_im_a) ? abs_re_a : abs_im_a;
      smaller_b <= (abs_re_a > abs_im_a) ? abs_im_a : abs_re_a;
    end
  end

  // Stage C: magnitude, max + min / 2
  logic [MAG_W-1:0] mag_c;
  logic             valid_c;

  always_ff @(posedge clk) begin
    if (valid_b) begin
      mag_c <= MAG_W'(larger_b) + MAG_W'(smaller_b >> 1);
    end
  end

  // Window state
  logic signed [ POS_W-1:0] position;
  logic        [ MAG_W-1:0] peak_mag;
  logic signed [ POS_W-1:0] peak_position;
  logic        [ IDX_W-1:0] peak_index;
  logic signed [ SUM_W-1:0] peak_re;
  logic signed [ SUM_W-1:0] peak_im;
  logic        [MEAN_W-1:0] mag_sum;
  logic        [MEAN_W-1:0] quiet_sum;
  logic        [ POS_W-1:0] quiet_count;
  logic                     quiet;

  // Runs around the maximum: upper (3/4) for the edge, middle (11/16) for the
  // edge of a wide plateau, lower (1/2) for the centre
  logic        [ MAG_W-1:0] upper_threshold;
  logic        [ MAG_W-1:0] middle_threshold;
  logic        [ MAG_W-1:0] lower_threshold;
  logic                     upper_last;
  logic                     middle_last;
  logic                     lower_last;
  logic        [ IDX_W-1:0] upper_start;
  logic        [ IDX_W-1:0] middle_start;
  logic        [ IDX_W-1:0] lower_start;
  logic        [ IDX_W-1:0] edge_index;
  logic        [ IDX_W-1:0] trail_index;
  logic                     in_upper_run;
  logic        [ IDX_W-1:0] middle_edge_index;
  logic        [ IDX_W-1:0] middle_trail_index;
  logic                     in_middle_run;
  logic        [ IDX_W-1:0] lower_first;
  logic        [ IDX_W-1:0] lower_last_index;
  logic                     in_lower_run;

  // Closed window, held until the next window closes
  logic        [ MAG_W-1:0] window_mag;
  logic signed [ POS_W-1:0] window_position;
  logic        [ RSI_W-1:0] window_reference;
  logic        [ IDX_W-1:0] window_index;
  logic        [ IDX_W-1:0] window_edge;
  logic        [ IDX_W-1:0] window_trail;
  logic        [ IDX_W-1:0] window_middle_edge;
  logic        [ IDX_W-1:0] window_middle_trail;
  logic        [ IDX_W-1:0] window_first;
  logic        [ IDX_W-1:0] window_last;
  logic        [MEAN_W-1:0] window_sum;
  logic        [MEAN_W-1:0] window_quiet_sum;
  logic        [ POS_W-1:0] window_quiet_count;
  logic                     window_ready;
  logic signed [ SUM_W-1:0] window_re;
  logic signed [ SUM_W-1:0] window_im;

  // History of the last evaluated window
  logic                     last_significant;
  logic                     recentred;
  logic        [ IDX_W-1:0] expected_center;
  logic        [ IDX_W-1:0] expected_index;
  logic signed [ SUM_W-1:0] last_re;
  logic signed [ SUM_W-1:0] last_im;

  logic                     counting;
  logic                     upper;
  logic                     middle;
  logic                     lower;
  logic                     new_peak;
  logic                     window_end;
  logic        [ IDX_W-1:0] upper_start_now;
  logic        [ IDX_W-1:0] lower_start_now;
  logic        [ IDX_W-1:0] edge_now;
  logic        [ IDX_W-1:0] trail_now;
  logic        [ IDX_W-1:0] middle_start_now;
  logic        [ IDX_W-1:0] middle_edge_now;
  logic        [ IDX_W-1:0] middle_trail_now;
  logic        [ IDX_W-1:0] first_now;
  logic        [ IDX_W-1:0] last_now;

  // Samples ahead of a shifted window's first position are skipped, because
  // they can still hold the tail of the peak the last window took
  assign counting        = !position[POS_W-1];

  // The thresholds are only trusted after a significant window
  assign upper           = counting && last_significant && (mag_c >= upper_threshold);
  assign middle          = counting && last_significant && (mag_c >= middle_threshold);
  assign lower           = counting && last_significant && (mag_c >= lower_threshold);
  assign new_peak        = counting && (mag_c > peak_mag);
  assign quiet           = (mag_c < (peak_mag >> 1));
  assign window_end      = (position == POS_LAST);
  assign upper_start_now = (upper && !upper_last) ? index_low : upper_start;
  assign lower_start_now = (lower && !lower_last) ? index_low : lower_start;
  assign edge_now        = upper ? upper_start_now : index_low;
  assign trail_now       = (new_peak || (in_upper_run && upper)) ? index_low : trail_index;
  assign middle_start_now = (middle && !middle_last) ? index_low : middle_start;
  assign middle_edge_now = middle ? middle_start_now : index_low;
  assign middle_trail_now = (new_peak || (in_middle_run && middle))
      ? index_low : middle_trail_index;
  assign first_now       = lower ? lower_start_now : index_low;
  assign last_now        = (new_peak || (in_lower_run && lower)) ? index_low : lower_last_index;

  // Evaluation pipeline after a window closes
  logic        [       7:1] evaluate;
  logic        [ IDX_W-1:0] peak_low;
  logic signed [ IDX_W-1:0] peak_offset;
  logic signed [ IDX_W-1:0] edge_offset;
  logic signed [ IDX_W-1:0] trail_offset;
  logic        [MEAN_W-1:0] peak_weight;
  logic        [MEAN_W-1:0] mean_weight;
  logic        [MEAN_W-1:0] quiet_weight;
  logic                     quiet_enough;
  logic        [ IDX_W-1:0] half_width;
  logic        [ IDX_W-1:0] center;
  logic signed [ IDX_W-1:0] center_delta;
  logic signed [ IDX_W-1:0] index_delta;
  logic                     significant;
  logic                     center_repeats;
  logic                     coarse_history;
  logic                     center_inside;
  logic                     wide_run;
  logic                     similar_peak;
  logic                     index_near;
  logic        [RATIO_W-1:0] ratio;
  logic        [ MAG_W-1:0] ratio_remainder;
  logic signed [   IDX_W:0] width_excess;
  logic                     middle_edges;
  logic                     plateau_edges;

  // Threshold over peak, two division steps per stage
  logic        [ MAG_W-1:0] ratio_dividend;
  logic        [   MAG_W:0] ratio_first;
  logic        [   MAG_W:0] ratio_second;

  assign ratio_dividend = evaluate[1] ? lower_threshold : ratio_remainder;
  assign ratio_first = divide_step(ratio_dividend, window_mag);
  assign ratio_second = divide_step(ratio_first[MAG_W-1:0], window_mag);

  // Widest run of a single path at this ratio, G (1 - T/M)
  logic [SPAN_W-1:0] single_span;

  assign single_span = (SPAN_W'(RATIO_W'(RATIO_ONE) - ratio) << GUARD_LOG2) >> $clog2(RATIO_ONE);

  logic signed [ IDX_W-1:0] repeat_low;
  logic signed [ IDX_W-1:0] repeat_high;

  assign repeat_low = wide ? TOLERANCE_LOW + TOLERANCE_LOW : TOLERANCE_LOW;
  assign repeat_high = wide ? TOLERANCE_HIGH + TOLERANCE_HIGH : TOLERANCE_HIGH;
  assign center_repeats = (center_delta >= repeat_low) && (center_delta <= repeat_high);
  assign index_near = (index_delta >= TOLERANCE_LOW + TOLERANCE_LOW)
      && (index_delta <= TOLERANCE_HIGH + TOLERANCE_HIGH);

  // Window close, delayed to this tracker's multiplier slot
  logic           close_now;
  logic [ SLOT:0] close_pipe;
  logic           reported;
  logic [ALIGN:0] report_pipe;

  assign close_now      = !restart && valid_c && window_end;
  assign close_pipe[0]  = close_now;
  assign report_pipe[0] = reported;
  assign out_valid      = report_pipe[ALIGN];

  if (SLOT > 0) begin : g_slot_delay
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        close_pipe[SLOT:1] <= '0;
      end else if (restart) begin
        close_pipe[SLOT:1] <= '0;
      end else begin
        close_pipe[SLOT:1] <= close_pipe[SLOT-1:0];
      end
    end
  end

  // Reports wait for the last slot, so windows that close on the same sample
  // still reach the blind decision together
  if (ALIGN > 0) begin : g_report_align
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        report_pipe[ALIGN:1] <= '0;
      end else if (restart) begin
        report_pipe[ALIGN:1] <= '0;
      end else begin
        report_pipe[ALIGN:1] <= report_pipe[ALIGN-1:0];
      end
    end
  end

  assign out_reference    = window_reference;
  assign out_peak_offset  = peak_offset;
  assign out_edge_offset  = edge_offset;
  assign out_trail_offset = trail_offset;

  assign mul_valid        = evaluate[1];
  assign mul_magnitude    = window_mag;
  assign mul_count        = COUNT_W'(window_quiet_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a            <= 1'b0;
      valid_b            <= 1'b0;
      valid_c            <= 1'b0;
      position           <= '0;
      peak_mag           <= '0;
      peak_position      <= '0;
      peak_index         <= '0;
      peak_re            <= '0;
      peak_im            <= '0;
      mag_sum            <= '0;
      quiet_sum          <= '0;
      quiet_count        <= '0;
      upper_threshold    <= '0;
      middle_threshold   <= '0;
      lower_threshold    <= '0;
      upper_last         <= 1'b0;
      middle_last        <= 1'b0;
      lower_last         <= 1'b0;
      upper_start        <= '0;
      middle_start       <= '0;
      lower_start        <= '0;
      edge_index         <= '0;
      trail_index        <= '0;
      in_upper_run       <= 1'b0;
      middle_edge_index  <= '0;
      middle_trail_index <= '0;
      in_middle_run      <= 1'b0;
      lower_first        <= '0;
      lower_last_index   <= '0;
      in_lower_run       <= 1'b0;
      window_mag         <= '0;
      window_position    <= '0;
      window_index       <= '0;
      window_edge        <= '0;
      window_trail       <= '0;
      window_middle_edge <= '0;
      window_middle_trail <= '0;
      window_first       <= '0;
      window_last        <= '0;
      window_sum         <= '0;
      window_quiet_sum   <= '0;
      window_quiet_count <= '0;
      window_ready       <= 1'b0;
      window_re          <= '0;
      window_im          <= '0;
      last_significant   <= 1'b0;
      recentred          <= 1'b0;
      expected_center    <= '0;
      coarse_history     <= 1'b0;
      center_inside      <= 1'b0;
      wide_run           <= 1'b0;
      similar_peak       <= 1'b0;
      expected_index     <= '0;
      last_re            <= '0;
      last_im            <= '0;
      evaluate           <= '0;
      peak_weight        <= '0;
      mean_weight        <= '0;
      quiet_weight       <= '0;
      quiet_enough       <= 1'b0;
      half_width         <= '0;
      center             <= '0;
      center_delta       <= '0;
      index_delta        <= '0;
      ratio              <= '0;
      ratio_remainder    <= '0;
      width_excess       <= '0;
      middle_edges       <= 1'b0;
      plateau_edges      <= 1'b0;
      significant        <= 1'b0;
      reported           <= 1'b0;
      out_confirmed      <= 1'b0;
      out_metric         <= '0;
      window_reference   <= '0;
      peak_low           <= '0;
      peak_offset        <= '0;
      edge_offset        <= '0;
      trail_offset       <= '0;
      out_peak_re        <= '0;
      out_peak_im        <= '0;
    end else begin
      valid_a  <= in_valid;
      valid_b  <= valid_a;
      valid_c  <= valid_b;
      reported <= 1'b0;
      evaluate <= {evaluate[6:1], close_pipe[SLOT]};

      if (restart) begin
        position         <= '0;
        peak_mag         <= '0;
        mag_sum          <= '0;
        quiet_sum        <= '0;
        quiet_count      <= '0;
        upper_last       <= 1'b0;
        middle_last      <= 1'b0;
        lower_last       <= 1'b0;
        in_lower_run     <= 1'b0;
        in_upper_run     <= 1'b0;
        in_middle_run    <= 1'b0;
        last_significant <= 1'b0;
        recentred        <= 1'b0;
        evaluate         <= '0;
      end else if (valid_c) begin
        // Runs around the current maximum
        upper_last  <= upper;
        middle_last <= middle;
        lower_last  <= lower;
        if (upper && !upper_last) begin
          upper_start <= index_low;
        end
        if (middle && !middle_last) begin
          middle_start <= index_low;
        end
        if (lower && !lower_last) begin
          lower_start <= index_low;
        end
        if (new_peak) begin
          peak_mag      <= mag_c;
          peak_position <= position;
          peak_index    <= index_low;
          peak_re       <= sum_re_a;
          peak_im       <= sum_im_a;
          edge_index    <= edge_now;
          middle_edge_index <= middle_edge_now;
          lower_first   <= first_now;
          in_lower_run  <= 1'b1;
          in_upper_run  <= 1'b1;
          in_middle_run <= 1'b1;
        end else begin
          if (!(in_lower_run && lower)) begin
            in_lower_run <= 1'b0;
          end
          if (!(in_upper_run && upper)) begin
            in_upper_run <= 1'b0;
          end
          if (!(in_middle_run && middle)) begin
            in_middle_run <= 1'b0;
          end
        end
        lower_last_index   <= last_now;
        trail_index        <= trail_now;
        middle_trail_index <= middle_trail_now;

        if (window_end) begin
          window_mag         <= new_peak ? mag_c : peak_mag;
          window_position    <= new_peak ? position : peak_position;
          window_index       <= new_peak ? index_low : peak_index;
          window_reference   <= in_index;
          window_edge        <= new_peak ? edge_now : edge_index;
          window_trail       <= trail_now;
          window_middle_edge <= new_peak ? middle_edge_now : middle_edge_index;
          window_middle_trail <= middle_trail_now;
          window_first       <= new_peak ? first_now : lower_first;
          window_last        <= last_now;
          window_sum         <= mag_sum + MEAN_W'(mag_c);
          window_quiet_sum   <= quiet ? quiet_sum + MEAN_W'(mag_c) : quiet_sum;
          window_quiet_count <= quiet ? quiet_count + 1'b1 : quiet_count;
          window_ready       <= ready_a;
          window_re          <= new_peak ? sum_re_a : peak_re;
          window_im          <= new_peak ? sum_im_a : peak_im;
          peak_mag           <= '0;
          in_lower_run       <= 1'b0;
          in_upper_run       <= 1'b0;
          in_middle_run      <= 1'b0;
          mag_sum            <= '0;
          quiet_sum          <= '0;
          quiet_count        <= '0;
          position           <= '0;
        end else begin
          position <= position + 1'b1;
          if (counting) begin
            mag_sum <= mag_sum + MEAN_W'(mag_c);
            if (quiet) begin
              quiet_sum   <= quiet_sum + MEAN_W'(mag_c);
              quiet_count <= quiet_count + 1'b1;
            end
          end
        end
      end

      // Evaluation 1: peak against twice the window mean, run width
      if (evaluate[1]) begin
        peak_weight  <= (MEAN_W'(window_mag) << LAG_LOG2) + (MEAN_W'(window_mag) << GUARD_LOG2);
        mean_weight  <= window_sum << 1;
        quiet_weight <= (window_quiet_sum << 2) + (window_quiet_sum >> 1);
        quiet_enough <= (window_quiet_count >= POS_W'(PERIOD / 4));
        half_width   <= (window_last - window_first) >> 1;
        if (lower_threshold >= window_mag) begin
          ratio <= RATIO_W'(RATIO_ONE);
        end else begin
          ratio <= {1'b0, ratio_first[MAG_W], ratio_second[MAG_W], 3'b000};
        end
        ratio_remainder <= ratio_second[MAG_W-1:0];
      end

      // Evaluation 2: run centre
      if (evaluate[2]) begin
        significant <= window_ready && (peak_weight > mean_weight) && quiet_enough
            && (MEAN_W'(mul_product) > quiet_weight)
            && (window_mag >= MAG_W'(PEAK_FLOOR));
        center <= window_first + half_width;
        if (!ratio[RATIO_W-1]) begin
          ratio[2:1] <= {ratio_first[MAG_W], ratio_second[MAG_W]};
        end
        ratio_remainder <= ratio_second[MAG_W-1:0];
      end

      // Evaluation 3: distances from the last centre and the last maximum
      if (evaluate[3]) begin
        center_delta <= signed'(center - expected_center);
        index_delta <= signed'(window_index - expected_index);
        center_inside <= (signed'(expected_center - window_first) >= TOLERANCE_LOW)
            && (signed'(window_last - expected_center) >= TOLERANCE_LOW);
        similar_peak <= (window_mag <= (lower_threshold << 1) + (lower_threshold >> 1));
        if (!ratio[RATIO_W-1]) begin
          ratio[0] <= ratio_first[MAG_W];
        end
        width_excess <= signed'({1'b0, half_width}) - (IDX_W + 1)'(WIDTH_MARGIN);
      end

      // Evaluation 4: plateau width against one path's triangle
      // A path's triangle of peak M stays above the threshold T for at most
      // G (1 - T/M) samples each side of its top. The ratio is rounded down,
      // so the bound is never below that.
      if (evaluate[4]) begin
        wide_run <= (ratio >= RATIO_WIDE_MIN) && (ratio <= RATIO_WIDE_MAX)
            && (half_width > IDX_W'(WIDTH_FLOOR))
            && (width_excess > signed'((IDX_W + 1)'(single_span)));
        middle_edges <= (ratio >= RATIO_MIDDLE);
      end

      // Evaluation 5: confirm, keep history, centre the next window
      // After a peak early in its window (within two guards or a quarter
      // period) the shifted next window starts only that many samples before
      // its own peak, so its run above 1/2 may be cut and its centre biased.
      // We neither confirm from that window nor keep it as history, and the
      // next full window is compared with the one before.
      if (evaluate[5] && !restart) begin
        out_confirmed <= significant && last_significant && !recentred
            && (center_repeats || (plateau_rule && coarse_history && wide_run && similar_peak && center_inside));
        plateau_edges <= significant && last_significant && !recentred && !center_repeats
            && plateau_rule && coarse_history && wide_run && similar_peak && center_inside
            && middle_edges;
        out_metric <= window_mag;
        peak_low <= (significant && last_significant && index_near && !recentred)
            ? window_index - IDX_W'(index_delta >>> 1) : window_index;
        if (recentred && significant && last_significant) begin
          expected_center <= expected_center + IDX_W'(PERIOD);
          expected_index  <= expected_index + IDX_W'(PERIOD);
        end else begin
          last_significant <= significant;
          coarse_history   <= !last_significant;
          expected_center  <= center + IDX_W'(PERIOD);
          expected_index   <= window_index + IDX_W'(PERIOD);
          last_re          <= window_re;
          last_im          <= window_im;
        end
        recentred <= significant && (window_position < POS_EARLY);
        if (last_significant) begin
          out_peak_re <= (SUM_W + 1)'(window_re) + (SUM_W + 1)'(last_re);
          out_peak_im <= (SUM_W + 1)'(window_im) + (SUM_W + 1)'(last_im);
        end else begin
          out_peak_re <= (SUM_W + 1)'(window_re) <<< 1;
          out_peak_im <= (SUM_W + 1)'(window_im) <<< 1;
        end
        upper_threshold <= window_mag - (window_mag >> 2);
        middle_threshold <= window_mag - (window_mag >> 2)
            - MAG_W'((MAG_W + 4)'(window_mag) >> 4);
        lower_threshold <= window_mag >> 1;
        if (significant) begin
          position <= POS_MIDDLE - window_position;
        end
      end

      // Evaluations 6 and 7: offsets from the window's last sample, which
      // the caller adds to the reference for the result it takes
      if (evaluate[6]) begin
        peak_offset <= signed'(peak_low - window_reference[IDX_W-1:0]);
        if (plateau_edges) begin
          edge_offset  <= signed'(window_middle_edge - window_reference[IDX_W-1:0]);
          trail_offset <= signed'(window_middle_trail - window_reference[IDX_W-1:0]);
        end else begin
          edge_offset  <= signed'(window_edge - window_reference[IDX_W-1:0]);
          trail_offset <= signed'(window_trail - window_reference[IDX_W-1:0]);
        end
      end
      if (evaluate[7] && !restart) begin
        reported <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  a_evaluation_between_samples :
  assert property (@(posedge clk) disable iff (!checks_on) (evaluate != '0) |-> !valid_c)
  else $error("scv_presync_peak: sample arrived during window evaluation");

  a_count_width :
  assert property (@(posedge clk) disable iff (!checks_on)
    mul_valid |-> (32'(window_quiet_count) < (32'(1) << COUNT_W)))
  else $error("scv_presync_peak: quiet count wider than the shared multiplier");

  a_position_range :
  assert property (@(posedge clk) disable iff (!checks_on)
    (position >= POS_LOW) && (position <= POS_LAST))
  else $error("scv_presync_peak: window position out of range");
`endif

endmodule
