// Channel impulse response and window placement. The temporally interpolated
// grid of one branch is written to the FFT aux buffer, transformed back, and
// its power is averaged into a circular power-delay profile of N/3 samples in
// the acquisition frame, unless no sample stands 15 dB over the response's
// own mean, as with a dead branch. A first scan finds the two largest gaps
// between significant bins, and we place the N/3 interval after whichever of
// the two puts the power-weighted centre of its paths nearer the middle of
// presync's guard-correlation plateau. A second scan from that interval's
// start gives the first path, the delay spread and the window target. A grid
// with held pilots shows images every N/12, so once the profile holds a
// complete grid such a response is left out and gives no result.
module scv_ch_cir
  import scv_pkg::*;
#(
    localparam int unsigned PDP_DEPTH = MAX_FFT_SIZE / 2,
    localparam int unsigned BIN_W = $clog2(PDP_DEPTH) + 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [2:0][SPREAD_W-1:0] spread_thr,
    input logic                     abort,
    input logic                     restart,

    input logic                          capture_start,
    input scv_mode_e                     capture_mode,
    input scv_guard_e                    capture_guard,
    input logic          [    BIN_W-1:0] capture_count,
    input logic signed   [WIN_OFS_W-1:0] capture_offset,
    input logic          [    RSI_W-1:0] capture_index,
    input logic          [    RSI_W-1:0] plateau_lead,
    input logic          [    RSI_W-1:0] plateau_trail,
    input logic                          grid_valid,
    input logic                          grid_held,
    input scv_chan_val_t                 grid_h,

    output logic                       cir_start_valid,
    input  logic                       cir_start_ready,
    output scv_cir_start_t             cir_start,
    output logic                       aux_req_valid,
    input  logic                       aux_req_ready,
    output scv_aux_req_t               aux_req,
    input  logic                       aux_rsp_valid,
    input  scv_aux_rsp_t               aux_rsp,
    input  logic                       cir_done,
    input  logic           [EXP_W-1:0] cir_exponent,

    output scv_chest_result_t                 result,
    output logic              [          1:0] auto_set,
    output logic signed       [WIN_OFS_W-1:0] centre
);

  localparam int unsigned PDP_W = 16;
  localparam int unsigned SUM_W = PDP_W + BIN_W;
  localparam int unsigned GRID_FIFO = 16;
  // A path counts from 1/32 of the strongest (-15 dB), so a -10 dB pre-echo
  // is kept even when it falls between two bins of the grid transform
  localparam int unsigned THRESHOLD_SHIFT = 5;
  // For the spread a path must also stand 12 dB above the mean of the bins
  // under that level, so noise that blanked instants leave on every pilot
  // raises the floor and does not widen the interpolator. The mean divides by
  // the power of two at or below the bin count, so it reads up to 3 dB high.
  localparam int unsigned FLOOR_SHIFT = 4;
  // A response enters the profile only when its strongest sample reaches 32
  // times its own mean power (15 dB). The AGC lifts a dead branch's noise to
  // the level of a live branch, and 4096 noise samples pass 15 dB over their
  // mean with a chance near 1e-10, whereas a single path at 0 dB SNR per
  // carrier stands about 24 dB over the mean in 2K.
  localparam int unsigned PEAK_SHIFT = 5;
  // The reduced build transforms 32 bins or fewer, where two paths reach
  // only about six times the mean. There the bound is an eighth of the bin
  // count, which keeps its paths but no longer tells noise from them.
  localparam int unsigned PEAK_MARGIN_LOG2 = 3;
  localparam int unsigned POWER_W = 2 * FFT_W + 1;
  localparam int unsigned TOTAL_W = POWER_W + MAX_FFT_LOG2;
  // 2/3 in Q16: one grid bin of the CIR is N/(3M) = 2/3 sample
  localparam logic [16:0] TWO_THIRDS = 17'd43691;
  localparam int unsigned PERIOD_W = MAX_FFT_LOG2 + 2;
  localparam int unsigned MOMENT_W = SUM_W + BIN_W;
  localparam int unsigned QUOTIENT_W = BIN_W + 1;
  localparam int unsigned DIVIDEND_W = MOMENT_W + 1;
  localparam int unsigned STEP_W = $clog2(QUOTIENT_W + 1);

  typedef enum logic [3:0] {
    CIR_IDLE,
    CIR_CAPTURE,
    CIR_ZERO,
    CIR_START,
    CIR_WAIT,
    CIR_SURVEY,
    CIR_JUDGE,
    CIR_READ,
    CIR_FLOOR,
    CIR_GAPS,
    CIR_PICK,
    CIR_CENTROID,
    CIR_SCAN,
    CIR_RESULT
  } cir_state_e;

  cir_state_e                              state;
  logic          [                    3:0] log2_size;
  logic          [              BIN_W-1:0] size;
  logic          [              BIN_W-1:0] mask;
  logic          [              BIN_W-1:0] grid_count;
  logic          [              BIN_W-1:0] window_bins;
  logic          [              BIN_W-1:0] index;
  logic          [              BIN_W-1:0] issued;
  logic          [              BIN_W-1:0] returned;
  scv_mode_e                               pdp_mode;
  logic                                    pdp_fresh;
  logic                                    fresh_pending;
  logic                                    target_fresh;
  logic                                    capture_held;
  logic                                    pdp_complete;

  // Grid values waiting for the aux port
  logic                                    grid_pop;
  scv_chan_val_t                           grid_head;
  logic                                    grid_empty;
  logic                                    grid_full;
  logic                                    capturing;
  logic                                    capture_lost;
  logic          [$clog2(GRID_FIFO+1)-1:0] grid_fill;

  scv_fifo #(
      .data_t(scv_chan_val_t),
      .DEPTH (GRID_FIFO)
  ) u_grid_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abort || capture_lost),
      .push     (grid_valid && capturing),
      .push_data(grid_h),
      .pop      (grid_pop),
      .head     (grid_head),
      .empty    (grid_empty),
      .full     (grid_full),
      .count    (grid_fill)
  );

  assign capturing = (state == CIR_CAPTURE);

  // Held pilots in the captured grid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_held <= 1'b0;
    end else if (state == CIR_IDLE) begin
      capture_held <= 1'b0;
    end else if (grid_valid && capturing && grid_held) begin
      capture_held <= 1'b1;
    end
  end

  // The datapath never waits for the aux port: a capture that falls behind
  // is dropped and the next output symbol is tried instead
  assign capture_lost = capturing && grid_valid && (32'(grid_fill) == GRID_FIFO);

  // Aux requests: writes while capturing and zero-filling, reads in bin
  // order after the transform. Bin b is the delay 2b/3 samples in the
  // acquisition frame, modulo N/3, because the ramp has already taken every
  // committed window move out of the pilots.
  logic               req_valid_q;
  scv_aux_req_t       req_q;
  logic         [1:0] req_gap;
  logic               read_turn;

  assign aux_req_valid = req_valid_q;
  assign aux_req       = req_q;
  assign grid_pop      = (state == CIR_CAPTURE) && !grid_empty && !req_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
      req_gap     <= '0;
    end else begin
      if (req_gap != '0) begin
        req_gap <= req_gap - 1'b1;
      end
      // Reads are spaced by four cycles, so each profile update finishes its
      // write before the next sample arrives
      if (req_valid_q && aux_req_ready) begin
        req_valid_q <= 1'b0;
        req_gap     <= (req_q.write || (state == CIR_SURVEY)) ? 2'd0 : 2'd3;
      end
      if (abort) begin
        req_valid_q <= 1'b0;
      end else if (grid_pop) begin
        req_valid_q   <= 1'b1;
        req_q         <= '0;
        req_q.write   <= 1'b1;
        req_q.addr    <= CARRIER_W'(index);
        req_q.data.re <= FFT_W'(grid_head.re) <<< 5;
        req_q.data.im <= FFT_W'(grid_head.im) <<< 5;
      end else if (state == CIR_ZERO && !req_valid_q && (index != size)) begin
        req_valid_q <= 1'b1;
        req_q       <= '0;
        req_q.write <= 1'b1;
        req_q.addr  <= CARRIER_W'(index);
      end else if ((state == CIR_SURVEY || state == CIR_READ) && !req_valid_q && (req_gap == '0)
                   && (issued != size)) begin
        req_valid_q <= 1'b1;
        req_q       <= '0;
        req_q.write <= 1'b0;
        req_q.addr  <= CARRIER_W'(issued);
      end
    end
  end

  // Plateau middle. The edges change only with a presync result, so the
  // middle is formed over two registered steps.
  logic [RSI_W-1:0] plateau_span_q;
  logic [RSI_W-1:0] plateau_lead_q;
  logic [RSI_W-1:0] plateau_middle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plateau_span_q   <= '0;
      plateau_lead_q   <= '0;
      plateau_middle_q <= '0;
    end else begin
      plateau_span_q   <= plateau_trail - plateau_lead;
      plateau_lead_q   <= plateau_lead;
      plateau_middle_q <= plateau_lead_q + (plateau_span_q >> 1);
    end
  end

  // The plateau middle belongs to a symbol some periods away from this one,
  // so we bring it into this symbol's period by steps of one period while
  // the grid is captured, and take it to the acquisition frame with the
  // symbol's window offset. A plateau wider than half a period, or one that
  // does not come into range, is not used, and then the interval follows the
  // largest gap alone, unwrapped around the middle of the current guard.
  logic signed [    RSI_W-1:0] middle_delta;
  logic        [ PERIOD_W-1:0] period;
  logic                        span_ok;
  logic                        middle_high;
  logic                        middle_low;
  logic                        middle_ok;
  logic                        reduce_turn;
  logic signed [WIN_OFS_W-1:0] offset_q;
  logic        [WIN_OFS_W-1:0] half_guard;
  logic signed [WIN_OFS_W-1:0] middle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      middle_delta <= '0;
      period       <= '0;
      span_ok      <= 1'b0;
      middle_high  <= 1'b0;
      middle_low   <= 1'b0;
      middle_ok    <= 1'b0;
      reduce_turn  <= 1'b0;
      offset_q     <= '0;
      half_guard   <= '0;
      middle_q     <= '0;
    end else if (state == CIR_IDLE) begin
      middle_delta <= plateau_middle_q - capture_index;
      period <= PERIOD_W'((1 << fft_log2(capture_mode)) + guard_len(capture_mode, capture_guard));
      span_ok <= (plateau_span_q < RSI_W'(((1 << fft_log2(
          capture_mode
      )) + guard_len(
          capture_mode, capture_guard
      )) / 2));
      half_guard <= WIN_OFS_W'(guard_len(capture_mode, capture_guard) / 2);
      offset_q <= capture_offset;
      middle_ok <= 1'b0;
      reduce_turn <= 1'b0;
    end else if (state == CIR_CAPTURE) begin
      reduce_turn <= !reduce_turn;
      if (!reduce_turn) begin
        middle_high <= (middle_delta >= signed'(RSI_W'(period >> 1)));
        middle_low  <= (middle_delta < -signed'(RSI_W'(period >> 1)));
      end else begin
        middle_ok <= span_ok && !middle_high && !middle_low;
        if (middle_high) begin
          middle_delta <= middle_delta - signed'(RSI_W'(period));
        end else if (middle_low) begin
          middle_delta <= middle_delta + signed'(RSI_W'(period));
        end
      end
      middle_q <= middle_ok ? WIN_OFS_W'(middle_delta) + offset_q : offset_q + signed'(half_guard);
    end
  end

  // Power of each CIR sample, averaged into the profile
  logic               power_valid;
  logic [  PDP_W-1:0] power;
  logic [  BIN_W-1:0] power_index;
  logic [  2*FFT_W:0] power_full;
  logic [2*FFT_W-1:0] sq_re;
  logic [2*FFT_W-1:0] sq_im;
  logic               sq_valid;

  always_ff @(posedge clk) begin
    sq_re      <= (2 * FFT_W)'(aux_rsp.data.re * aux_rsp.data.re);
    sq_im      <= (2 * FFT_W)'(aux_rsp.data.im * aux_rsp.data.im);
    power_full <= (2 * FFT_W + 1)'(sq_re) + (2 * FFT_W + 1)'(sq_im);
  end

  // Each transform has its own block exponent, so its power is moved to the
  // scale the profile already has before the two are averaged
  logic                align_left;
  logic [         5:0] align_amount;
  logic [   EXP_W-1:0] pdp_exp;
  logic [2*FFT_W+40:0] power_scaled;

  always_comb begin
    power_scaled = align_left ? ((2 * FFT_W + 41)'(power_full) << align_amount)
                              : ((2 * FFT_W + 41)'(power_full) >> align_amount);
    if ((power_scaled >> 16) > (2 * FFT_W + 41)'({PDP_W{1'b1}})) begin
      power = {PDP_W{1'b1}};
    end else begin
      power = PDP_W'(power_scaled >> 16);
    end
  end

  // Strongest sample and total power of the response, from a first read
  // that writes nothing
  logic               survey_sq_valid;
  logic               survey_valid;
  logic [POWER_W-1:0] response_peak;
  logic [TOTAL_W-1:0] response_total;
  logic               shows_paths;
  logic [        3:0] peak_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      survey_sq_valid <= 1'b0;
      survey_valid    <= 1'b0;
      response_peak   <= '0;
      response_total  <= '0;
    end else begin
      survey_sq_valid <= aux_rsp_valid && (state == CIR_SURVEY);
      survey_valid    <= survey_sq_valid;
      if (state == CIR_WAIT) begin
        response_peak  <= '0;
        response_total <= '0;
      end else if (survey_valid) begin
        response_total <= response_total + TOTAL_W'(power_full);
        if (power_full > response_peak) begin
          response_peak <= power_full;
        end
      end
    end
  end

  assign peak_shift = (log2_size < 4'(PEAK_SHIFT + PEAK_MARGIN_LOG2))
                    ? log2_size - 4'(PEAK_MARGIN_LOG2) : 4'(PEAK_SHIFT);
  assign shows_paths = TOTAL_W'(response_peak) >= ((response_total >> log2_size) << peak_shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_valid    <= 1'b0;
      power_valid <= 1'b0;
      power_index <= '0;
    end else begin
      sq_valid    <= aux_rsp_valid && (state == CIR_READ);
      power_valid <= sq_valid;
      if (state != CIR_READ) begin
        power_index <= '0;
      end else if (power_valid) begin
        power_index <= power_index + 1'b1;
      end
    end
  end

  // Profile and scans
  logic             write_done;
  logic [PDP_W-1:0] write_value;
  logic [PDP_W-1:0] pdp_max;
  logic [SUM_W-1:0] quiet_sum;
  logic [BIN_W-1:0] quiet_count;
  logic [      3:0] quiet_log2;
  logic [PDP_W-1:0] floor_level;
  logic [PDP_W-1:0] threshold;
  logic             second_pass;
  logic [BIN_W-1:0] scan_base;
  logic             scan_read;
  logic             scan_lag_read;
  logic [BIN_W-1:0] scan_index;
  logic             scan_idle;
  logic             value_valid;
  logic [PDP_W-1:0] value;
  logic [BIN_W-1:0] value_index;
  logic             found;
  logic [BIN_W-1:0] first_bin;
  logic [BIN_W-1:0] last_bin;
  logic [BIN_W-1:0] best_end;
  logic             scan_done;

  scv_ch_pdp #(
      .PDP_DEPTH(PDP_DEPTH),
      .PDP_W    (PDP_W)
  ) u_pdp (
      .clk          (clk),
      .rst_n        (rst_n),
      .fresh        (pdp_fresh),
      .power_valid  (power_valid),
      .power        (power),
      .power_index  ($clog2(PDP_DEPTH)'(power_index)),
      .write_done   (write_done),
      .write_value  (write_value),
      .scan_clear   ((state == CIR_READ) || (state == CIR_PICK)),
      .scan_read    (scan_read),
      .scan_lag_read(scan_lag_read),
      .scan_base    (scan_base),
      .scan_mask    (mask),
      .scan_index   (scan_index),
      .window_bins  (window_bins),
      .threshold    (threshold),
      .scan_idle    (scan_idle),
      .value_valid  (value_valid),
      .value        (value),
      .value_index  (value_index),
      .found        (found),
      .first_bin    (first_bin),
      .last_bin     (last_bin),
      .best_end     (best_end)
  );

  // Weighted sums of the significant bins for the candidates' centres. The
  // weight sum trails the bins by one cycle, so when a gap reaches the
  // two-largest compare it holds exactly the weight before the gap's next bin.
  logic                   weight_valid;
  logic [      PDP_W-1:0] weight;
  logic [      BIN_W-1:0] weight_index;
  logic [      SUM_W-1:0] weight_sum;
  logic                   moment_valid;
  logic [PDP_W+BIN_W-1:0] moment;
  logic [   MOMENT_W-1:0] moment_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_valid <= 1'b0;
      weight       <= '0;
      weight_index <= '0;
      weight_sum   <= '0;
      moment_valid <= 1'b0;
      moment       <= '0;
      moment_sum   <= '0;
    end else if (state == CIR_READ) begin
      weight_valid <= 1'b0;
      weight_sum   <= '0;
      moment_valid <= 1'b0;
      moment_sum   <= '0;
    end else begin
      weight_valid <= value_valid && !second_pass && (value >= threshold);
      weight       <= value;
      weight_index <= value_index;
      moment_valid <= weight_valid;
      moment       <= (PDP_W + BIN_W)'(weight * weight_index);
      if (weight_valid) begin
        weight_sum <= weight_sum + SUM_W'(weight);
      end
      if (moment_valid) begin
        moment_sum <= moment_sum + MOMENT_W'(moment);
      end
    end
  end

  // Gaps between significant bins, with the bin that follows each. The two
  // largest are kept, and the gap across the wrap is fed in after the scan.
  logic             any_path;
  logic [BIN_W-1:0] first_path;
  logic [BIN_W-1:0] last_path;
  logic             gap_valid;
  logic [BIN_W-1:0] gap_length;
  logic [BIN_W-1:0] gap_next;
  logic [BIN_W-1:0] gap1_length;
  logic [BIN_W-1:0] gap1_next;
  logic [BIN_W-1:0] gap2_length;
  logic [BIN_W-1:0] gap2_next;
  logic             gap_clear;
  logic             gap_wrap;
  logic             gap_wrap_q;
  logic [SUM_W-1:0] gap1_prefix;
  logic [SUM_W-1:0] gap2_prefix;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_sum   <= '0;
      quiet_count <= '0;
      any_path    <= 1'b0;
      first_path  <= '0;
      last_path   <= '0;
      gap_valid   <= 1'b0;
      gap_length  <= '0;
      gap_next    <= '0;
      gap1_length <= '0;
      gap1_next   <= '0;
      gap1_prefix <= '0;
      gap2_length <= '0;
      gap2_next   <= '0;
      gap2_prefix <= '0;
      gap_wrap_q  <= 1'b0;
    end else if (gap_clear) begin
      quiet_sum   <= '0;
      quiet_count <= '0;
      any_path    <= 1'b0;
      gap_valid   <= 1'b0;
      gap1_length <= '0;
      gap1_next   <= '0;
      gap1_prefix <= '0;
      gap2_length <= '0;
      gap2_next   <= '0;
      gap2_prefix <= '0;
    end else begin
      gap_valid  <= 1'b0;
      gap_wrap_q <= gap_wrap;

      // Gap before each significant bin
      if (gap_wrap) begin
        gap_valid  <= any_path;
        gap_length <= first_path + size - last_path - 1'b1;
        gap_next   <= first_path;
      end else if (value_valid && !second_pass && (value < threshold)) begin
        quiet_sum   <= quiet_sum + SUM_W'(value);
        quiet_count <= quiet_count + 1'b1;
      end else if (value_valid && !second_pass) begin
        if (!any_path) begin
          first_path <= value_index;
        end
        any_path   <= 1'b1;
        last_path  <= value_index;
        gap_valid  <= any_path;
        gap_length <= value_index - last_path - 1'b1;
        gap_next   <= value_index;
      end

      // Two largest gaps. The wrap gap's next bin is the first path of the
      // scan, so no weight lies before it.
      if (gap_valid) begin
        if (gap_length >= gap1_length) begin
          gap1_length <= gap_length;
          gap1_next   <= gap_next;
          gap1_prefix <= gap_wrap_q ? '0 : weight_sum;
          gap2_length <= gap1_length;
          gap2_next   <= gap1_next;
          gap2_prefix <= gap1_prefix;
        end else if (gap_length > gap2_length) begin
          gap2_length <= gap_length;
          gap2_next   <= gap_next;
          gap2_prefix <= gap_wrap_q ? '0 : weight_sum;
        end
      end
    end
  end

  // Candidate placements. A candidate's interval starts at the bin after its
  // gap, and the power-weighted centre of the significant bins, read in that
  // interval, is compared with the plateau middle on the circle. The largest
  // gap alone reads every span up to N/6 right, so a second gap under a
  // quarter of the largest gives no candidate, and neither does one of zero
  // bins, which lies inside a path.
  function automatic logic signed [BIN_W:0] fold(logic [BIN_W-1:0] distance,
                                                 logic [BIN_W-1:0] size_now);
    logic [BIN_W-1:0] wrapped;
    wrapped = distance & (size_now - 1'b1);
    return (wrapped >= (size_now >> 1)) ? (BIN_W + 1)'(wrapped) - (BIN_W + 1)'(size_now)
                                        : (BIN_W + 1)'(wrapped);
  endfunction

  function automatic logic [3:0] leading_one(logic [BIN_W-1:0] count);
    logic [3:0] position;
    position = '0;
    for (int i = 0; i < BIN_W; i++) begin
      if (count[i]) begin
        position = 4'(i);
      end
    end
    return position;
  endfunction

  function automatic logic [BIN_W:0] magnitude(logic signed [BIN_W:0] number);
    return number[BIN_W] ? -number : number;
  endfunction

  logic        [           2:0] pick_step;
  logic        [     BIN_W-1:0] middle_bins;
  logic        [QUOTIENT_W-1:0] centroid1;
  logic        [QUOTIENT_W-1:0] centroid2;
  logic        [DIVIDEND_W-1:0] remainder1;
  logic        [DIVIDEND_W-1:0] remainder2;
  logic        [    STEP_W-1:0] divide_step;
  logic        [DIVIDEND_W-1:0] divisor;
  logic signed [       BIN_W:0] inside1;
  logic signed [       BIN_W:0] inside2;
  logic signed [       BIN_W:0] miss1;
  logic signed [       BIN_W:0] miss2;
  logic                         take_second;
  logic signed [       BIN_W:0] start_shift;
  logic        [     BIN_W-1:0] previous_base;
  logic                         previous_valid;
  logic                         sticky;
  logic signed [       BIN_W:0] drift1;
  logic signed [       BIN_W:0] drift2;
  logic                         near1;
  logic                         near2;
  logic        [       BIN_W:0] cost1;
  logic        [       BIN_W:0] cost2;
  logic                         second_ok;

  // A placement chosen for the profile before keeps its place unless the
  // other centre lies nearer the plateau middle by more than N/12 samples,
  // half the distance between the two centres of two paths. A path that has
  // faded from presync's plateau but not yet from the average therefore does
  // not flip the interval.
  assign sticky = previous_valid && !target_fresh;

  // Bins of the interval to samples
  function automatic logic signed [WIN_OFS_W-1:0] to_samples(logic signed [BIN_W:0] count);
    logic signed [BIN_W+17:0] product;
    product = (BIN_W + 18)'(count) * $signed({1'b0, TWO_THIRDS});
    return WIN_OFS_W'(product >>> 16);
  endfunction

  logic signed [WIN_OFS_W-1:0] base_samples;
  logic        [          1:0] result_step;
  logic signed [      BIN_W:0] target_bins;
  logic        [    BIN_W-1:0] spread_bins;
  logic        [ SPREAD_W-1:0] spread_samples;
  logic        [ SPREAD_W+1:0] spread_scaled;
  logic signed [      BIN_W:0] centre_bins;
  logic signed [WIN_OFS_W-1:0] target_new;
  logic signed [WIN_OFS_W-1:0] target_held;
  logic signed [WIN_OFS_W-1:0] target_move;
  logic        [WIN_OFS_W-1:0] hysteresis;

  // The thresholds count samples of the 8K mode, so a 2K spread counts four
  // times before the compare and one register set serves both modes
  assign spread_scaled = (pdp_mode == MODE_8K) ? (SPREAD_W + 2)'(spread_samples)
                                               : (SPREAD_W + 2)'(spread_samples) << 2;

  // N/512 samples: 4 in 2K, 16 in 8K
  assign hysteresis = WIN_OFS_W'(size >> 8);

  assign gap_clear = (state == CIR_READ);
  assign gap_wrap = (state == CIR_PICK) && (pick_step == 3'd0);

  // Sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= CIR_IDLE;
      log2_size       <= '0;
      size            <= '0;
      mask            <= '0;
      grid_count      <= '0;
      window_bins     <= '0;
      index           <= '0;
      issued          <= '0;
      returned        <= '0;
      read_turn       <= 1'b0;
      cir_start_valid <= 1'b0;
      cir_start       <= '0;
      pdp_mode        <= MODE_2K;
      pdp_fresh       <= 1'b1;
      fresh_pending   <= 1'b0;
      target_fresh    <= 1'b1;
      pdp_complete    <= 1'b0;
      pdp_exp         <= '0;
      align_left      <= 1'b0;
      align_amount    <= '0;
      pdp_max         <= '0;
      quiet_log2      <= '0;
      floor_level     <= '0;
      threshold       <= '0;
      second_pass     <= 1'b0;
      scan_base       <= '0;
      scan_read       <= 1'b0;
      scan_lag_read   <= 1'b0;
      scan_index      <= '0;
      scan_done       <= 1'b0;
      pick_step       <= '0;
      middle_bins     <= '0;
      centroid1       <= '0;
      centroid2       <= '0;
      remainder1      <= '0;
      remainder2      <= '0;
      divide_step     <= '0;
      divisor         <= '0;
      inside1         <= '0;
      inside2         <= '0;
      miss1           <= '0;
      miss2           <= '0;
      take_second     <= 1'b0;
      start_shift     <= '0;
      previous_base   <= '0;
      previous_valid  <= 1'b0;
      drift1          <= '0;
      drift2          <= '0;
      near1           <= 1'b0;
      near2           <= 1'b0;
      cost1           <= '0;
      cost2           <= '0;
      second_ok       <= 1'b0;
      base_samples    <= '0;
      result_step     <= '0;
      target_bins     <= '0;
      spread_bins     <= '0;
      spread_samples  <= '0;
      centre_bins     <= '0;
      target_new      <= '0;
      target_held     <= '0;
      target_move     <= '0;
      result          <= '0;
      auto_set        <= 2'd3;
      centre          <= '0;
    end else if (abort) begin
      auto_set        <= 2'd3;
      centre          <= '0;
      state           <= CIR_IDLE;
      cir_start_valid <= 1'b0;
      scan_read       <= 1'b0;
      scan_lag_read   <= 1'b0;
      result.valid    <= 1'b0;
      fresh_pending   <= 1'b1;
    end else begin
      result.valid  <= 1'b0;
      scan_read     <= 1'b0;
      scan_lag_read <= 1'b0;
      read_turn     <= !read_turn;

      // A restart of the pilot-store fill restarts the average with the
      // next captured grid, whatever transform is in flight
      if (restart) begin
        fresh_pending <= 1'b1;
      end

      unique case (state)
        CIR_IDLE: begin
          if (capture_start) begin
            log2_size <= 4'(fft_log2(capture_mode) - 1);
            size <= BIN_W'(1 << (fft_log2(capture_mode) - 1));
            mask <= BIN_W'((1 << (fft_log2(capture_mode) - 1)) - 1);
            window_bins <= BIN_W'(guard_len(
                capture_mode, capture_guard
            )) + BIN_W'(guard_len(
                capture_mode, capture_guard
            ) / 2);
            grid_count <= capture_count;
            pdp_fresh <= pdp_fresh || fresh_pending || restart || (pdp_mode != capture_mode);
            fresh_pending <= 1'b0;
            pdp_mode <= capture_mode;
            index <= '0;
            state <= CIR_CAPTURE;
          end
        end

        CIR_CAPTURE: begin
          if (capture_lost) begin
            state <= CIR_IDLE;
          end else if (grid_pop) begin
            index <= index + 1'b1;
            if (index + 1'b1 == grid_count) begin
              state <= CIR_ZERO;
            end
          end
        end

        CIR_ZERO: begin
          if (!req_valid_q) begin
            if (index == size) begin
              state <= CIR_START;
            end else begin
              index <= index + 1'b1;
            end
          end
        end

        CIR_START: begin
          if (!req_valid_q) begin
            cir_start_valid     <= 1'b1;
            cir_start.log2_size <= log2_size;
          end
          if (cir_start_valid && cir_start_ready) begin
            cir_start_valid <= 1'b0;
            state           <= CIR_WAIT;
          end
        end

        CIR_WAIT: begin
          if (cir_done) begin
            issued   <= '0;
            returned <= '0;
            state    <= CIR_SURVEY;
            if (pdp_fresh) begin
              pdp_exp      <= cir_exponent;
              align_left   <= 1'b0;
              align_amount <= '0;
            end else if (cir_exponent >= pdp_exp) begin
              align_left <= 1'b1;
              align_amount <= (cir_exponent - pdp_exp > 5'd20) ? 6'd40
                                                              : {cir_exponent - pdp_exp, 1'b0};
            end else begin
              align_left <= 1'b0;
              align_amount <= (pdp_exp - cir_exponent > 5'd20) ? 6'd40
                                                              : {pdp_exp - cir_exponent, 1'b0};
            end
          end
        end

        CIR_SURVEY: begin
          if (aux_req_valid && aux_req_ready) begin
            issued <= issued + 1'b1;
          end
          if (survey_valid) begin
            returned <= returned + 1'b1;
            if (returned + 1'b1 == size) begin
              state <= CIR_JUDGE;
            end
          end
        end

        // A response without paths leaves the profile as it was and gives no
        // result. A pending restart waits for the next response.
        CIR_JUDGE: begin
          issued   <= '0;
          returned <= '0;
          pdp_max  <= '0;
          state    <= (shows_paths && !(capture_held && pdp_complete && !pdp_fresh))
                    ? CIR_READ : CIR_IDLE;
        end

        CIR_READ: begin
          if (aux_req_valid && aux_req_ready) begin
            issued <= issued + 1'b1;
          end
          if (write_done) begin
            returned <= returned + 1'b1;
            if (write_value > pdp_max) begin
              pdp_max <= write_value;
            end
            if (returned + 1'b1 == size) begin
              target_fresh <= pdp_fresh;
              pdp_fresh    <= 1'b0;
              pdp_complete <= (pdp_complete && !pdp_fresh) || !capture_held;
              state        <= CIR_FLOOR;
            end
          end
        end

        // Path level for the first scan, never zero, so an empty profile
        // finds no path
        CIR_FLOOR: begin
          threshold   <= ((pdp_max >> THRESHOLD_SHIFT) != '0) ? (pdp_max >> THRESHOLD_SHIFT)
                                                              : PDP_W'(1);
          second_pass <= 1'b0;
          scan_base <= '0;
          scan_index <= '0;
          scan_done <= 1'b0;
          // Restart the read pairing so the scan begins with bin 0
          read_turn <= 1'b0;
          state <= CIR_GAPS;
        end

        // First scan, one read per step; second scan, two reads per step:
        // the bin entering the window, then the one leaving it. The leaving
        // read is issued after the index has stepped, so it reads the bin
        // one guard length behind the entering one.
        CIR_GAPS, CIR_SCAN: begin
          if (!scan_done) begin
            if (!read_turn) begin
              scan_read <= 1'b1;
            end else begin
              scan_lag_read <= second_pass && (scan_index >= window_bins);
              scan_index <= scan_index + 1'b1;
              if (scan_index + 1'b1 == size) begin
                scan_done <= 1'b1;
              end
            end
          end else if (scan_idle && !scan_read && !scan_lag_read) begin
            pick_step   <= '0;
            result_step <= '0;
            state       <= second_pass ? CIR_RESULT : CIR_PICK;
          end
        end

        CIR_PICK: begin
          pick_step <= pick_step + 1'b1;
          unique case (pick_step)
            // Wrap gap enters the gap pipeline; the plateau middle to bins
            3'd0: begin
              middle_bins <= BIN_W'(middle_q + (middle_q >>> 1));
              quiet_log2  <= leading_one(quiet_count);
            end
            3'd1: begin
              if (quiet_count == '0) begin
                floor_level <= '0;
              end else if ((quiet_sum >> quiet_log2) >= SUM_W'(1 << (PDP_W - FLOOR_SHIFT))) begin
                floor_level <= {PDP_W{1'b1}};
              end else begin
                floor_level <= PDP_W'((quiet_sum >> quiet_log2) << FLOOR_SHIFT);
              end
            end
            3'd2: begin
              if (floor_level > threshold) begin
                threshold <= floor_level;
              end
              divide_step <= STEP_W'(QUOTIENT_W);
              state       <= CIR_CENTROID;
            end
            3'd3: begin
              miss1     <= fold(BIN_W'(centroid1) - middle_bins, size);
              miss2     <= fold(BIN_W'(centroid2) - middle_bins, size);
              inside1   <= (BIN_W + 1)'(centroid1) - (BIN_W + 1)'(gap1_next);
              inside2   <= (BIN_W + 1)'(centroid2) - (BIN_W + 1)'(gap2_next);
              drift1    <= fold(gap1_next - previous_base, size);
              drift2    <= fold(gap2_next - previous_base, size);
              second_ok <= (gap2_length != '0) && (gap2_length >= (gap1_length >> 2));
            end
            3'd4: begin
              cost1 <= magnitude(miss1);
              cost2 <= magnitude(miss2);
              near1 <= (magnitude(drift1) <= (BIN_W + 1)'(size >> 6));
              near2 <= (magnitude(drift2) <= (BIN_W + 1)'(size >> 6));
            end
            3'd5: begin
              if (!second_ok) begin
                take_second <= 1'b0;
              end else if (middle_ok) begin
                take_second <= (cost2 + ((sticky && !near2) ? (BIN_W + 1)'(size >> 2) : '0))
                             < (cost1 + ((sticky && !near1) ? (BIN_W + 1)'(size >> 2) : '0));
              end else begin
                take_second <= sticky && near2 && !near1;
              end
            end
            3'd6: begin
              scan_base   <= take_second ? gap2_next : gap1_next;
              start_shift <= take_second ? miss2 - inside2 : miss1 - inside1;
            end
            default: begin
              base_samples   <= middle_q + to_samples(start_shift);
              previous_base  <= scan_base;
              previous_valid <= 1'b1;
              second_pass    <= 1'b1;
              scan_index     <= '0;
              scan_done      <= 1'b0;
              read_turn      <= 1'b0;
              state          <= any_path ? CIR_SCAN : CIR_IDLE;
            end
          endcase
        end

        // Centres of the two candidates, one quotient bit per cycle. Bins
        // before a candidate's start are read one interval later, which adds
        // N/2 bins times the weight before the start to the moment.
        CIR_CENTROID: begin
          if (divide_step == STEP_W'(QUOTIENT_W)) begin
            remainder1 <= DIVIDEND_W'(moment_sum)
                        + (DIVIDEND_W'(gap1_prefix) << log2_size);
            remainder2 <= DIVIDEND_W'(moment_sum)
                        + (DIVIDEND_W'(gap2_prefix) << log2_size);
            divisor    <= DIVIDEND_W'(weight_sum) << (QUOTIENT_W - 1);
            centroid1  <= '0;
            centroid2  <= '0;
          end else begin
            divisor <= divisor >> 1;
            if (remainder1 >= divisor) begin
              remainder1             <= remainder1 - divisor;
              centroid1[divide_step] <= 1'b1;
            end
            if (remainder2 >= divisor) begin
              remainder2             <= remainder2 - divisor;
              centroid2[divide_step] <= 1'b1;
            end
          end
          divide_step <= divide_step - 1'b1;
          if (divide_step == '0) begin
            state <= CIR_PICK;
          end
        end

        CIR_RESULT: begin
          result_step <= result_step + 1'b1;
          if (!found) begin
            state <= CIR_IDLE;
          end else if (result_step == 2'd0) begin
            spread_bins <= last_bin - first_bin;
            centre_bins <= (BIN_W + 1)'(first_bin) + (BIN_W + 1)'((last_bin - first_bin) >> 1);
            if ((last_bin - first_bin) <= window_bins) begin
              target_bins <= (BIN_W + 1)'(first_bin)
                           - (BIN_W + 1)'((window_bins - (last_bin - first_bin)) >> 1);
            end else begin
              target_bins <= (BIN_W + 1)'(best_end) + 1'b1 - (BIN_W + 1)'(window_bins);
            end
          end else if (result_step == 2'd1) begin
            if (to_samples((BIN_W + 1)'(spread_bins)) > WIN_OFS_W'({SPREAD_W{1'b1}})) begin
              spread_samples <= {SPREAD_W{1'b1}};
            end else begin
              spread_samples <= SPREAD_W'(to_samples((BIN_W + 1)'(spread_bins)));
            end
            target_new <= to_samples(target_bins) + base_samples;
            centre     <= to_samples(centre_bins) + base_samples;
          end else if (result_step == 2'd2) begin
            target_move <= target_new - target_held;
          end else begin
            // The target moves only by more than the hysteresis, except on
            // the first result of a restarted profile
            result.valid <= 1'b1;
            if (target_fresh || (target_move > signed'(hysteresis))
                || (target_move < -signed'(hysteresis))) begin
              target_held   <= target_new;
              result.target <= target_new;
            end else begin
              result.target <= target_held;
            end
            target_fresh  <= 1'b0;
            result.spread <= spread_samples;
            if (spread_scaled < (SPREAD_W + 2)'(spread_thr[0])) begin
              auto_set      <= 2'd0;
              result.fi_set <= 2'd0;
            end else if (spread_scaled < (SPREAD_W + 2)'(spread_thr[1])) begin
              auto_set      <= 2'd1;
              result.fi_set <= 2'd1;
            end else if (spread_scaled < (SPREAD_W + 2)'(spread_thr[2])) begin
              auto_set      <= 2'd2;
              result.fi_set <= 2'd2;
            end else begin
              auto_set      <= 2'd3;
              result.fi_set <= 2'd3;
            end
            state <= CIR_IDLE;
          end
        end

        default: state <= CIR_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  a_aux_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
    (aux_req_valid && !aux_req_ready) |=> (aux_req_valid && $stable(
      aux_req
  )));

  a_start_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
    (cir_start_valid && !cir_start_ready) |=> cir_start_valid);

  a_flush_defaults :
  assert property (@(posedge clk) disable iff (!rst_n)
    abort |=> (auto_set == 2'd3) && (centre == '0));

  a_grid_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (grid_valid && capturing && grid_full) |=> !capturing);

  a_fill_count :
  assert property (@(posedge clk) disable iff (!rst_n) grid_full == (32'(grid_fill) == GRID_FIFO));

  a_grid_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == CIR_CAPTURE) |-> (grid_count <= size));

  a_survey_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == CIR_JUDGE) |-> (issued == size) && (returned == size));

  a_threshold_set :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == CIR_GAPS || state == CIR_SCAN) |-> (threshold != '0));

  a_gaps_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) gap2_length <= gap1_length);

  a_centroid_in_interval :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == CIR_PICK && pick_step == 3'd4 && any_path) |->
      (inside1 >= 0) && (inside1 < signed'((BIN_W + 1)'(size)))
      && (inside2 >= 0) && (inside2 < signed'((BIN_W + 1)'(size))));

  a_held_kept_out :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
    (state == CIR_JUDGE && capture_held && pdp_complete && !pdp_fresh) |=> (state == CIR_IDLE));

  a_span_in_interval :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == CIR_RESULT && found) |-> (first_bin <= last_bin) && (last_bin < size));
`endif

endmodule
