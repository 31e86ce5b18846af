// Maximal-ratio combining equalizer with noise tracking, CSI and the monitor stream
//
// Each cell is combined as sum(conj(H_b) Y_b / s_b) / sum(|H_b|^2 / s_b), where
// s_b is the tracked noise of the carrier on branch b, with the reciprocal of
// the denominator from a seed table and Newton steps. CSI is the same
// denominator scaled so that the previous symbol's data cells average 64. The
// pipeline never stalls, because the input is admitted against credits in the
// output FIFO, and a copy of every cell goes to the monitor FIFO or is dropped.
module scv_eq
  import scv_pkg::*;
  import scv_eq_noise_pkg::*;
#(
    parameter type chcell_t = scv_chcell_t,
    parameter type eqcell_t = scv_eqcell_t
) (
    input  logic                           clk,
    // The reset also disables the concurrent assertions, which Verilator sees
    // as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                           in_valid,
    output logic                           in_ready,
    input  chcell_t                        in_cell,
    output logic                           out_valid,
    input  logic                           out_ready,
    output eqcell_t                        out_cell,
    output logic                           m_axis_mon_tvalid,
    input  logic                           m_axis_mon_tready,
    output logic     [     AXIS_MON_W-1:0] m_axis_mon_tdata,
    output logic     [AXIS_MON_USER_W-1:0] m_axis_mon_tuser,
    output logic                           m_axis_mon_tlast,
    output logic                           mon_drop,
    output logic     [                1:0] busy_modes,
    // Only the noise averaging field is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  scv_cfg_t                       cfg
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The noise and reciprocal blocks set NUM_W, DEN_W, NOISE_STATE_W and SUM_W
  // for themselves, so a change here must be made there too
  localparam int unsigned PROD_W = CELL_W + CHAN_W;
  localparam int unsigned NUM_W = PROD_W + 3;
  localparam int unsigned DEN_W = PROD_W + 2;
  localparam int unsigned COUNT_W = CARRIER_W + 1;
  localparam int unsigned NOISE_STATE_W = 12;
  localparam int unsigned NOISE_INT_W = NOISE_STATE_W - NOISE_FRAC;
  localparam int unsigned WNUM_W = NUM_W + NOISE_GAIN_W;
  localparam int unsigned WPOW_W = DEN_W + NOISE_GAIN_W;
  localparam int unsigned SUM_W = DEN_W + CARRIER_W + 1;
  localparam int unsigned DEN_LZ_W = $clog2(DEN_W + 1);
  localparam int unsigned SUM_LZ_W = $clog2(SUM_W + 1);
  localparam int unsigned MANT_W = 17;
  localparam int unsigned RECIP_W = 18;
  localparam int unsigned RECIP_LATENCY = 9;
  localparam int unsigned NORM_W = DEN_W + 3;
  localparam int unsigned NORM_DROP = 10;
  localparam int unsigned X_PROD_W = NORM_W - NORM_DROP + RECIP_W + 1;
  localparam int unsigned X_SHIFT = (RECIP_W - 1) + (DEN_W - 1) - EQ_FRAC - NORM_DROP;
  localparam int unsigned CSI_PROD_W = MANT_W + RECIP_W;
  localparam int unsigned RATIO_W = 18;
  localparam int unsigned SCALED_W = RATIO_W + COUNT_W;
  localparam int CSI_SHIFT_BIAS = int'(SUM_W) - int'(DEN_W) + 10;
  localparam int unsigned LATENCY = 21;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OCC_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned MODE_CNT_W = OCC_W;
  localparam int signed X_MAX = (1 <<< (EQ_W - 1)) - 1;

  // Admission against output credits and the noise RAM
  // Cells are taken at most every other cycle, which the shared reciprocal
  // needs. A cell's state is read in the cycle it is taken, so no cell is taken
  // while a state is written back, and after the last cell of a symbol nothing
  // is taken until its states are all written, so a carrier is never read
  // before its last update lands.
  logic             in_fire;
  logic             out_fire;
  logic [OCC_W-1:0] occupancy;
  logic             running;
  logic             noise_ready;
  logic             noise_busy;
  logic             noise_writing;
  logic             pipe_busy;
  logic             draining;
  logic             just_taken;

  assign in_ready = running && (occupancy < OCC_W'(OUT_DEPTH)) && !noise_writing && !draining
      && !just_taken;
  assign in_fire = in_valid && in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining <= 1'b0;
    end else if (in_fire && in_cell.hdr.last) begin
      draining <= 1'b1;
    end else if (!pipe_busy) begin
      draining <= 1'b0;
    end
  end
  assign out_fire = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running   <= 1'b0;
      occupancy <= '0;
    end else begin
      running   <= 1'b1;
      occupancy <= occupancy + OCC_W'(in_fire) - OCC_W'(out_fire);
    end
  end

  // Header and valid pipeline
  scv_cell_hdr_t             hdr_q         [1:LATENCY];
  logic          [LATENCY:1] valid_q;
  logic          [      3:1] init_q;
  logic                      init_sym;
  logic                      init_now;
  logic                      after_restart;

  assign pipe_busy = (|valid_q) || noise_busy;
  assign just_taken = valid_q[1];

  // A symbol starts the noise states afresh when it or the symbol before it
  // has the restart flag, or before any symbol has been tracked, and is
  // combined by the branch levels alone. The first symbol of a fill is
  // estimated without a complete pilot grid, so its residuals must not seed
  // the states or the means of the symbols that are delivered.
  assign init_now = in_cell.hdr.first ?
      (in_cell.hdr.tag.flags.restart || after_restart || !noise_ready) : init_sym;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_sym      <= 1'b1;
      after_restart <= 1'b0;
    end else if (in_fire) begin
      init_sym <= init_now;
      if (in_cell.hdr.first) begin
        after_restart <= in_cell.hdr.tag.flags.restart;
      end
    end
  end

  always_ff @(posedge clk) begin
    init_q <= {init_q[2:1], init_now};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-1:1], in_fire};
    end
  end

  always_ff @(posedge clk) begin
    hdr_q[1] <= in_cell.hdr;
    for (int s = 2; s <= int'(LATENCY); s++) begin
      hdr_q[s] <= hdr_q[s-1];
    end
  end

  // Input register
  scv_cell_val_t [NUM_BRANCHES-1:0] y_1;
  scv_chan_val_t [NUM_BRANCHES-1:0] h_1;
  scv_cell_val_t [NUM_BRANCHES-1:0] y_2;
  scv_chan_val_t [NUM_BRANCHES-1:0] h_2;

  always_ff @(posedge clk) begin
    y_1 <= in_cell.y;
    h_1 <= in_cell.h;
  end

  // Products, branch 0 then branch 1 on one set of multipliers
  // Cells are at least two cycles apart, so branch 1 takes the multipliers in
  // the cycle after branch 0, from the next input stage. Its terms go straight
  // to the weight stage, where branch 0's wait for the noise state anyway.
  logic signed   [PROD_W-1:0] hr_yr_2;
  logic signed   [PROD_W-1:0] hi_yi_2;
  logic signed   [PROD_W-1:0] hr_yi_2;
  logic signed   [PROD_W-1:0] hi_yr_2;
  logic signed   [PROD_W-1:0] hr_hr_2;
  logic signed   [PROD_W-1:0] hi_hi_2;
  scv_cell_val_t              y_pick;
  scv_chan_val_t              h_pick;

  assign y_pick = valid_q[2] ? y_2[1] : y_1[0];
  assign h_pick = valid_q[2] ? h_2[1] : h_1[0];

  always_ff @(posedge clk) begin
    hr_yr_2 <= h_pick.re * y_pick.re;
    hi_yi_2 <= h_pick.im * y_pick.im;
    hr_yi_2 <= h_pick.re * y_pick.im;
    hi_yr_2 <= h_pick.im * y_pick.re;
    hr_hr_2 <= h_pick.re * h_pick.re;
    hi_hi_2 <= h_pick.im * h_pick.im;
  end

  // Terms of the branch in the product registers
  logic signed [NUM_W-1:0] num_re_term;
  logic signed [NUM_W-1:0] num_im_term;
  logic        [DEN_W-1:0] pow_term;
  logic signed [NUM_W-1:0] num_re_3;
  logic signed [NUM_W-1:0] num_im_3;
  logic        [DEN_W-1:0] pow_3;

  assign num_re_term = NUM_W'(hr_yr_2) + NUM_W'(hi_yi_2);
  assign num_im_term = NUM_W'(hr_yi_2) - NUM_W'(hi_yr_2);
  assign pow_term    = DEN_W'($unsigned(hr_hr_2)) + DEN_W'($unsigned(hi_hi_2));

  always_ff @(posedge clk) begin
    num_re_3 <= num_re_term;
    num_im_3 <= num_im_term;
    pow_3    <= pow_term;
  end

  // Noise state of the cell's carrier
  logic          [ NUM_BRANCHES-1:0][NOISE_STATE_W-1:0] noise_state;
  logic          [ NUM_BRANCHES-1:0][NOISE_STATE_W-1:0] held_state_level;
  logic          [ NUM_BRANCHES-1:0][NOISE_STATE_W-1:0] held_offset;
  logic          [NOISE_STATE_W-1:0]                    noise_floor;
  logic          [NOISE_COUNT_W-1:0]                    noise_count;
  logic          [ NUM_BRANCHES-1:0][NOISE_STATE_W-1:0] fresh_offset;
  scv_cell_val_t [ NUM_BRANCHES-1:0]                    y_3;
  scv_chan_val_t [ NUM_BRANCHES-1:0]                    h_3;

  always_ff @(posedge clk) begin
    y_2 <= y_1;
    h_2 <= h_1;
    y_3 <= y_2;
    h_3 <= h_2;
  end

  // Branch 0's products sit in the stage-3 registers when the cell is
  // captured, branch 1's are still on the product registers
  logic [NUM_BRANCHES-1:0][NUM_W-1:0] capture_num_re;
  logic [NUM_BRANCHES-1:0][NUM_W-1:0] capture_num_im;
  logic [NUM_BRANCHES-1:0][DEN_W-1:0] capture_pow;

  assign capture_num_re = {num_re_term, num_re_3};
  assign capture_num_im = {num_im_term, num_im_3};
  assign capture_pow    = {pow_term, pow_3};

  scv_eq_noise u_noise (
      .clk             (clk),
      .rst_n           (rst_n),
      .noise_shift     (cfg.noise_shift),
      .lookup_valid    (in_fire),
      .lookup_carrier  (in_cell.hdr.carrier),
      .state           (noise_state),
      .count           (noise_count),
      .capture_valid   (valid_q[3]),
      .capture_y       (y_3),
      .capture_h       (h_3),
      .capture_num_re  (capture_num_re),
      .capture_num_im  (capture_num_im),
      .capture_pow     (capture_pow),
      .capture_hdr     (hdr_q[3]),
      .capture_init    (init_q[3]),
      .ready           (noise_ready),
      .busy            (noise_busy),
      .writing         (noise_writing),
      .symbol_start    (in_fire && in_cell.hdr.first),
      .symbol_init     (init_now),
      .held_state_level(held_state_level),
      .held_offset     (held_offset),
      .floor_level     (noise_floor),
      .fresh_offset    (fresh_offset)
  );

  // Branch weights 2^-(r / 128)
  // The weights take the two cycles after the state read, and the stage after
  // them holds both branches for two cycles while the weight multipliers take
  // branch 0 and then branch 1.
  logic        [NUM_BRANCHES-1:0][NOISE_GAIN_W-1:0] gain_4;
  logic        [NUM_BRANCHES-1:0][ NOISE_INT_W-1:0] shift_4;
  logic signed [       NUM_W-1:0]                   num_re_4[NUM_BRANCHES];
  logic signed [       NUM_W-1:0]                   num_im_4[NUM_BRANCHES];
  logic        [       DEN_W-1:0]                   pow_4   [NUM_BRANCHES];

  scv_eq_weight #(
      .STATE_W(NOISE_STATE_W)
  ) u_weight (
      .clk         (clk),
      .rst_n       (rst_n),
      .noise_shift (cfg.noise_shift),
      .state_valid (valid_q[2]),
      .state       (noise_state),
      .count       (noise_count),
      .level       (held_state_level),
      .offset      (held_offset),
      .floor_level (noise_floor),
      .weigh_valid (valid_q[3]),
      .weigh_init  (init_q[3]),
      .fresh_offset(fresh_offset),
      .gain        (gain_4),
      .shift       (shift_4)
  );

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      num_re_4[0] <= num_re_3;
      num_im_4[0] <= num_im_3;
      pow_4[0]    <= pow_3;
      num_re_4[1] <= num_re_term;
      num_im_4[1] <= num_im_term;
      pow_4[1]    <= pow_term;
    end
  end

  // Weighted terms, branch 0 then branch 1
  logic                          weight_branch;
  logic signed [     WNUM_W-1:0] wnum_re_5;
  logic signed [     WNUM_W-1:0] wnum_im_5;
  logic        [     WPOW_W-1:0] wpow_5;
  logic        [NOISE_INT_W-1:0] shift_5;

  assign weight_branch = valid_q[5];

  always_ff @(posedge clk) begin
    wnum_re_5 <= WNUM_W'(num_re_4[weight_branch]) * WNUM_W'($signed({1'b0, gain_4[weight_branch]}));
    wnum_im_5 <= WNUM_W'(num_im_4[weight_branch]) * WNUM_W'($signed({1'b0, gain_4[weight_branch]}));
    wpow_5 <= WPOW_W'(pow_4[weight_branch]) * WPOW_W'(gain_4[weight_branch]);
    shift_5 <= shift_4[weight_branch];
  end

  // Weight shifts
  // Branch 0's terms are held a cycle, branch 1's go straight into the sums.
  logic signed [NUM_W-1:0] num_re_shifted;
  logic signed [NUM_W-1:0] num_im_shifted;
  logic        [DEN_W-1:0] pow_shifted;
  logic signed [NUM_W-1:0] num_re_6;
  logic signed [NUM_W-1:0] num_im_6;
  logic        [DEN_W-1:0] pow_6;

  assign num_re_shifted = NUM_W'(wnum_re_5 >>> (NOISE_GAIN_FRAC + 32'(shift_5)));
  assign num_im_shifted = NUM_W'(wnum_im_5 >>> (NOISE_GAIN_FRAC + 32'(shift_5)));
  assign pow_shifted    = DEN_W'(wpow_5 >> (NOISE_GAIN_FRAC + 32'(shift_5)));

  always_ff @(posedge clk) begin
    if (valid_q[5]) begin
      num_re_6 <= num_re_shifted;
      num_im_6 <= num_im_shifted;
      pow_6    <= pow_shifted;
    end
  end

  // Branch sums
  logic signed [NUM_W-1:0] num_re_7;
  logic signed [NUM_W-1:0] num_im_7;
  logic        [DEN_W-1:0] den_7;
  logic signed [NUM_W-1:0] num_re_sum;
  logic signed [NUM_W-1:0] num_im_sum;
  logic        [DEN_W-1:0] den_sum;

  assign num_re_sum = num_re_6 + num_re_shifted;
  assign num_im_sum = num_im_6 + num_im_shifted;
  assign den_sum    = pow_6 + pow_shifted;

  always_ff @(posedge clk) begin
    num_re_7 <= num_re_sum;
    num_im_7 <= num_im_sum;
    den_7    <= den_sum;
  end

  // CSI normalization sum
  // A symbol without a usable previous mean is scaled by its own running mean
  // over the data cells up to this cell. That includes the symbol after a
  // restart, because the restart symbol's channel estimate comes from an
  // incomplete pilot grid and its mean can be far off.
  logic                        data_7;
  logic                        first_7;
  logic                        last_7;
  logic                        running_now;
  logic                        running_sym;
  logic                        restart_before;
  logic      [      SUM_W-1:0] sum_acc;
  logic      [    COUNT_W-1:0] cnt_acc;
  logic      [      SUM_W-1:0] sum_prev;
  logic      [    COUNT_W-1:0] cnt_prev;
  logic                        prev_valid;
  logic      [      SUM_W-1:0] base_sum;
  logic      [    COUNT_W-1:0] base_cnt;
  logic      [      SUM_W-1:0] run_sum;
  logic      [    COUNT_W-1:0] run_cnt;
  logic      [      SUM_W-1:0] total_sum;
  logic      [    COUNT_W-1:0] total_cnt;
  logic      [      SUM_W-1:0] sel_sum_8;
  logic      [    COUNT_W-1:0] sel_cnt_8;
  logic      [BLANK_CNT_W-1:0] blank_8;
  scv_mode_e                   mode_8;
  logic      [    COUNT_W-1:0] blank_cnt_8;
  logic      [    COUNT_W-1:0] blank_keep;
  logic      [  2*COUNT_W-1:0] blank_prod;

  // Blanked samples lower the symbol's CSI by 4/N each, taken on the count
  // that divides the mean so that CSI keeps one multiply
  assign blank_keep = (32'(blank_8) * 4 >= 32'(fft_size(
      mode_8
  ))) ? '0 : COUNT_W'(32'(fft_size(
      mode_8
  )) - 32'(blank_8) * 4);
  assign blank_prod = sel_cnt_8 * blank_keep;
  assign blank_cnt_8 = COUNT_W'(blank_prod >> fft_log2(mode_8));

  assign data_7 = valid_q[7] && (hdr_q[7].kind == CELL_DATA);
  assign first_7 = valid_q[7] && hdr_q[7].first;
  assign last_7 = valid_q[7] && hdr_q[7].last;
  assign running_now = first_7 ?
      (hdr_q[7].tag.flags.restart || restart_before || !prev_valid) : running_sym;
  assign base_sum = first_7 ? '0 : sum_acc;
  assign base_cnt = first_7 ? '0 : cnt_acc;
  assign run_sum = base_sum + SUM_W'(den_7);
  assign run_cnt = base_cnt + 1'b1;
  assign total_sum = data_7 ? run_sum : base_sum;
  assign total_cnt = data_7 ? run_cnt : base_cnt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_sym    <= 1'b1;
      restart_before <= 1'b0;
      sum_acc        <= '0;
      cnt_acc        <= '0;
      sum_prev       <= '0;
      cnt_prev       <= '0;
      prev_valid     <= 1'b0;
    end else if (valid_q[7]) begin
      running_sym <= running_now;
      if (first_7) begin
        restart_before <= hdr_q[7].tag.flags.restart;
      end
      sum_acc <= total_sum;
      cnt_acc <= total_cnt;
      if (last_7 && (total_cnt != '0) && (total_sum != '0)) begin
        sum_prev   <= total_sum;
        cnt_prev   <= total_cnt;
        prev_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    sel_sum_8 <= running_now ? run_sum : sum_prev;
    sel_cnt_8 <= running_now ? run_cnt : cnt_prev;
    blank_8   <= hdr_q[7].tag.blank_count;
    mode_8    <= hdr_q[7].tag.cfg.mode;
  end

  function automatic logic [COUNT_W-1:0] fft_size(input scv_mode_e mode);
    return (mode == MODE_8K) ? COUNT_W'(1 << FFT_LOG2_8K) : COUNT_W'(1 << FFT_LOG2_2K);
  endfunction

  function automatic int unsigned fft_log2(input scv_mode_e mode);
    return (mode == MODE_8K) ? FFT_LOG2_8K : FFT_LOG2_2K;
  endfunction

  // Reciprocals of the cell power and of the symbol sum
  logic                den_zero_16;
  logic [DEN_LZ_W-1:0] den_lz_16;
  logic [  MANT_W-1:0] den_mant_16;
  logic [ RECIP_W-1:0] den_recip_16;
  logic                sum_zero_17;
  logic [SUM_LZ_W-1:0] sum_lz_17;
  logic [ RECIP_W-1:0] sum_recip_17;
  // Only the reciprocal of the sum is needed, not its mantissa
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  MANT_W-1:0] sum_mant_17;
  /* verilator lint_on UNUSEDSIGNAL */

  // One reciprocal serves both, because cells are at least two cycles apart
  // and a cell's sum enters one cycle after its power. The power is widened to
  // the sum, which leaves mantissa and reciprocal unchanged and moves the
  // leading-zero count by a constant.
  logic                shared_zero;
  logic [SUM_LZ_W-1:0] shared_lz;
  logic [  MANT_W-1:0] shared_mant;
  logic [ RECIP_W-1:0] shared_recip;

  scv_eq_recip u_recip (
      .clk      (clk),
      .in_value (valid_q[8] ? sel_sum_8 : SUM_W'(den_7)),
      .out_zero (shared_zero),
      .out_lz   (shared_lz),
      .out_mant (shared_mant),
      .out_recip(shared_recip)
  );

  assign den_zero_16  = shared_zero;
  assign den_lz_16    = DEN_LZ_W'(shared_lz - SUM_LZ_W'(SUM_W - DEN_W));
  assign den_mant_16  = shared_mant;
  assign den_recip_16 = shared_recip;
  assign sum_zero_17  = shared_zero;
  assign sum_lz_17    = shared_lz;
  assign sum_mant_17  = shared_mant;
  assign sum_recip_17 = shared_recip;

  // Delay lines to the reciprocal outputs
  logic signed [        NUM_W-1:0]              num_re_dly[RECIP_LATENCY];
  logic signed [        NUM_W-1:0]              num_im_dly[RECIP_LATENCY];
  logic        [RECIP_LATENCY-1:0][COUNT_W-1:0] cnt_dly;

  always_ff @(posedge clk) begin
    num_re_dly[0] <= num_re_7;
    num_im_dly[0] <= num_im_7;
    for (int s = 1; s < int'(RECIP_LATENCY); s++) begin
      num_re_dly[s] <= num_re_dly[s-1];
      num_im_dly[s] <= num_im_dly[s-1];
    end
    cnt_dly <= {cnt_dly[RECIP_LATENCY-2:0], blank_cnt_8};

  end

  // Normalize the numerator by the denominator shift
  localparam int unsigned WIDE_W = NUM_W + DEN_W;

  logic signed [  WIDE_W-1:0] wide_re;
  logic signed [  WIDE_W-1:0] wide_im;
  // The low bits fall away when the quotient is formed
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [  NORM_W-1:0] norm_re_17;
  logic signed [  NORM_W-1:0] norm_im_17;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       ovf_re_17;
  logic                       ovf_im_17;
  logic                       neg_re_17;
  logic                       neg_im_17;
  logic                       den_zero_17;
  logic        [DEN_LZ_W-1:0] den_lz_17;
  logic        [  MANT_W-1:0] den_mant_17;
  logic        [ RECIP_W-1:0] den_recip_17;

  assign wide_re = WIDE_W'(num_re_dly[RECIP_LATENCY-1]) <<< den_lz_16;
  assign wide_im = WIDE_W'(num_im_dly[RECIP_LATENCY-1]) <<< den_lz_16;

  always_ff @(posedge clk) begin
    norm_re_17   <= NORM_W'(wide_re);
    norm_im_17   <= NORM_W'(wide_im);
    ovf_re_17    <= !(&wide_re[WIDE_W-1:NORM_W-1] || !(|wide_re[WIDE_W-1:NORM_W-1]));
    ovf_im_17    <= !(&wide_im[WIDE_W-1:NORM_W-1] || !(|wide_im[WIDE_W-1:NORM_W-1]));
    neg_re_17    <= wide_re[WIDE_W-1];
    neg_im_17    <= wide_im[WIDE_W-1];
    den_zero_17  <= den_zero_16;
    den_lz_17    <= den_lz_16;
    den_mant_17  <= den_mant_16;
    den_recip_17 <= den_recip_16;
  end

  // Quotient and CSI ratio products
  logic signed [        X_PROD_W-1:0] x_prod_re_18;
  logic signed [        X_PROD_W-1:0] x_prod_im_18;
  logic                               x_sat_re_18;
  logic                               x_sat_im_18;
  logic                               x_neg_re_18;
  logic                               x_neg_im_18;
  logic                               x_zero_18;
  logic        [      CSI_PROD_W-1:0] ratio_18;
  logic                               csi_zero_18;
  logic signed [                 7:0] csi_shift_18;
  logic        [         COUNT_W-1:0] cnt_18;

  logic signed [NORM_W-NORM_DROP-1:0] trunc_re;
  logic signed [NORM_W-NORM_DROP-1:0] trunc_im;

  assign trunc_re = norm_re_17[NORM_W-1:NORM_DROP];
  assign trunc_im = norm_im_17[NORM_W-1:NORM_DROP];

  always_ff @(posedge clk) begin
    x_prod_re_18 <= X_PROD_W'(trunc_re) * X_PROD_W'($signed({1'b0, den_recip_17}));
    x_prod_im_18 <= X_PROD_W'(trunc_im) * X_PROD_W'($signed({1'b0, den_recip_17}));
    x_sat_re_18 <= ovf_re_17;
    x_sat_im_18 <= ovf_im_17;
    x_neg_re_18 <= neg_re_17;
    x_neg_im_18 <= neg_im_17;
    x_zero_18 <= den_zero_17;
    ratio_18 <= den_mant_17 * sum_recip_17;
    csi_zero_18 <= den_zero_17 || sum_zero_17;
    csi_shift_18 <= 8'(signed'({1'b0, den_lz_17})) - 8'(signed'({1'b0, sum_lz_17}))
        + 8'(CSI_SHIFT_BIAS);
    cnt_18 <= cnt_dly[RECIP_LATENCY-1];
  end

  // Round and saturate the cell, scale the CSI by the cell count
  scv_eq_val_t                x_19;
  logic        [SCALED_W-1:0] scaled_19;
  logic                       csi_zero_19;
  logic signed [         7:0] csi_shift_19;

  function automatic logic signed [EQ_W-1:0] round_sat(input logic signed [X_PROD_W-1:0] value,
                                                       input logic sat, input logic negative,
                                                       input logic zero);
    logic signed [X_PROD_W-1:0] rounded;
    rounded = (value + (X_PROD_W'(1) <<< (X_SHIFT - 1))) >>> X_SHIFT;
    if (zero) begin
      return '0;
    end else if (sat) begin
      return negative ? EQ_W'(-X_MAX) : EQ_W'(X_MAX);
    end else if (rounded > X_PROD_W'(X_MAX)) begin
      return EQ_W'(X_MAX);
    end else if (rounded < -X_PROD_W'(X_MAX)) begin
      return EQ_W'(-X_MAX);
    end else begin
      return EQ_W'(rounded);
    end
  endfunction

  always_ff @(posedge clk) begin
    x_19.re      <= round_sat(x_prod_re_18, x_sat_re_18, x_neg_re_18, x_zero_18);
    x_19.im      <= round_sat(x_prod_im_18, x_sat_im_18, x_neg_im_18, x_zero_18);
    scaled_19    <= RATIO_W'(ratio_18 >> RECIP_W - 1) * cnt_18;
    csi_zero_19  <= csi_zero_18;
    csi_shift_19 <= csi_shift_18;
  end

  // CSI shift, keeping one extra bit for rounding
  scv_eq_val_t                x_20;
  logic        [SCALED_W-1:0] half_20;
  logic                       csi_sat_20;
  logic                       csi_zero_20;

  always_ff @(posedge clk) begin
    x_20        <= x_19;
    csi_zero_20 <= csi_zero_19;
    csi_sat_20  <= (csi_shift_19 <= 0);
    if (csi_shift_19 <= 0 || csi_shift_19 > 8'(SCALED_W)) begin
      half_20 <= '0;
    end else begin
      half_20 <= scaled_19 >> (csi_shift_19 - 1);
    end
  end

  // CSI round and saturate
  scv_eq_val_t                x_21;
  logic        [   CSI_W-1:0] csi_21;
  logic        [SCALED_W-1:0] csi_round;

  assign csi_round = (half_20 + 1'b1) >> 1;

  always_ff @(posedge clk) begin
    x_21 <= x_20;
    if (csi_zero_20) begin
      csi_21 <= '0;
    end else if (csi_sat_20 || csi_round > SCALED_W'((1 << CSI_W) - 1)) begin
      csi_21 <= '1;
    end else begin
      csi_21 <= CSI_W'(csi_round);
    end
  end

  // Output FIFO
  eqcell_t             pipe_cell;
  logic                out_empty;
  logic                out_full;
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [OCC_W-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    pipe_cell     = '0;
    pipe_cell.hdr = hdr_q[LATENCY];
    pipe_cell.x   = x_21;
    pipe_cell.csi = csi_21;
  end

  scv_fifo #(
      .data_t(eqcell_t),
      .DEPTH (OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .clear    (1'b0),
      .rst_n    (rst_n),
      .push     (valid_q[LATENCY]),
      .push_data(pipe_cell),
      .pop      (out_fire),
      .head     (out_cell),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count)
  );

  assign out_valid = !out_empty;

  // Monitor stream
  scv_eq_mon #(
      .eqcell_t(eqcell_t)
  ) u_mon (
      .clk              (clk),
      .rst_n            (rst_n),
      .cell_valid       (valid_q[LATENCY]),
      .cell_in          (pipe_cell),
      .m_axis_mon_tvalid(m_axis_mon_tvalid),
      .m_axis_mon_tready(m_axis_mon_tready),
      .m_axis_mon_tdata (m_axis_mon_tdata),
      .m_axis_mon_tuser (m_axis_mon_tuser),
      .m_axis_mon_tlast (m_axis_mon_tlast),
      .mon_drop         (mon_drop)
  );

  // Symbols held, per mode
  logic [1:0][MODE_CNT_W-1:0] mode_cells;
  logic                       in_mode;
  logic                       out_mode;

  assign in_mode  = in_cell.hdr.tag.cfg.mode;
  assign out_mode = out_cell.hdr.tag.cfg.mode;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_cells <= '0;
    end else begin
      for (int m = 0; m < 2; m++) begin
        mode_cells[m] <= mode_cells[m] + MODE_CNT_W'(in_fire && (in_mode == 1'(m)))
            - MODE_CNT_W'(out_fire && (out_mode == 1'(m)));
      end
    end
  end

  assign busy_modes[0] = (mode_cells[0] != '0);
  assign busy_modes[1] = (mode_cells[1] != '0);

`ifndef SYNTHESIS
  // Output order within a symbol
  logic [CARRIER_W-1:0] last_carrier;
  logic [SYM_CNT_W-1:0] last_count;
  logic                 in_symbol;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_carrier <= '0;
      last_count   <= '0;
      in_symbol    <= 1'b0;
    end else if (out_fire) begin
      last_carrier <= out_cell.hdr.carrier;
      last_count   <= out_cell.hdr.tag.count;
      in_symbol    <= !out_cell.hdr.last;
    end
  end

  // Assertions
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_ready |=> in_valid && $stable(
      in_cell
  ));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_cell
  ));


  a_recip_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(valid_q[7] && valid_q[8]));

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= OCC_W'(OUT_DEPTH));

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q[LATENCY] |-> !out_full);


  a_carrier_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_fire && in_symbol && !out_cell.hdr.first |->
      out_cell.hdr.carrier > last_carrier && out_cell.hdr.tag.count == last_count);

  a_symbol_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_fire && !in_symbol |-> out_cell.hdr.first);
`endif

endmodule
