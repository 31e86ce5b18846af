// Post-FFT synchronization. For each symbol that the FFT hands over we run up
// to three passes over its buffers: the integer-offset search (while ctrl asks
// for it), the pilot pass over the continual-pilot list that measures CPE and
// the phase slope, and the drain that rescales, rotates and labels every
// active carrier on its way to chest. All passes share one read pipeline.
// A window is compared only with the window of the previous symbol count, and
// a flush from ctrl makes every window framed before it unpaired.
module scv_postsync
  import scv_pkg::*;
  import scv_ps_pkg::*;
  import scv_cordic_pkg::*;
#(
    parameter type buf_req_t = scv_buf_req_t,
    parameter type buf_rsp_t = scv_buf_rsp_t,
    parameter type cell_t = scv_cell_t,
    parameter type tbl_req_t = scv_tbl_req_t,
    parameter type tbl_rsp_t = scv_tbl_rsp_t,
    // Cells are FFT words scaled by 2^(exponent - REF). The r2c level loop
    // holds each resampled component near 2^11 RMS, and REF leaves data cells
    // near 500 RMS, a quarter of the 12-bit full scale
`ifdef SCV_SMALL
    parameter int unsigned REF_2K = 5,
    parameter int unsigned REF_8K = 6
`else
    parameter int unsigned REF_2K = 8,
    parameter int unsigned REF_8K = 9
`endif
) (
    input logic clk,
    input logic rst_n,

    input  logic           sym_valid,
    output logic           sym_ready,
    input  scv_sym_ready_t sym_info,
    output logic           buf_req_valid,
    input  logic           buf_req_ready,
    output buf_req_t       buf_req,
    input  logic           buf_rsp_valid,
    input  buf_rsp_t       buf_rsp,
    output logic           sym_release,

    input logic signed [  PHASE_W-1:0] timing_drift,
    input logic                        int_search,
    input logic                        int_wide,
    input logic                        flush,
    input logic        [SYM_CNT_W-1:0] frame_count,

    output logic                 out_valid,
    input  logic                 out_ready,
    output cell_t                out_cell,
    output scv_postsync_result_t result,
    output scv_tps_cell_t        tps_cell,

    input  logic     tbl_req_valid,
    output logic     tbl_req_ready,
    input  tbl_req_t tbl_req,
    output logic     tbl_rsp_valid,
    output tbl_rsp_t tbl_rsp,

    output logic [1:0] busy_modes
);

  // Sizes
  // RAMP_W and FRAC must equal those of scv_ps_datapath
  localparam int unsigned RAMP_W = 24;
  localparam int unsigned TAU_W = WIN_OFS_W + 10 + 4;
  localparam int unsigned FRAC = 4;
  localparam int unsigned SUM_W = 30;
  localparam int unsigned OUT_DEPTH = 16;
  localparam int unsigned NUM_VECTORS = NUM_BRANCHES + 7;
  localparam int signed SEARCH_RANGE = 128;
  localparam int unsigned WEIGHT_W = 4;
  // Steps of the weight wait: the weights are taken once the last noise
  // magnitude has passed the log registers, and the combined angles start
  // after the weighted quarter and half sums have settled
  localparam logic [3:0] WEIGH_AT = 4'd6;
  localparam logic [3:0] WEIGH_END = 4'd10;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_SETUP,
    ST_SEARCH,
    ST_PILOT,
    ST_ANGLES,
    ST_NOISE,
    ST_WEIGH,
    ST_DRAIN,
    ST_FINISH
  } state_e;

  state_e                                    state;

  // ---------------------------------------------------------------------------
  // Symbol parameters
  // ---------------------------------------------------------------------------
  scv_tag_t                                  tag;
  logic        [NUM_BRANCHES-1:0][EXP_W-1:0] exponent;
  logic                                      search_on;
  logic                                      search_wide;
  logic signed [   INT_OFS_W-1:0]            applied_offset;
  logic        [             2:0]            setup_step;
  logic signed [       TAU_W-1:0]            drift_acc;
  logic signed [       TAU_W-1:0]            tau;
  logic        [      RAMP_W-1:0]            step;
  logic        [   CARRIER_W-1:0]            centre;
  logic        [   CARRIER_W-1:0]            quarter_low;
  logic        [   CARRIER_W-1:0]            quarter_high;
  logic        [   CARRIER_W-1:0]            last_carrier;
  logic        [   CARRIER_W-1:0]            bin_mask;
  logic        [      LIST_W-1:0]            list_size;
  logic        [      CPL_AW-1:0]            list_base;
  logic        [      MAP_AW-1:0]            map_base;
  logic        [NUM_BRANCHES-1:0]            shift_right;
  logic        [NUM_BRANCHES-1:0][      4:0] shift_amount;

  logic                                      mode_8k;
  assign mode_8k = (tag.cfg.mode == MODE_8K);

  function automatic logic [4:0] clamp_shift(int value);
    return (value > 20) ? 5'd20 : 5'(value);
  endfunction

  // Rescale shift per branch, the step of the timing ramp in turns per carrier
  always_ff @(posedge clk) begin
    if (state == ST_SETUP && setup_step == 3'd0) begin
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        int rel;
        rel = int'(exponent[b]) - int'(mode_8k ? REF_8K : REF_2K) + int'(FRAC);
        shift_right[b]  <= (rel < 0);
        shift_amount[b] <= (rel < 0) ? clamp_shift(-rel) : clamp_shift(rel);
      end
      tau <= (TAU_W'(tag.win_offset) <<< 10) + drift_acc;
    end
    if (state == ST_SETUP && setup_step == 3'd1) begin
      step <= mode_8k ? RAMP_W'(tau <<< (14 - FFT_LOG2_8K)) : RAMP_W'(tau <<< (14 - FFT_LOG2_2K));
    end
  end

  // ---------------------------------------------------------------------------
  // Tables and the read side
  // ---------------------------------------------------------------------------
  logic                                  map_dp_en;
  logic        [             MAP_AW-1:0] map_dp_addr;
  logic        [              MAP_W-1:0] map_rdata;
  logic                                  cpl_dp_en;
  logic        [             CPL_AW-1:0] cpl_dp_addr;
  logic        [              CPL_W-1:0] cpl_rdata;
  logic                                  walk_start;
  pass_e                                 walk_start_pass;
  logic signed [          INT_OFS_W-1:0] shift_last;
  logic                                  reader_idle;
  hdr_t                                  inflight_head;
  logic        [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic                                  cell_push;

  scv_ps_tables #(
      .tbl_req_t(tbl_req_t),
      .tbl_rsp_t(tbl_rsp_t)
  ) u_tables (
      .clk          (clk),
      .rst_n        (rst_n),
      .map_dp_en    (map_dp_en),
      .map_dp_addr  (map_dp_addr),
      .map_rdata    (map_rdata),
      .cpl_dp_en    (cpl_dp_en),
      .cpl_dp_addr  (cpl_dp_addr),
      .cpl_rdata    (cpl_rdata),
      .tbl_req_valid(tbl_req_valid),
      .tbl_req_ready(tbl_req_ready),
      .tbl_req      (tbl_req),
      .tbl_rsp_valid(tbl_rsp_valid),
      .tbl_rsp      (tbl_rsp)
  );

  scv_ps_reader #(
      .buf_req_t(buf_req_t),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_reader (
      .clk            (clk),
      .rst_n          (rst_n),
      .walk_start     (walk_start),
      .walk_start_pass(walk_start_pass),
      .setup          (state == ST_SETUP),
      .shift_last     (shift_last),
      .centre         (centre),
      .last_carrier   (last_carrier),
      .bin_mask       (bin_mask),
      .list_size      (list_size),
      .list_base      (list_base),
      .map_base       (map_base),
      .applied_offset (applied_offset),
      .map_dp_en      (map_dp_en),
      .map_dp_addr    (map_dp_addr),
      .map_rdata      (map_rdata),
      .cpl_dp_en      (cpl_dp_en),
      .cpl_dp_addr    (cpl_dp_addr),
      .cpl_rdata      (cpl_rdata),
      .buf_req_valid  (buf_req_valid),
      .buf_req_ready  (buf_req_ready),
      .buf_req        (buf_req),
      .buf_rsp_valid  (buf_rsp_valid),
      .rsp_hdr        (inflight_head),
      .out_count      (out_count),
      .cell_push      (cell_push),
      .idle           (reader_idle)
  );

  // ---------------------------------------------------------------------------
  // Response pipeline: rescale, ramp angle, rotation
  // ---------------------------------------------------------------------------
  logic                                         r1_valid;
  // Only the search fields of the header are read here
  /* verilator lint_off UNUSEDSIGNAL */
  hdr_t                                         r1_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed   [NUM_BRANCHES-1:0][CELL_W-1:0] search_re;
  logic signed   [NUM_BRANCHES-1:0][CELL_W-1:0] search_im;
  logic          [NUM_BRANCHES-1:0][RAMP_W-1:0] cpe_abs;
  logic                                         post_valid;
  post_t                                        post_hdr;
  scv_cell_val_t [NUM_BRANCHES-1:0]             rot_y;

  scv_ps_datapath u_datapath (
      .clk         (clk),
      .rst_n       (rst_n),
      .rsp_valid   (buf_rsp_valid),
      .rsp_data    (buf_rsp.branch),
      .rsp_hdr     (inflight_head),
      .centre      (centre),
      .step        (step),
      .shift_right (shift_right),
      .shift_amount(shift_amount),
      .cpe_abs     (cpe_abs),
      .search_valid(r1_valid),
      .search_hdr  (r1_hdr),
      .search_re   (search_re),
      .search_im   (search_im),
      .post_valid  (post_valid),
      .post_hdr    (post_hdr),
      .post_y      (rot_y)
  );

  // ---------------------------------------------------------------------------
  // Estimators
  // ---------------------------------------------------------------------------
  logic                                                    est_clear;
  logic                                                    search_done;
  logic signed [   INT_OFS_W-1:0]                          best_shift;
  logic        [    METRIC_W-1:0]                          best_metric;
  logic                                                    search_half;
  logic                                                    peak_clear;
  logic signed [NUM_BRANCHES-1:0][   SUM_W-1:0]            cpe_re;
  logic signed [NUM_BRANCHES-1:0][   SUM_W-1:0]            cpe_im;
  logic signed [NUM_BRANCHES-1:0][         3:0][SUM_W-1:0] branch_quarter_re;
  logic signed [NUM_BRANCHES-1:0][         3:0][SUM_W-1:0] branch_quarter_im;
  logic        [NUM_BRANCHES-1:0][   SUM_W-1:0]            pair_power;
  logic                                                    pilot_done;
  logic                                                    drain_done;
  logic        [NUM_BRANCHES-1:0][WEIGHT_W-1:0]            weight_shift;
  logic        [             1:0]                          sp_phase;
  logic                                                    tps_prev_ok;

  assign est_clear = (state == ST_SETUP) && (setup_step == 3'd0);

  // Band quarter of a continual pilot, for the unwrapping of the phase slope
  function automatic logic [1:0] quarter_of(logic [CARRIER_W-1:0] carrier);
    logic upper;
    upper = carrier > centre;
    return {upper, upper ? (carrier > quarter_high) : (carrier > quarter_low)};
  endfunction

  scv_ps_search #(
      .Y_W    (CELL_W),
      .SHIFT_W(INT_OFS_W)
  ) u_search (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (est_clear),
      .in_valid     (r1_valid && r1_hdr.pass == PASS_SEARCH),
      .in_dummy     (r1_hdr.dummy),
      .in_band_start(r1_hdr.band_start),
      .in_shift_end (r1_hdr.dummy),
      .in_search_end(r1_hdr.dummy && r1_hdr.last),
      .in_shift     (r1_hdr.shift),
      .in_bin       (r1_hdr.bin),
      .write_half   (search_half),
      .in_re        (search_re),
      .in_im        (search_im),
      .done         (search_done),
      .best_shift   (best_shift),
      .best_metric  (best_metric),
      .peak_clear   (peak_clear)
  );

  scv_ps_pilots #(
      .CP_DEPTH (CP_LIST_8K),
      .TPS_DEPTH(TPS_DEPTH),
      .SUM_W    (SUM_W)
  ) u_pilots (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (est_clear),
      .in_valid      (post_valid),
      .in_pilot      (post_hdr.pass == PASS_PILOT),
      .in_tps        (post_hdr.pass == PASS_DRAIN && post_hdr.map.tps),
      .in_last       (post_hdr.last),
      .in_quarter    (quarter_of(post_hdr.carrier)),
      .in_sp         (post_hdr.map.sp),
      .in_index      (post_hdr.store_index),
      .in_y          (rot_y),
      .tps_prev_valid(tps_prev_ok),
      .count         (tag.count),
      .cpe_re        (cpe_re),
      .cpe_im        (cpe_im),
      .quarter_re    (branch_quarter_re),
      .quarter_im    (branch_quarter_im),
      .pair_power    (pair_power),
      .pilot_done    (pilot_done),
      .drain_done    (drain_done),
      .sp_phase      (sp_phase),
      .tps_cell      (tps_cell)
  );

  // Centroid of the summed pilots against the band centre
  localparam int unsigned RATIO_FRAC = 16;

  logic                         centroid_ready;
  logic signed [RATIO_FRAC+1:0] centroid_ratio;
  logic                         scale_ready;
  logic        [RATIO_FRAC-1:0] centroid_scale;

  scv_ps_centroid #(
      .RATIO_FRAC(RATIO_FRAC)
  ) u_centroid (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (est_clear),
      .in_valid    (post_valid && post_hdr.pass == PASS_PILOT),
      .in_carrier  (post_hdr.carrier),
      .centre      (centre),
      .quarter_low (quarter_low),
      .quarter_high(quarter_high),
      .fft_bits    (4'(fft_log2(tag.cfg.mode))),
      .start       (pilot_done),
      .ready       (centroid_ready),
      .ratio       (centroid_ratio),
      .scale_ready (scale_ready),
      .scale       (centroid_scale)
  );

  // ---------------------------------------------------------------------------
  // Angles of the pilot sums
  // ---------------------------------------------------------------------------
  // Must equal IN_W of scv_ps_vector
  localparam int unsigned VEC_W = SUM_W + 1;
  localparam int unsigned VEC_IDX_W = $clog2(NUM_VECTORS + 1);

  logic        [  VEC_IDX_W-1:0]              vector_index;
  logic                                       vector_start;
  logic                                       vector_done;
  logic signed [      VEC_W-1:0]              vector_re;
  logic signed [      VEC_W-1:0]              vector_im;
  logic signed [      VEC_W-1:0]              estimate_re;
  logic signed [      VEC_W-1:0]              estimate_im;
  logic        [    ANGLE_W-1:0]              vector_angle;
  logic        [        VEC_W:0]              vector_magnitude;
  logic        [NUM_VECTORS-1:0][ANGLE_W-1:0] angles;
  logic        [        VEC_W:0]              total_magnitude;

  // Quarter sums of both branches, each branch at its weight. The weights
  // settle during the wait after the branch vectors, before these are used.
  logic signed [            3:0][  SUM_W-1:0] quarter_re;
  logic signed [            3:0][  SUM_W-1:0] quarter_im;

  always_ff @(posedge clk) begin
    logic signed [SUM_W-1:0] sum_re;
    logic signed [SUM_W-1:0] sum_im;
    for (int q = 0; q < 4; q++) begin
      sum_re = '0;
      sum_im = '0;
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        sum_re = sum_re + ($signed(branch_quarter_re[b][q]) >>> weight_shift[b]);
        sum_im = sum_im + ($signed(branch_quarter_im[b][q]) >>> weight_shift[b]);
      end
      quarter_re[q] <= sum_re;
      quarter_im[q] <= sum_im;
    end
  end

  // Half-band sums, registered because the quarters are stable by the angle pass
  logic signed [1:0][VEC_W-1:0] half_re;
  logic signed [1:0][VEC_W-1:0] half_im;

  always_ff @(posedge clk) begin
    for (int h = 0; h < 2; h++) begin
      half_re[h] <= VEC_W'($signed(quarter_re[2*h])) + VEC_W'($signed(quarter_re[2*h+1]));
      half_im[h] <= VEC_W'($signed(quarter_im[2*h])) + VEC_W'($signed(quarter_im[2*h+1]));
    end
  end

  always_comb begin
    vector_re = '0;
    vector_im = '0;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      if (32'(vector_index) == b) begin
        vector_re = VEC_W'($signed(cpe_re[b]));
        vector_im = VEC_W'($signed(cpe_im[b]));
      end
    end
    // The whole band, which sums the branches' pilot products, then the
    // halves and the quarters
    if (32'(vector_index) == NUM_BRANCHES) begin
      vector_re = half_re[0] + half_re[1];
      vector_im = half_im[0] + half_im[1];
    end else if (32'(vector_index) == NUM_BRANCHES + 1) begin
      vector_re = half_re[1];
      vector_im = half_im[1];
    end else if (32'(vector_index) == NUM_BRANCHES + 2) begin
      vector_re = half_re[0];
      vector_im = half_im[0];
    end
    for (int q = 0; q < 4; q++) begin
      if (32'(vector_index) == NUM_BRANCHES + 3 + q) begin
        vector_re = VEC_W'($signed(quarter_re[q]));
        vector_im = VEC_W'($signed(quarter_im[q]));
      end
    end
    if (state == ST_NOISE) begin
      vector_re = estimate_re;
      vector_im = estimate_im;
    end
  end


  scv_ps_vector u_vector (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (vector_start),
      .in_re    (vector_re),
      .in_im    (vector_im),
      .done     (vector_done),
      .angle    (vector_angle),
      .magnitude(vector_magnitude)
  );

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  logic                        cp_valid;
  logic        [SYM_CNT_W-1:0] cp_count;
  scv_mode_e                   cp_mode;
  logic signed [INT_OFS_W-1:0] cp_offset;
  logic                        cp_prev_ok;
  logic                        tps_valid;
  logic                        tps_paired;
  logic                        search_valid;
  logic        [SYM_CNT_W-1:0] search_count;
  scv_mode_e                   search_mode;
  logic signed [INT_OFS_W-1:0] search_offset;
  logic                        search_prev_ok;
  logic                        fence_valid;
  logic        [SYM_CNT_W-1:0] fence_count;
  logic                        fresh;
  logic                        result_ok;
  logic                        int_found;
  logic                        drain_any;
  logic                        frame_ok;
  logic        [          2:0] finish_wait;
  logic        [          3:0] weigh_step;

  // Pairing with the previous symbol
  // The stores hold the last window taken here. That need not be the window
  // of the previous count, because the framer counts every window it starts,
  // also one that is aborted or dropped on the way. Counts run on across a
  // flush, so a window framed before it is never kept as a previous window.
  assign cp_prev_ok = cp_valid && (tag.count == cp_count + 1'b1) && (cp_mode == tag.cfg.mode)
                    && (cp_offset == applied_offset) && !tag.flags.restart;
  assign tps_prev_ok = tps_paired;
  assign search_prev_ok = search_valid && (tag.count == search_count + 1'b1)
                        && (search_mode == tag.cfg.mode) && (search_offset == tag.int_offset);
  assign result_ok = frame_ok && fresh;

  // Windows framed before the last flush
  logic signed [SYM_CNT_W-1:0] fence_age;
  logic                        stale_window;

  assign fence_age = sym_info.tag.count - fence_count;
  assign stale_window = fence_valid && (fence_age <= 0);

  assign walk_start = ((state == ST_SETUP) && (setup_step == 3'd3))
                    || ((state == ST_SEARCH) && search_done)
                    || ((state == ST_ANGLES) && vector_done
                        && (32'(vector_index) == NUM_VECTORS - 1));
  always_comb begin
    walk_start_pass = PASS_DRAIN;
    if (state == ST_SETUP) begin
      walk_start_pass = search_on ? PASS_SEARCH : PASS_PILOT;
    end else if (state == ST_SEARCH) begin
      walk_start_pass = PASS_PILOT;
    end
  end

  assign cell_push = post_valid && (post_hdr.pass == PASS_DRAIN);
  assign sym_ready = (state == ST_IDLE);

  // Phase slope and common-phase jump
  logic signed [PHASE_W-1:0] slope_word;
  logic signed [PHASE_W+1:0] span_word;
  logic                      jumped_q;
  logic                      phase_judge;
  logic                      result_issue;

  assign phase_judge = (state == ST_ANGLES) && vector_done
                     && (32'(vector_index) == NUM_VECTORS - 1);
  assign result_issue = (state == ST_FINISH) && (finish_wait == 3'd7) && (out_count == '0);

  scv_ps_phase u_phase (
      .clk     (clk),
      .rst_n   (rst_n),
      .angles  (angles),
      .judge   (phase_judge),
      .judge_ok(cp_prev_ok),
      .close   (result_issue),
      .close_ok(result_ok),
      .slope   (slope_word),
      .span    (span_word),
      .jumped  (jumped_q)
  );

  // CPE at the band centre
  // The pilot sums turn with the phase at the pilot centroid, which a
  // sampling-rate offset moves off the phase at the centre by the slope times
  // the centroid ratio. We take that share off every reported CPE, using the
  // slope exactly as the result reports it.
  localparam int unsigned CORRECTION_W = PHASE_W + RATIO_FRAC + 2;
  localparam int unsigned CORRECTION_SHIFT = RATIO_FRAC - (ANGLE_W - PHASE_W);

  logic signed [CORRECTION_W-1:0] correction_product;
  logic        [     ANGLE_W-1:0] correction;

  always_ff @(posedge clk) begin
    correction_product <= slope_word * centroid_ratio;
    correction <= ANGLE_W'((correction_product + (CORRECTION_W'(1) <<< (CORRECTION_SHIFT - 1)))
                           >>> CORRECTION_SHIFT);
  end

  // Timing drift per symbol
  // A drift of d samples per symbol turns the outer quarter-band centroids,
  // T - B carriers apart, by d (T - B) / N turn. The span times the scale
  // N/(2 (T - B)) is then the drift in 2^-15 sample, and we report it in
  // 2^-14 sample so that two samples fit the word. We take the span rather
  // than the half-band slope, because a clock offset attenuates the pilots
  // towards the band edges and pulls the half-band centroids inwards. At
  // 117 ppm in 8K the half-band slope reads about 0.89 of the drift and the
  // span about 0.97.
  localparam int unsigned SCALE_FRAC = RATIO_FRAC - 2;
  localparam int unsigned DRIFT_PROD_W = PHASE_W + RATIO_FRAC + 3;
  localparam logic signed [DRIFT_PROD_W-1:0] DRIFT_MAX = (DRIFT_PROD_W'(1) <<< (PHASE_W - 1)) - 1;

  logic signed [DRIFT_PROD_W-1:0] drift_product;
  logic signed [DRIFT_PROD_W-1:0] drift_rounded;
  logic signed [     PHASE_W-1:0] drift_word;

  always_ff @(posedge clk) begin
    drift_product <= span_word * $signed({1'b0, centroid_scale});
    drift_rounded <= (drift_product + (DRIFT_PROD_W'(1) <<< SCALE_FRAC)) >>> (SCALE_FRAC + 1);
    if (drift_rounded > DRIFT_MAX) begin
      drift_word <= PHASE_W'(DRIFT_MAX);
    end else if (drift_rounded < -DRIFT_MAX) begin
      drift_word <= PHASE_W'(-DRIFT_MAX);
    end else begin
      drift_word <= PHASE_W'(drift_rounded);
    end
  end

  function automatic logic [PHASE_W-1:0] centre_phase(logic [ANGLE_W-1:0] angle);
    logic [ANGLE_W-1:0] corrected;
    corrected = angle - correction;
    return PHASE_W'(corrected >> (ANGLE_W - PHASE_W));
  endfunction

  // Branch weights of the combined pilot sums
  // Each branch enters the combined sums at a weight that follows its noise,
  // so an antenna that the AGC has raised from a deep fade or from noise alone
  // cannot turn the combined CPE and slope. For the pilots y of this symbol
  // and p of the previous one, the noise is N = P - 2C with P the power of
  // both and C the sum of the quarter-band product magnitudes, and the
  // products of a branch are best weighed by C / (N (P + 2C)). We compare
  // these in eighths of an octave and shift a branch down by the nearest
  // whole octave below the best one, once it lies an octave or more below.
  // The weights come from the symbol itself, because the first pair after a
  // restart has no symbol before it and sets the first rate preload.
  localparam int unsigned EST_W = VEC_W + 4;
  localparam int unsigned LOG_W = $clog2(EST_W) + 3;
  localparam int unsigned LEVEL_W = LOG_W + 2;
  localparam int unsigned ITEMS = 5;

  logic        [    BRANCH_W-1:0]                         estimate_branch;
  logic        [             2:0]                         estimate_item;
  logic                                                   estimate_next;
  logic        [NUM_BRANCHES-1:0][  EST_W-1:0]            coherent;
  logic        [NUM_BRANCHES-1:0][    VEC_W:0]            power_magnitude;
  logic        [NUM_BRANCHES-1:0][  EST_W-1:0]            signal_level;
  logic        [NUM_BRANCHES-1:0][  EST_W-1:0]            noise_level;
  logic        [NUM_BRANCHES-1:0][  EST_W-1:0]            total_level;
  logic        [NUM_BRANCHES-1:0][        2:0][LOG_W-4:0] level_msb;
  logic        [NUM_BRANCHES-1:0][        2:0][EST_W-1:0] level_value;
  logic        [NUM_BRANCHES-1:0][        2:0][LOG_W-1:0] level_log;
  logic signed [NUM_BRANCHES-1:0][LEVEL_W-1:0]            branch_level;
  logic signed [     LEVEL_W-1:0]                         best_level;

  // Vectors of the noise pass: four quarter sums, then the pilot power of
  // both symbols. The power goes through the CORDIC as a real vector, so it
  // carries exactly the gain of the magnitudes it is compared with.
  always_ff @(posedge clk) begin
    estimate_re <= '0;
    estimate_im <= '0;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      if (32'(estimate_branch) == b) begin
        for (int q = 0; q < 4; q++) begin
          if (32'(estimate_item) == q) begin
            estimate_re <= VEC_W'($signed(branch_quarter_re[b][q]));
            estimate_im <= VEC_W'($signed(branch_quarter_im[b][q]));
          end
        end
        if (32'(estimate_item) == ITEMS - 1) begin
          estimate_re <= VEC_W'(pair_power[b]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      if (est_clear) begin
        coherent[b] <= '0;
      end else if (state == ST_NOISE && vector_done && 32'(estimate_branch) == b) begin
        if (32'(estimate_item) == ITEMS - 1) begin
          power_magnitude[b] <= vector_magnitude;
        end else begin
          coherent[b] <= coherent[b] + EST_W'(vector_magnitude);
        end
      end
    end
  end

  function automatic logic [LOG_W-4:0] leading_one(logic [EST_W-1:0] value);
    logic [LOG_W-4:0] position;
    position = '0;
    for (int i = 0; i < EST_W; i++) begin
      if (value[i]) begin
        position = (LOG_W - 3)'(i);
      end
    end
    return position;
  endfunction

  // Noise and weight, free running on the registered magnitudes
  always_ff @(posedge clk) begin
    logic [EST_W-1:0] twice;
    logic [EST_W-1:0] pair;
    logic signed [LEVEL_W-1:0] best;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      twice = coherent[b] << 1;
      pair  = EST_W'(power_magnitude[b]);
      signal_level[b] <= twice;
      noise_level[b] <= (pair > twice) ? pair - twice : EST_W'(1);
      total_level[b] <= pair + twice;

      level_value[b][0] <= signal_level[b];
      level_value[b][1] <= noise_level[b];
      level_value[b][2] <= total_level[b];
      for (int v = 0; v < 3; v++) begin
        level_msb[b][v] <= leading_one(
            v == 0 ? signal_level[b] : v == 1 ? noise_level[b] : total_level[b]
        );
        level_log[b][v] <= {
          level_msb[b][v],
          3'((level_value[b][v] << (EST_W - 1 - int'(level_msb[b][v]))) >> (EST_W - 4))
        };
      end

      branch_level[b] <= LEVEL_W'(level_log[b][0]) - LEVEL_W'(level_log[b][1])
                       - LEVEL_W'(level_log[b][2]);
    end
    best = branch_level[0];
    for (int b = 1; b < NUM_BRANCHES; b++) begin
      if (branch_level[b] > best) begin
        best = branch_level[b];
      end
    end
    best_level <= best;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_shift <= '0;
    end else if (state == ST_WEIGH && weigh_step == WEIGH_AT) begin
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        logic [LEVEL_W-1:0] below;
        below = LEVEL_W'(best_level - branch_level[b]);
        if (below < LEVEL_W'(8)) begin
          weight_shift[b] <= '0;
        end else if (below >= LEVEL_W'(8 * (1 << WEIGHT_W) - 4)) begin
          weight_shift[b] <= '1;
        end else begin
          weight_shift[b] <= WEIGHT_W'((below + LEVEL_W'(4)) >> 3);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= ST_IDLE;
      tag             <= '0;
      exponent        <= '0;
      search_on       <= 1'b0;
      search_wide     <= 1'b0;
      applied_offset  <= '0;
      setup_step      <= '0;
      drift_acc       <= '0;
      centre          <= '0;
      quarter_low     <= '0;
      quarter_high    <= '0;
      last_carrier    <= '0;
      bin_mask        <= '0;
      list_size       <= '0;
      list_base       <= '0;
      map_base        <= '0;
      shift_last      <= '0;
      cp_valid        <= 1'b0;
      cp_count        <= '0;
      cp_mode         <= MODE_2K;
      cp_offset       <= '0;
      tps_valid       <= 1'b0;
      tps_paired      <= 1'b0;
      search_valid    <= 1'b0;
      search_count    <= '0;
      search_mode     <= MODE_2K;
      search_offset   <= '0;
      fence_valid     <= 1'b0;
      fence_count     <= '0;
      fresh           <= 1'b0;
      search_half     <= 1'b0;
      int_found       <= 1'b0;
      cpe_abs         <= '0;
      vector_index    <= '0;
      vector_start    <= 1'b0;
      angles          <= '0;
      total_magnitude <= '0;
      drain_any       <= 1'b0;
      frame_ok        <= 1'b0;
      finish_wait     <= '0;
      weigh_step      <= '0;
      estimate_branch <= '0;
      estimate_item   <= '0;
      estimate_next   <= 1'b0;
      sym_release     <= 1'b0;
      result          <= '0;
    end else begin
      sym_release  <= 1'b0;
      result.valid <= 1'b0;
      vector_start <= 1'b0;

      unique case (state)
        ST_IDLE: begin
          if (sym_valid) begin
            tag            <= sym_info.tag;
            exponent       <= sym_info.exponent;
            search_on      <= int_search;
            search_wide    <= int_wide;
            setup_step     <= '0;
            drift_acc      <= sym_info.tag.flags.restart ? '0 : drift_acc + TAU_W'(timing_drift);
            centre         <= CARRIER_W'((carriers(sym_info.tag.cfg.mode) - 1) / 2);
            quarter_low    <= CARRIER_W'((carriers(sym_info.tag.cfg.mode) - 1) / 4);
            quarter_high   <= CARRIER_W'(3 * (carriers(sym_info.tag.cfg.mode) - 1) / 4);
            last_carrier   <= CARRIER_W'(carriers(sym_info.tag.cfg.mode) - 1);
            bin_mask       <= CARRIER_W'((1 << fft_log2(sym_info.tag.cfg.mode)) - 1);
            list_size      <= LIST_W'((sym_info.tag.cfg.mode == MODE_8K) ? CP_LIST_8K : CP_LIST_2K);
            list_base      <= (sym_info.tag.cfg.mode == MODE_8K) ? CPL_AW'(CP_LIST_2K) : '0;
            map_base       <= (sym_info.tag.cfg.mode == MODE_8K) ? MAP_AW'(N_2K) : '0;
            applied_offset <= sym_info.tag.int_offset;
            int_found      <= 1'b0;
            drain_any      <= 1'b0;
            fresh          <= !stale_window;
            if (!stale_window) begin
              fence_valid <= 1'b0;
            end
            state <= ST_SETUP;
          end
        end

        ST_SETUP: begin
          shift_last <= search_wide ? INT_OFS_W'(SEARCH_RANGE + 1) : INT_OFS_W'(SEARCH_RANGE);
          setup_step <= setup_step + 1'b1;
          if (setup_step == 3'd3) begin
            state <= search_on ? ST_SEARCH : ST_PILOT;
            if (!search_on) begin
              search_valid <= 1'b0;
            end
          end
        end

        ST_SEARCH: begin
          if (search_done) begin
            if (search_prev_ok && peak_clear) begin
              int_found      <= 1'b1;
              applied_offset <= tag.int_offset + best_shift;
            end
            search_valid  <= fresh;
            search_count  <= tag.count;
            search_mode   <= tag.cfg.mode;
            search_offset <= tag.int_offset;
            search_half   <= !search_half;
            state         <= ST_PILOT;
          end
        end

        ST_PILOT: begin
          if (pilot_done) begin
            vector_index <= '0;
            vector_start <= 1'b1;
            state        <= ST_ANGLES;
          end
        end

        ST_ANGLES: begin
          if (vector_done) begin
            for (int v = 0; v < NUM_VECTORS; v++) begin
              if (32'(vector_index) == v) begin
                angles[v] <= vector_angle;
              end
            end
            if (32'(vector_index) == NUM_BRANCHES) begin
              total_magnitude <= vector_magnitude;
            end
            if (32'(vector_index) == NUM_BRANCHES - 1) begin
              vector_index    <= vector_index + 1'b1;
              estimate_branch <= '0;
              estimate_item   <= '0;
              estimate_next   <= 1'b1;
              state           <= ST_NOISE;
            end else if (32'(vector_index) == NUM_VECTORS - 1) begin
              for (int b = 0; b < NUM_BRANCHES; b++) begin
                cpe_abs[b] <= cp_prev_ok ? cpe_abs[b] + (RAMP_W'(angles[b]) << (RAMP_W - ANGLE_W))
                                         : '0;
              end
              frame_ok   <= cp_prev_ok;
              tps_paired <= cp_prev_ok && tps_valid;
              cp_valid   <= fresh;
              cp_count   <= tag.count;
              cp_mode    <= tag.cfg.mode;
              cp_offset  <= applied_offset;
              state      <= ST_DRAIN;
            end else begin
              vector_index <= vector_index + 1'b1;
              vector_start <= 1'b1;
            end
          end
        end

        // The input register takes a cycle to follow the counters
        ST_NOISE: begin
          estimate_next <= 1'b0;
          vector_start  <= estimate_next;
          if (vector_done) begin
            if (32'(estimate_item) != ITEMS - 1) begin
              estimate_item <= estimate_item + 1'b1;
              estimate_next <= 1'b1;
            end else if (32'(estimate_branch) != NUM_BRANCHES - 1) begin
              estimate_branch <= estimate_branch + 1'b1;
              estimate_item   <= '0;
              estimate_next   <= 1'b1;
            end else begin
              weigh_step <= '0;
              state      <= ST_WEIGH;
            end
          end
        end

        // Branch weights, then the combined sums through their registers
        ST_WEIGH: begin
          weigh_step <= weigh_step + 1'b1;
          if (weigh_step == WEIGH_END) begin
            vector_start <= 1'b1;
            state        <= ST_ANGLES;
          end
        end

        ST_DRAIN: begin
          if (cell_push) begin
            drain_any <= 1'b1;
          end
          if (drain_done || (reader_idle && !drain_any && !walk_start)) begin
            tps_valid   <= fresh;
            finish_wait <= '0;
            state       <= ST_FINISH;
          end
        end

        ST_FINISH: begin
          if (finish_wait != 3'd7) begin
            finish_wait <= finish_wait + 1'b1;
          end else if (out_count == '0) begin
            sym_release  <= 1'b1;
            result.valid <= 1'b1;
            result.count <= tag.count;
            for (int b = 0; b < NUM_BRANCHES; b++) begin
              result.cpe[b] <= result_ok ? centre_phase(angles[b]) : '0;
            end
            result.cpe_combined <= result_ok ? centre_phase(angles[NUM_BRANCHES]) : '0;
            // The slope compares pilots with the previous symbol, like the CPE, so
            // it reads 0 where that symbol was not the previous count, used another
            // offset, or a restart or a flush came between
            result.slope <= result_ok ? slope_word : '0;
            result.drift <= result_ok ? drift_word : '0;
            result.slope_valid <= result_ok;
            result.jumped <= jumped_q;
            result.int_valid <= int_found && fresh;
            result.int_offset <= applied_offset;
            result.int_metric <= best_metric;
            result.sp_valid <= 1'b1;
            result.sp_phase <= sp_phase;
            result.cp_metric  <= (total_magnitude >> 6) > (VEC_W + 1)'({METRIC_W{1'b1}})
                               ? {METRIC_W{1'b1}} : METRIC_W'(total_magnitude >> 6);
            state <= ST_IDLE;
          end
        end

        default: state <= ST_IDLE;
      endcase

      // Flush
      // A window in hand keeps running, so its cells and TPS cells leave
      // whole, but its result reads as unpaired and nothing it leaves behind
      // is paired with later.
      if (flush) begin
        cp_valid     <= 1'b0;
        search_valid <= 1'b0;
        tps_valid    <= 1'b0;
        fresh        <= 1'b0;
        drift_acc    <= '0;
        fence_valid  <= 1'b1;
        fence_count  <= frame_count;
      end
    end
  end


  // ---------------------------------------------------------------------------
  // Output cells
  // ---------------------------------------------------------------------------
  // Every cell in the FIFO belongs to the held symbol, because the symbol is
  // released only once the FIFO is empty. So the tag is added at the output
  // instead of being stored with each cell.
  cell_t cell_in;
  cell_t cell_head;
  logic  out_pop;
  logic  out_empty;
  logic  out_full;

  always_comb begin
    cell_in             = '0;
    cell_in.hdr.carrier = post_hdr.carrier;
    cell_in.hdr.ref_bit = post_hdr.map.ref_bit;
    cell_in.hdr.grid    = |post_hdr.map.sp;
    cell_in.hdr.first   = post_hdr.first;
    cell_in.hdr.last    = post_hdr.last;
    if (post_hdr.map.sp[tag.sp_phase]) begin
      cell_in.hdr.kind = CELL_SP;
    end else if (post_hdr.map.cp) begin
      cell_in.hdr.kind = CELL_CP;
    end else if (post_hdr.map.tps) begin
      cell_in.hdr.kind = CELL_TPS;
    end else begin
      cell_in.hdr.kind = CELL_DATA;
    end
    cell_in.y = rot_y;
  end

  scv_fifo #(
      .data_t(cell_t),
      .DEPTH (OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (cell_push),
      .push_data(cell_in),
      .pop      (out_pop),
      .head     (cell_head),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count)
  );

  always_comb begin
    out_cell                         = cell_head;
    out_cell.hdr.tag                 = tag;
    out_cell.hdr.tag.int_offset      = applied_offset;
    out_cell.hdr.tag.flags.transient = tag.flags.transient || jumped_q;
  end

  assign out_valid = !out_empty;
  assign out_pop = out_valid && out_ready;

  assign busy_modes = (state == ST_IDLE) ? 2'b00 : ((tag.cfg.mode == MODE_8K) ? 2'b10 : 2'b01);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (out_valid && !out_ready) |=> (out_valid && $stable(
      out_cell
  )));

  a_tag_held :
  assert property (@(posedge clk) disable iff (!rst_n) !out_empty |=> $stable(
      tag
  ) && $stable(
      applied_offset
  ));

  a_out_credit :
  assert property (@(posedge clk) disable iff (!rst_n) cell_push |-> !out_full);

  a_release_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sym_release |-> (out_count == '0));

  // The estimators report the end of a pass only while it is awaited
  a_pilot_done_awaited :
  assert property (@(posedge clk) disable iff (!rst_n) pilot_done |-> state == ST_PILOT);

  a_drain_done_awaited :
  assert property (@(posedge clk) disable iff (!rst_n) drain_done |-> state == ST_DRAIN);

  // The noise magnitudes have passed the whole log pipeline when the weights
  // are taken
  a_weights_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == ST_WEIGH && weigh_step == WEIGH_AT)
    |-> coherent == $past(
      coherent, 6
  ) && power_magnitude == $past(
      power_magnitude, 6
  ));

  // The strongest branch always keeps its full weight
  a_strongest_unweighted :
  assert property (@(posedge clk) disable iff (!rst_n)
    (weight_shift[0] == '0) || (weight_shift[NUM_BRANCHES-1] == '0));

  // The centroid is known before the angles are final, and the correction
  // settles in the slope pipeline long before the result leaves
  a_centroid_ready :
  assert property (@(posedge clk) disable iff (!rst_n) phase_judge |-> centroid_ready);

  a_scale_settled :
  assert property (@(posedge clk) disable iff (!rst_n) result_issue |-> $past(scale_ready, 4));

  a_correction_settled :
  assert property (@(posedge clk) disable iff (!rst_n) phase_judge |=> !result_issue [* 12]);

  a_flush_unpairs :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush |=> !cp_valid && !search_valid && !tps_valid && !fresh);

  a_stale_unpaired :
  assert property (@(posedge clk) disable iff (!rst_n) result.valid && !$past(
      fresh
  ) |-> !result.slope_valid && !result.int_valid);

  a_busy_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) (state != ST_IDLE) |-> (busy_modes != '0));
`endif

endmodule
