// Channel impulse response and window placement. The temporally interpolated
// grid of one branch is written to the FFT aux buffer, transformed back, and
// its power is averaged into a power-delay profile. A scan of the profile
// gives the first path, the delay spread and the window target. Delays are
// read from an interval that starts N/12 before the first path, which
// presync's plateau edge marks, and reaches N/4 after it, so every echo up to
// N/4 late, which covers the guard at every guard length, is taken as a
// post-echo.
module scv_ch_cir
  import scv_pkg::*;
#(
    parameter type aux_req_t = scv_aux_req_t,
    parameter type aux_rsp_t = scv_aux_rsp_t,
    localparam int unsigned PDP_DEPTH = MAX_FFT_SIZE / 2,
    localparam int unsigned BIN_W = $clog2(PDP_DEPTH) + 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [2:0][SPREAD_W-1:0] spread_thr,
    input logic                     abort,

    input logic                          capture_start,
    input scv_mode_e                     capture_mode,
    input scv_guard_e                    capture_guard,
    input logic          [    BIN_W-1:0] capture_count,
    input logic signed   [WIN_OFS_W-1:0] capture_offset,
    input logic          [    RSI_W-1:0] capture_index,
    input logic          [    RSI_W-1:0] capture_edge,
    input logic                          grid_valid,
    input scv_chan_val_t                 grid_h,

    output logic                       cir_start_valid,
    input  logic                       cir_start_ready,
    output scv_cir_start_t             cir_start,
    output logic                       aux_req_valid,
    input  logic                       aux_req_ready,
    output aux_req_t                   aux_req,
    input  logic                       aux_rsp_valid,
    input  aux_rsp_t                   aux_rsp,
    input  logic                       cir_done,
    input  logic           [EXP_W-1:0] cir_exponent,

    output scv_chest_result_t                 result,
    output logic              [          1:0] auto_set,
    output logic signed       [WIN_OFS_W-1:0] centre
);

  localparam int unsigned PDP_W = 16;
  localparam int unsigned GRID_FIFO = 16;
  // A path counts from 1/32 of the strongest (-15 dB), so a -10 dB pre-echo
  // is kept even when it falls between two bins of the grid transform
  localparam int unsigned THRESHOLD_SHIFT = 5;
  // 2/3 in Q16: one grid bin of the CIR is N/(3M) = 2/3 sample
  localparam logic [16:0] TWO_THIRDS = 17'd43691;

  typedef enum logic [2:0] {
    CIR_IDLE,
    CIR_CAPTURE,
    CIR_ZERO,
    CIR_START,
    CIR_WAIT,
    CIR_READ,
    CIR_SCAN,
    CIR_RESULT
  } cir_state_e;

  cir_state_e                              state;
  logic          [                    3:0] log2_size;
  logic          [              BIN_W-1:0] size;
  logic          [              BIN_W-1:0] grid_count;
  logic          [              BIN_W-1:0] window_bins;
  logic          [              BIN_W-1:0] index;
  logic          [              BIN_W-1:0] issued;
  logic          [              BIN_W-1:0] returned;
  scv_mode_e                               pdp_mode;
  logic                                    pdp_fresh;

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

  // The datapath never waits for the aux port: a capture that falls behind
  // is dropped and the next output symbol is tried instead
  assign capture_lost = capturing && grid_valid && (32'(grid_fill) == GRID_FIFO);

  // Aux requests: writes while capturing and zero-filling, reads after the transform
  logic           req_valid_q;
  aux_req_t       req_q;
  logic     [1:0] req_gap;
  logic           read_turn;

  assign aux_req_valid = req_valid_q;
  assign aux_req       = req_q;
  assign grid_pop      = (state == CIR_CAPTURE) && !grid_empty && !req_valid_q;

  // The interval covers delays from -M/4 to +3M/4 bins (-N/12 to +N/4
  // samples), and PDP index i is delay i - pre_bins. At guard 1/4 the part
  // after the window start is exactly the guard. At shorter guards we keep the
  // extra span after the start too, so an echo longer than the guard reads as
  // a late path and not as a pre-echo 600 samples early. The interval follows
  // the symbol's own window offset, so it moves with the window and a path
  // that drifts far from the acquisition frame stays inside it. Results are
  // then shifted back into that frame.
  logic [BIN_W-1:0] interval_start;
  logic [BIN_W-1:0] pre_bins;
  logic signed [WIN_OFS_W-1:0] cir_offset;
  logic signed [WIN_OFS_W-1:0] pdp_offset;
  logic [BIN_W-1:0] offset_bins;
  assign pre_bins       = size >> 2;
  assign interval_start = offset_bins - pre_bins;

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
        req_gap     <= req_q.write ? 2'd0 : 2'd3;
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
      end else if (state == CIR_READ && !req_valid_q && (req_gap == '0) && (issued != size)) begin
        req_valid_q <= 1'b1;
        req_q       <= '0;
        req_q.write <= 1'b0;
        req_q.addr  <= CARRIER_W'((interval_start + issued) & (size - 1'b1));
      end
    end
  end

  // Anchor of the interval in the reference frame. The plateau edge marks
  // the first path, but for a symbol some periods later than this one, so we
  // bring it into this symbol's period by steps of one period while the grid
  // is captured. An edge that does not come into range leaves the anchor on
  // the window start. The anchor moves only by more than N/64, so the average
  // survives the jitter of the edge.
  localparam int unsigned PERIOD_W = MAX_FFT_LOG2 + 2;

  logic signed [    RSI_W-1:0] edge_delta;
  logic        [ PERIOD_W-1:0] period;
  logic                        edge_high;
  logic                        edge_low;
  logic                        edge_ok;
  logic                        reduce_turn;
  logic signed [WIN_OFS_W-1:0] offset_q;
  logic signed [WIN_OFS_W-1:0] anchor_q;
  logic signed [WIN_OFS_W-1:0] anchor_diff_q;
  logic                        anchor_moved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edge_delta    <= '0;
      period        <= '0;
      edge_high     <= 1'b0;
      edge_low      <= 1'b0;
      edge_ok       <= 1'b0;
      reduce_turn   <= 1'b0;
      offset_q      <= '0;
      anchor_q      <= '0;
      anchor_diff_q <= '0;
    end else if (state == CIR_IDLE) begin
      edge_delta <= capture_edge - capture_index;
      period <= PERIOD_W'((1 << fft_log2(capture_mode)) + guard_len(capture_mode, capture_guard));
      offset_q <= capture_offset;
      edge_ok <= 1'b0;
      reduce_turn <= 1'b0;
    end else if (state == CIR_CAPTURE) begin
      reduce_turn <= !reduce_turn;
      if (!reduce_turn) begin
        edge_high <= (edge_delta >= signed'(RSI_W'(period >> 1)));
        edge_low  <= (edge_delta < -signed'(RSI_W'(period >> 1)));
      end else begin
        edge_ok <= !edge_high && !edge_low;
        if (edge_high) begin
          edge_delta <= edge_delta - signed'(RSI_W'(period));
        end else if (edge_low) begin
          edge_delta <= edge_delta + signed'(RSI_W'(period));
        end
      end
      anchor_q      <= edge_ok ? WIN_OFS_W'(edge_delta) + offset_q : offset_q;
      anchor_diff_q <= anchor_q - pdp_offset;
    end
  end

  assign anchor_moved = pdp_fresh || (anchor_diff_q > signed'(WIN_OFS_W'(size >> 5)))
                      || (anchor_diff_q < -signed'(WIN_OFS_W'(size >> 5)));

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

  // Profile and scan
  logic             write_done;
  logic [PDP_W-1:0] write_value;
  logic [PDP_W-1:0] pdp_max;
  logic             scan_read;
  logic             scan_lag_read;
  logic [BIN_W-1:0] scan_index;
  logic             scan_idle;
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
      .scan_clear   (state == CIR_READ),
      .scan_read    (scan_read),
      .scan_lag_read(scan_lag_read),
      .scan_index   (scan_index),
      .window_bins  (window_bins),
      .threshold    (pdp_max >> THRESHOLD_SHIFT),
      .scan_idle    (scan_idle),
      .found        (found),
      .first_bin    (first_bin),
      .last_bin     (last_bin),
      .best_end     (best_end)
  );

  // Bins of the interval to samples relative to the reference origin
  function automatic logic signed [WIN_OFS_W-1:0] to_samples(logic signed [BIN_W:0] count);
    logic signed [BIN_W+17:0] product;
    product = (BIN_W + 18)'(count) * $signed({1'b0, TWO_THIRDS});
    return WIN_OFS_W'(product >>> 16);
  endfunction

  logic        [         1:0] result_step;
  logic signed [     BIN_W:0] target_bins;
  logic        [   BIN_W-1:0] spread_bins;
  logic        [SPREAD_W-1:0] spread_samples;
  logic        [SPREAD_W+1:0] spread_scaled;

  // The thresholds count samples of the 8K mode, so a 2K spread counts four
  // times before the compare and one register set serves both modes
  assign spread_scaled = (pdp_mode == MODE_8K) ? (SPREAD_W + 2)'(spread_samples)
                                               : (SPREAD_W + 2)'(spread_samples) << 2;
  logic signed [BIN_W:0] centre_bins;

  // Sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= CIR_IDLE;
      log2_size       <= '0;
      size            <= '0;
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
      pdp_offset      <= '0;
      pdp_exp         <= '0;
      align_left      <= 1'b0;
      align_amount    <= '0;
      cir_offset      <= '0;
      offset_bins     <= '0;
      pdp_max         <= '0;
      scan_read       <= 1'b0;
      scan_lag_read   <= 1'b0;
      scan_index      <= '0;
      scan_done       <= 1'b0;
      result_step     <= '0;
      target_bins     <= '0;
      spread_bins     <= '0;
      spread_samples  <= '0;
      result          <= '0;
      auto_set        <= 2'd3;
      centre_bins     <= '0;
      centre          <= '0;
    end else if (abort) begin
      centre          <= '0;
      state           <= CIR_IDLE;
      cir_start_valid <= 1'b0;
      scan_read       <= 1'b0;
      scan_lag_read   <= 1'b0;
      result.valid    <= 1'b0;
    end else begin
      result.valid  <= 1'b0;
      scan_read     <= 1'b0;
      scan_lag_read <= 1'b0;
      read_turn     <= !read_turn;

      unique case (state)
        CIR_IDLE: begin
          if (capture_start) begin
            log2_size <= 4'(fft_log2(capture_mode) - 1);
            size <= BIN_W'(1 << (fft_log2(capture_mode) - 1));
            window_bins <= BIN_W'(guard_len(
                capture_mode, capture_guard
            )) + BIN_W'(guard_len(
                capture_mode, capture_guard
            ) / 2);
            grid_count <= capture_count;
            pdp_fresh <= pdp_fresh || (pdp_mode != capture_mode);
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
              // A new anchor restarts the average, because every bin moves
              if (anchor_moved) begin
                pdp_fresh   <= 1'b1;
                pdp_offset  <= anchor_q;
                cir_offset  <= anchor_q;
                offset_bins <= BIN_W'(anchor_q + (anchor_q >>> 1));
              end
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
            pdp_max  <= '0;
            state    <= CIR_READ;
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
              pdp_fresh  <= 1'b0;
              scan_index <= '0;
              scan_done  <= 1'b0;
              // Restart the read pairing so the scan begins with bin 0
              read_turn  <= 1'b0;
              state      <= CIR_SCAN;
            end
          end
        end

        CIR_SCAN: begin
          // Two reads per bin: the bin entering the window, then the one leaving it
          if (!scan_done) begin
            if (!read_turn) begin
              scan_read <= 1'b1;
            end else begin
              scan_lag_read <= (scan_index > window_bins);
              if (scan_index + 1'b1 == size) begin
                scan_done <= 1'b1;
              end else begin
                scan_index <= scan_index + 1'b1;
              end
            end
          end else if (scan_idle && !scan_read && !scan_lag_read) begin
            result_step <= '0;
            state       <= CIR_RESULT;
          end
        end

        CIR_RESULT: begin
          result_step <= result_step + 1'b1;
          if (result_step == 2'd0) begin
            spread_bins <= found ? (last_bin - first_bin) : '0;
            centre_bins <= (BIN_W + 1)'(first_bin) - (BIN_W + 1)'(pre_bins)
                         + (BIN_W + 1)'((last_bin - first_bin) >> 1);
            if (found && (last_bin - first_bin) <= window_bins) begin
              target_bins <= (BIN_W + 1)'(first_bin) - (BIN_W + 1)'(pre_bins)
                           - (BIN_W + 1)'((window_bins - (last_bin - first_bin)) >> 1);
            end else begin
              target_bins <= (BIN_W + 1)'(best_end) - (BIN_W + 1)'(window_bins)
                           - (BIN_W + 1)'(pre_bins);
            end
          end else if (result_step == 2'd1) begin
            if (to_samples((BIN_W + 1)'(spread_bins)) > WIN_OFS_W'({SPREAD_W{1'b1}})) begin
              spread_samples <= {SPREAD_W{1'b1}};
            end else begin
              spread_samples <= SPREAD_W'(to_samples((BIN_W + 1)'(spread_bins)));
            end
          end else if (result_step == 2'd2) begin
            result.valid  <= 1'b1;
            result.target <= to_samples(target_bins) + cir_offset;
            if (found) begin
              centre <= to_samples(centre_bins) + cir_offset;
            end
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

  a_grid_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (grid_valid && capturing && grid_full) |=> !capturing);

  a_fill_count :
  assert property (@(posedge clk) disable iff (!rst_n) grid_full == (32'(grid_fill) == GRID_FIFO));

  a_grid_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    (state == CIR_CAPTURE) |-> (grid_count <= size));
`endif

endmodule
