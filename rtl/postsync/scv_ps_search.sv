// Integer-offset correlation. Each continual pilot of the current symbol is
// multiplied by the conjugate sign of the same bin in the previous searched
// symbol, products are summed per sub-band and the sub-band magnitudes are
// added, so a sampling-clock phase slope across the band cannot cancel the
// peak. The previous symbol is kept as two sign bits per branch and bin.
module scv_ps_search
  import scv_pkg::*;
#(
    parameter int unsigned Y_W = CELL_W,
    parameter int unsigned SHIFT_W = INT_OFS_W
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    clear,
    input  logic                                    in_valid,
    input  logic                                    in_dummy,
    input  logic                                    in_band_start,
    input  logic                                    in_shift_end,
    input  logic                                    in_search_end,
    input  logic signed [     SHIFT_W-1:0]          in_shift,
    input  logic        [   CARRIER_W-1:0]          in_bin,
    input  logic                                    write_half,
    input  logic signed [NUM_BRANCHES-1:0][Y_W-1:0] in_re,
    input  logic signed [NUM_BRANCHES-1:0][Y_W-1:0] in_im,
    output logic                                    done,
    output logic signed [     SHIFT_W-1:0]          best_shift,
    output logic        [    METRIC_W-1:0]          best_metric,
    output logic                                    peak_clear
);

  localparam int unsigned MAP_DEPTH = 2 * MAX_FFT_SIZE;
  localparam int unsigned MAP_W = 2 * NUM_BRANCHES;
  localparam int unsigned Q_W = Y_W + 1 + BRANCH_W;
  localparam int unsigned ACC_W = Q_W + 9;
  localparam int unsigned MAG_W = ACC_W + 1;
  localparam int unsigned SUM_W = MAG_W + 3;
  localparam int unsigned TOTAL_W = SUM_W + 9;

  typedef struct packed {
    logic                                    dummy;
    logic                                    band_start;
    logic                                    shift_end;
    logic                                    search_end;
    logic signed [SHIFT_W-1:0]               shift;
    logic signed [NUM_BRANCHES-1:0][Y_W-1:0] re;
    logic signed [NUM_BRANCHES-1:0][Y_W-1:0] im;
  } item_t;

  // Sign map, read at issue, written one cycle later
  item_t                         item_s0;
  item_t                         item_s1;
  logic  [                  1:0] valid_s;
  logic  [        CARRIER_W-1:0] bin_s0;
  logic  [            MAP_W-1:0] signs_new;
  logic  [            MAP_W-1:0] signs_prev;
  logic                          map_en;
  logic                          map_we;
  logic  [$clog2(MAP_DEPTH)-1:0] map_addr;

  always_comb begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      signs_new[2*b]   = item_s0.re[b][Y_W-1];
      signs_new[2*b+1] = item_s0.im[b][Y_W-1];
    end
  end

  assign map_en   = (in_valid && !in_dummy) || (valid_s[0] && !item_s0.dummy);
  assign map_we   = !(in_valid && !in_dummy);
  assign map_addr = map_we ? {write_half, bin_s0} : {!write_half, in_bin};

  scv_ram_sp #(
      .DEPTH(MAP_DEPTH),
      .WIDTH(MAP_W)
  ) u_sign_map (
      .clk  (clk),
      .en   (map_en),
      .we   (map_we),
      .addr (map_addr),
      .wdata(signs_new),
      .rdata(signs_prev)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= '0;
    end else begin
      valid_s <= {valid_s[0], in_valid && !clear};
    end
  end

  always_ff @(posedge clk) begin
    item_s0 <= '{
        dummy: in_dummy,
        band_start: in_band_start,
        shift_end: in_shift_end,
        search_end: in_search_end,
        shift: in_shift,
        re: in_re,
        im: in_im
    };
    bin_s0 <= in_bin;
    item_s1 <= item_s0;
  end

  // Product with the conjugate previous sign, summed over branches
  logic signed [    Q_W-1:0] q_re;
  logic signed [    Q_W-1:0] q_im;
  logic                      q_valid;
  logic                      q_band_start;
  logic                      q_shift_end;
  logic                      q_search_end;
  logic signed [SHIFT_W-1:0] q_shift;

  always_ff @(posedge clk) begin
    logic signed [Q_W-1:0] sum_re;
    logic signed [Q_W-1:0] sum_im;
    sum_re = '0;
    sum_im = '0;
    if (!item_s1.dummy) begin
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        // (re + j im)(sr - j si) with sr, si = +-1
        sum_re = sum_re +
            (signs_prev[2*b] ? -Q_W'($signed(item_s1.re[b])) : Q_W'($signed(item_s1.re[b]))) +
            (signs_prev[2*b+1] ? -Q_W'($signed(item_s1.im[b])) : Q_W'($signed(item_s1.im[b])));
        sum_im = sum_im +
            (signs_prev[2*b] ? -Q_W'($signed(item_s1.im[b])) : Q_W'($signed(item_s1.im[b]))) -
            (signs_prev[2*b+1] ? -Q_W'($signed(item_s1.re[b])) : Q_W'($signed(item_s1.re[b])));
      end
    end
    q_re         <= sum_re;
    q_im         <= sum_im;
    q_band_start <= item_s1.band_start;
    q_shift_end  <= item_s1.shift_end;
    q_search_end <= item_s1.search_end;
    q_shift      <= item_s1.shift;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_valid <= 1'b0;
    end else begin
      q_valid <= valid_s[1] && !clear;
    end
  end

  // Sub-band sums, closed when the next band starts
  logic signed [  ACC_W-1:0] acc_re;
  logic signed [  ACC_W-1:0] acc_im;
  logic signed [  ACC_W-1:0] closed_re;
  logic signed [  ACC_W-1:0] closed_im;
  logic                      closed_valid;
  logic                      closed_shift_end;
  logic                      closed_search_end;
  logic signed [SHIFT_W-1:0] closed_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_re       <= '0;
      acc_im       <= '0;
      closed_valid <= 1'b0;
    end else if (clear) begin
      acc_re       <= '0;
      acc_im       <= '0;
      closed_valid <= 1'b0;
    end else begin
      closed_valid <= q_valid && q_band_start;
      if (q_valid) begin
        if (q_band_start) begin
          acc_re <= ACC_W'(q_re);
          acc_im <= ACC_W'(q_im);
        end else begin
          acc_re <= acc_re + ACC_W'(q_re);
          acc_im <= acc_im + ACC_W'(q_im);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    closed_re         <= acc_re;
    closed_im         <= acc_im;
    closed_shift_end  <= q_shift_end;
    closed_search_end <= q_search_end;
    closed_shift      <= q_shift;
  end

  // Magnitude estimate max + min/2
  logic        [  ACC_W-1:0] abs_re;
  logic        [  ACC_W-1:0] abs_im;
  logic        [  MAG_W-1:0] mag;
  logic        [        1:0] mag_valid;
  logic        [        1:0] mag_shift_end;
  logic        [        1:0] mag_search_end;
  logic signed [SHIFT_W-1:0] abs_shift;
  logic signed [SHIFT_W-1:0] mag_shift;

  always_ff @(posedge clk) begin
    abs_re    <= closed_re[ACC_W-1] ? ACC_W'(-closed_re) : ACC_W'(closed_re);
    abs_im    <= closed_im[ACC_W-1] ? ACC_W'(-closed_im) : ACC_W'(closed_im);
    abs_shift <= closed_shift;
    if (abs_re > abs_im) begin
      mag <= MAG_W'(abs_re) + MAG_W'(abs_im >> 1);
    end else begin
      mag <= MAG_W'(abs_im) + MAG_W'(abs_re >> 1);
    end
    mag_shift <= abs_shift;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_valid      <= '0;
      mag_shift_end  <= '0;
      mag_search_end <= '0;
    end else begin
      mag_valid      <= {mag_valid[0], closed_valid && !clear};
      mag_shift_end  <= {mag_shift_end[0], closed_shift_end};
      mag_search_end <= {mag_search_end[0], closed_search_end};
    end
  end

  // Metric per shift and the running best
  logic        [  SUM_W-1:0] metric;
  logic        [  SUM_W-1:0] shift_metric;
  logic                      shift_valid;
  logic                      shift_search_end;
  logic signed [SHIFT_W-1:0] shift_value;
  logic                      have_best;
  logic        [  SUM_W-1:0] best_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      metric           <= '0;
      shift_valid      <= 1'b0;
      shift_search_end <= 1'b0;
      shift_metric     <= '0;
      shift_value      <= '0;
    end else if (clear) begin
      metric           <= '0;
      shift_valid      <= 1'b0;
      shift_search_end <= 1'b0;
    end else begin
      shift_valid      <= 1'b0;
      shift_search_end <= 1'b0;
      if (mag_valid[1]) begin
        if (mag_shift_end[1]) begin
          shift_metric     <= metric + SUM_W'(mag);
          shift_value      <= mag_shift;
          shift_valid      <= 1'b1;
          shift_search_end <= mag_search_end[1];
          metric           <= '0;
        end else begin
          metric <= metric + SUM_W'(mag);
        end
      end
    end
  end

  // A peak counts only at three times the mean over all shifts (the sum over
  // 257 or 259 shifts is taken as 256 means). Noise alone reaches about twice
  // the mean, so an offset just outside the window is not taken for one inside.
  logic               last_seen;
  logic               floor_ready;
  logic [TOTAL_W-1:0] total_sum;
  logic [TOTAL_W-1:0] floor_x3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_best   <= 1'b0;
      best_sum    <= '0;
      best_shift  <= '0;
      total_sum   <= '0;
      last_seen   <= 1'b0;
      floor_ready <= 1'b0;
      floor_x3    <= '0;
      peak_clear  <= 1'b0;
      done        <= 1'b0;
    end else if (clear) begin
      have_best   <= 1'b0;
      best_sum    <= '0;
      total_sum   <= '0;
      last_seen   <= 1'b0;
      floor_ready <= 1'b0;
      peak_clear  <= 1'b0;
      done        <= 1'b0;
    end else begin
      last_seen   <= shift_valid && shift_search_end;
      floor_ready <= last_seen;
      done        <= floor_ready;
      if (shift_valid) begin
        total_sum <= total_sum + TOTAL_W'(shift_metric);
      end
      if (shift_valid && (!have_best || (shift_metric > best_sum))) begin
        have_best  <= 1'b1;
        best_sum   <= shift_metric;
        best_shift <= shift_value;
      end
      if (last_seen) begin
        floor_x3 <= total_sum + (total_sum << 1);
      end
      if (floor_ready) begin
        peak_clear <= (TOTAL_W'(best_sum) << 8) >= floor_x3;
      end
    end
  end

  assign best_metric = (best_sum > SUM_W'({METRIC_W{1'b1}})) ? {METRIC_W{1'b1}} : METRIC_W'(best_sum);

`ifndef SYNTHESIS
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid);

  a_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> $past(last_seen, 2));
`endif

endmodule
