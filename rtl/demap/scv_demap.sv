// Soft demapper with CSI weighting and per-symbol MER
//
// Each coordinate is scaled to the unnormalized grid (spacing 2) of the
// symbol's constellation and alpha, where the bit metrics are formed, weighted
// by CSI/64 and rounded to 3- or 4-bit soft values. Only data cells leave,
// numbered in carrier order, and the cell that chest marks as the symbol's
// last data cell closes the symbol and its MER.
module scv_demap
  import scv_pkg::*;
#(
    parameter type eqcell_t   = scv_eqcell_t,
    parameter type softcell_t = scv_softcell_t
) (
    input  logic                  clk,
    // The reset also disables the concurrent assertions, which Verilator sees
    // as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  in_valid,
    output logic                  in_ready,
    input  eqcell_t               in_cell,
    output logic                  out_valid,
    input  logic                  out_ready,
    output softcell_t             out_cell,
    output scv_mer_result_t       mer,
    output logic            [1:0] busy_modes
);

  localparam int unsigned SCALE_W = 16;
  localparam int unsigned SCALE_FRAC = 12;
  localparam int unsigned U_FRAC = 10;
  localparam int unsigned PROD_W = EQ_W + SCALE_W + 1;
  localparam int unsigned U_SHIFT = EQ_FRAC + SCALE_FRAC - U_FRAC;
  localparam int unsigned U_W = 18;
  localparam int unsigned BIT_METRIC_W = U_W + 2;
  localparam int unsigned WEIGHT_W = BIT_METRIC_W + CSI_W + 1;
  localparam int unsigned SQUARE_W = 2 * (U_W + 1);
  localparam int unsigned ERROR_FRAC = 16;
  localparam int unsigned CELL_ERROR_W = SQUARE_W + 1 - (2 * U_FRAC - ERROR_FRAC);
  localparam int unsigned SIGNAL_W = 24;
  localparam int unsigned ERROR_W = 42;
  localparam int unsigned LATENCY = 11;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OCC_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned INDEX_W = CARRIER_W;
  localparam logic signed [U_W:0] ONE = (U_W + 1)'(1 << U_FRAC);

  // Scale to the unnormalized grid, sqrt of the mean power in Q4.12
  function automatic logic [SCALE_W-1:0] grid_scale(input scv_const_e constel,
                                                    input scv_alpha_e alpha);
    case (constel)
      CONST_QPSK: return 16'd5793;
      CONST_QAM16: begin
        case (alpha)
          ALPHA_2: return 16'd18318;
          ALPHA_4: return 16'd29537;
          default: return 16'd12953;
        endcase
      end
      default: begin
        case (alpha)
          ALPHA_2: return 16'd31727;
          ALPHA_4: return 16'd42567;
          default: return 16'd26545;
        endcase
      end
    endcase
  endfunction

  typedef struct packed {
    scv_const_e constel;
    logic [2:0] alpha;
    logic [3:0] inner;
    logic [3:0] middle;
    logic       soft4;
  } cell_cfg_t;

  // Admission against output credits
  logic             in_fire;
  logic             out_fire;
  logic             consumed;
  logic [OCC_W-1:0] occupancy;

  logic             running;

  assign in_ready = running && (occupancy < OCC_W'(OUT_DEPTH));
  assign in_fire  = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running   <= 1'b0;
      occupancy <= '0;
    end else begin
      running   <= 1'b1;
      occupancy <= occupancy + OCC_W'(in_fire) - OCC_W'(out_fire) - OCC_W'(consumed);
    end
  end

  // Header, configuration and valid pipeline
  scv_cell_hdr_t             hdr_q   [1:LATENCY];
  cell_cfg_t                 cfg_q   [1:LATENCY];
  logic          [LATENCY:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-1:1], in_fire};
    end
  end

  always_ff @(posedge clk) begin
    hdr_q[1] <= in_cell.hdr;
    cfg_q[1].constel <= in_cell.hdr.tag.cfg.constel;
    cfg_q[1].alpha <= alpha_value(in_cell.hdr.tag.cfg.constel, in_cell.hdr.tag.cfg.alpha);
    cfg_q[1].inner <= 4'(alpha_value(
        in_cell.hdr.tag.cfg.constel, in_cell.hdr.tag.cfg.alpha
    )) + 4'd1;
    cfg_q[1].middle <= 4'(alpha_value(
        in_cell.hdr.tag.cfg.constel, in_cell.hdr.tag.cfg.alpha
    )) + 4'd3;
    cfg_q[1].soft4 <= in_cell.hdr.tag.cfg.soft4;
    for (int s = 2; s <= int'(LATENCY); s++) begin
      hdr_q[s] <= hdr_q[s-1];
      cfg_q[s] <= cfg_q[s-1];
    end
  end

  // Input register
  logic signed [   EQ_W-1:0] x_re_1;
  logic signed [   EQ_W-1:0] x_im_1;
  logic        [  CSI_W-1:0] csi_q   [1:8];
  logic        [SCALE_W-1:0] scale_1;

  always_ff @(posedge clk) begin
    x_re_1   <= in_cell.x.re;
    x_im_1   <= in_cell.x.im;
    csi_q[1] <= in_cell.csi;
    scale_1  <= grid_scale(in_cell.hdr.tag.cfg.constel, in_cell.hdr.tag.cfg.alpha);
    for (int s = 2; s <= 8; s++) begin
      csi_q[s] <= csi_q[s-1];
    end
  end

  // Scale to grid units
  logic signed [PROD_W-1:0] prod_re_2;
  logic signed [PROD_W-1:0] prod_im_2;

  always_ff @(posedge clk) begin
    prod_re_2 <= PROD_W'(x_re_1) * PROD_W'($signed({1'b0, scale_1}));
    prod_im_2 <= PROD_W'(x_im_1) * PROD_W'($signed({1'b0, scale_1}));
  end

  // Round to Q10
  logic signed [U_W-1:0] u_re_3;
  logic signed [U_W-1:0] u_im_3;
  // The grid coordinate never needs more than U_W bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [PROD_W-1:0] round_re;
  logic signed [PROD_W-1:0] round_im;
  /* verilator lint_on UNUSEDSIGNAL */

  assign round_re = (prod_re_2 + (PROD_W'(1) <<< (U_SHIFT - 1))) >>> U_SHIFT;
  assign round_im = (prod_im_2 + (PROD_W'(1) <<< (U_SHIFT - 1))) >>> U_SHIFT;

  always_ff @(posedge clk) begin
    u_re_3 <= U_W'(round_re);
    u_im_3 <= U_W'(round_im);
  end

  // Magnitudes
  logic signed [U_W:0] sign_re_4;
  logic signed [U_W:0] sign_im_4;
  logic signed [U_W:0] abs_re_4;
  logic signed [U_W:0] abs_im_4;

  always_ff @(posedge clk) begin
    sign_re_4 <= (U_W + 1)'(u_re_3);
    sign_im_4 <= (U_W + 1)'(u_im_3);
    abs_re_4  <= (u_re_3 < 0) ? -(U_W + 1)'(u_re_3) : (U_W + 1)'(u_re_3);
    abs_im_4  <= (u_im_3 < 0) ? -(U_W + 1)'(u_im_3) : (U_W + 1)'(u_im_3);
  end

  // Distances from the decision thresholds
  logic signed [U_W:0] inner_re_5;
  logic signed [U_W:0] inner_im_5;
  logic signed [U_W:0] middle_re_5;
  logic signed [U_W:0] middle_im_5;
  logic signed [U_W:0] base_re_5;
  logic signed [U_W:0] base_im_5;
  logic signed [U_W:0] sign_re_5;
  logic signed [U_W:0] sign_im_5;
  logic signed [U_W:0] abs_re_5;
  logic signed [U_W:0] abs_im_5;
  logic signed [U_W:0] alpha_4;
  logic signed [U_W:0] inner_4;
  logic signed [U_W:0] middle_4;

  assign alpha_4  = (U_W + 1)'(cfg_q[4].alpha) <<< U_FRAC;
  assign inner_4  = (U_W + 1)'(cfg_q[4].inner) <<< U_FRAC;
  assign middle_4 = (U_W + 1)'(cfg_q[4].middle) <<< U_FRAC;

  always_ff @(posedge clk) begin
    inner_re_5  <= abs_re_4 - inner_4;
    inner_im_5  <= abs_im_4 - inner_4;
    middle_re_5 <= abs_re_4 - middle_4;
    middle_im_5 <= abs_im_4 - middle_4;
    base_re_5   <= abs_re_4 - alpha_4;
    base_im_5   <= abs_im_4 - alpha_4;
    sign_re_5   <= sign_re_4;
    sign_im_5   <= sign_im_4;
    abs_re_5    <= abs_re_4;
    abs_im_5    <= abs_im_4;
  end

  // First magnitude metric and nearest ring index
  function automatic logic [1:0] ring(input logic signed [U_W:0] base, input scv_const_e constel);
    logic signed [U_W:0] step;
    logic [1:0] top;
    step = (base + ONE) >>> (U_FRAC + 1);
    top  = (constel == CONST_QAM64) ? 2'd3 : (constel == CONST_QAM16) ? 2'd1 : 2'd0;
    if (base < 0) begin
      return 2'd0;
    end else if (step > (U_W + 1)'(top)) begin
      return top;
    end else begin
      return 2'(step);
    end
  endfunction

  logic signed [U_W:0] high_re_6;
  logic signed [U_W:0] high_im_6;
  logic signed [U_W:0] middle_abs_re_6;
  logic signed [U_W:0] middle_abs_im_6;
  logic        [  1:0] ring_re_6;
  logic        [  1:0] ring_im_6;
  logic signed [U_W:0] sign_re_6;
  logic signed [U_W:0] sign_im_6;
  logic signed [U_W:0] abs_re_6;
  logic signed [U_W:0] abs_im_6;

  always_ff @(posedge clk) begin
    high_re_6       <= (cfg_q[5].constel == CONST_QAM64) ? middle_re_5 : inner_re_5;
    high_im_6       <= (cfg_q[5].constel == CONST_QAM64) ? middle_im_5 : inner_im_5;
    middle_abs_re_6 <= (middle_re_5 < 0) ? -middle_re_5 : middle_re_5;
    middle_abs_im_6 <= (middle_im_5 < 0) ? -middle_im_5 : middle_im_5;
    ring_re_6       <= ring(base_re_5, cfg_q[5].constel);
    ring_im_6       <= ring(base_im_5, cfg_q[5].constel);
    sign_re_6       <= sign_re_5;
    sign_im_6       <= sign_im_5;
    abs_re_6        <= abs_re_5;
    abs_im_6        <= abs_im_5;
  end

  // Second magnitude metric and nearest point
  logic signed [           U_W:0] low_re_7;
  logic signed [           U_W:0] low_im_7;
  logic        [             3:0] point_re_7;
  logic        [             3:0] point_im_7;
  logic signed [BIT_METRIC_W-1:0] metric_7   [4];
  logic signed [           U_W:0] abs_re_7;
  logic signed [           U_W:0] abs_im_7;

  always_ff @(posedge clk) begin
    low_re_7    <= middle_abs_re_6 - 2 * ONE;
    low_im_7    <= middle_abs_im_6 - 2 * ONE;
    point_re_7  <= 4'(cfg_q[6].alpha) + {1'b0, ring_re_6, 1'b0};
    point_im_7  <= 4'(cfg_q[6].alpha) + {1'b0, ring_im_6, 1'b0};
    metric_7[0] <= BIT_METRIC_W'(sign_re_6);
    metric_7[1] <= BIT_METRIC_W'(sign_im_6);
    metric_7[2] <= BIT_METRIC_W'(high_re_6);
    metric_7[3] <= BIT_METRIC_W'(high_im_6);
    abs_re_7    <= abs_re_6;
    abs_im_7    <= abs_im_6;
  end

  // Errors to the nearest point, bits used by the constellation
  logic signed [ BIT_METRIC_W-1:0] metric_8   [BITS_PER_CELL];
  logic        [BITS_PER_CELL-1:0] used_8;
  logic signed [            U_W:0] error_re_8;
  logic signed [            U_W:0] error_im_8;
  logic        [              3:0] point_re_8;
  logic        [              3:0] point_im_8;

  always_ff @(posedge clk) begin
    for (int e = 0; e < 4; e++) begin
      metric_8[e] <= metric_7[e];
    end
    metric_8[4] <= BIT_METRIC_W'(low_re_7);
    metric_8[5] <= BIT_METRIC_W'(low_im_7);
    case (cfg_q[7].constel)
      CONST_QPSK:  used_8 <= 6'b000011;
      CONST_QAM16: used_8 <= 6'b001111;
      default:     used_8 <= 6'b111111;
    endcase
    error_re_8 <= abs_re_7 - ((U_W + 1)'(point_re_7) <<< U_FRAC);
    error_im_8 <= abs_im_7 - ((U_W + 1)'(point_im_7) <<< U_FRAC);
    point_re_8 <= point_re_7;
    point_im_8 <= point_im_7;
  end

  // CSI weighting and squares
  logic signed [     WEIGHT_W-1:0] weighted_9  [BITS_PER_CELL];
  logic        [BITS_PER_CELL-1:0] used_9;
  logic        [     SQUARE_W-1:0] square_re_9;
  logic        [     SQUARE_W-1:0] square_im_9;
  logic        [              7:0] power_9;

  always_ff @(posedge clk) begin
    for (int e = 0; e < int'(BITS_PER_CELL); e++) begin
      weighted_9[e] <= WEIGHT_W'(metric_8[e]) * WEIGHT_W'($signed({1'b0, csi_q[8]}));
    end
    used_9      <= used_8;
    square_re_9 <= SQUARE_W'(error_re_8 * error_re_8);
    square_im_9 <= SQUARE_W'(error_im_8 * error_im_8);
    power_9     <= 8'(point_re_8 * point_re_8) + 8'(point_im_8 * point_im_8);
  end

  // Sign and magnitude, error power in Q16
  logic [     WEIGHT_W-1:0] magnitude_10  [BITS_PER_CELL];
  logic [BITS_PER_CELL-1:0] negative_10;
  logic [BITS_PER_CELL-1:0] used_10;
  logic [ CELL_ERROR_W-1:0] cell_error_10;
  logic [              7:0] power_10;

  always_ff @(posedge clk) begin
    for (int e = 0; e < int'(BITS_PER_CELL); e++) begin
      magnitude_10[e] <= (weighted_9[e] < 0) ? WEIGHT_W'(-weighted_9[e]) : WEIGHT_W'(weighted_9[e]);
      negative_10[e] <= weighted_9[e] < 0;
    end
    used_10       <= used_9;
    cell_error_10 <= CELL_ERROR_W'((square_re_9 + square_im_9) >> (2 * U_FRAC - ERROR_FRAC));
    power_10      <= power_9;
  end

  // Round half away from zero and saturate
  // A Q10 metric times CSI/64 lands in Q16, and 4-bit soft values take twice that
  localparam int unsigned SOFT4_SHIFT = U_FRAC + 6 - 1;
  localparam int unsigned SOFT3_SHIFT = U_FRAC + 6;

  logic [BITS_PER_CELL-1:0][SOFT_W-1:0] soft_11;
  logic [ CELL_ERROR_W-1:0]             cell_error_11;
  logic [              7:0]             power_11;

  always_ff @(posedge clk) begin
    for (int e = 0; e < int'(BITS_PER_CELL); e++) begin
      logic [WEIGHT_W-1:0] level;
      logic [  SOFT_W-1:0] limited;
      if (cfg_q[10].soft4) begin
        level   = (magnitude_10[e] + (WEIGHT_W'(1) << (SOFT4_SHIFT - 1))) >> SOFT4_SHIFT;
        limited = (level > WEIGHT_W'(7)) ? SOFT_W'(7) : SOFT_W'(level);
      end else begin
        level   = (magnitude_10[e] + (WEIGHT_W'(1) << (SOFT3_SHIFT - 1))) >> SOFT3_SHIFT;
        limited = (level > WEIGHT_W'(3)) ? SOFT_W'(3) : SOFT_W'(level);
      end
      if (!used_10[e]) begin
        soft_11[e] <= '0;
      end else if (negative_10[e]) begin
        soft_11[e] <= -limited;
      end else begin
        soft_11[e] <= limited;
      end
    end
    cell_error_11 <= cell_error_10;
    power_11      <= power_10;
  end

  // Data-cell numbering at the pipeline end
  logic               end_valid;
  logic               end_data;
  logic               end_first;
  logic               end_last_data;
  logic [INDEX_W-1:0] data_count;
  logic [INDEX_W-1:0] base_index;

  assign end_valid = valid_q[LATENCY];
  assign end_data = end_valid && (hdr_q[LATENCY].kind == CELL_DATA);
  assign end_first = end_valid && hdr_q[LATENCY].first;
  assign end_last_data = end_data && hdr_q[LATENCY].last_data;
  assign base_index = end_first ? '0 : data_count;
  assign consumed = end_valid && !end_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_count <= '0;
    end else if (end_valid) begin
      data_count <= end_data ? base_index + 1'b1 : base_index;
    end
  end

  // Soft cell
  logic      push;
  softcell_t push_cell;

  assign push = end_data;

  always_comb begin
    push_cell           = '0;
    push_cell.tag       = hdr_q[LATENCY].tag;
    push_cell.index     = base_index;
    push_cell.soft_bits = soft_11;
    push_cell.first     = (base_index == '0);
    push_cell.last      = end_last_data;
  end

  // Output FIFO
  logic             out_empty;
  logic             out_full;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OCC_W-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  scv_fifo #(
      .data_t(softcell_t),
      .DEPTH (OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .clear    (1'b0),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_cell),
      .pop      (out_fire),
      .head     (out_cell),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count)
  );

  assign out_valid = !out_empty;

  // MER sums over the data cells of a symbol
  logic [ SIGNAL_W-1:0] signal_acc;
  logic [  ERROR_W-1:0] error_acc;
  logic [ SIGNAL_W-1:0] signal_base;
  logic [  ERROR_W-1:0] error_base;
  logic [ SIGNAL_W-1:0] signal_total;
  logic [  ERROR_W-1:0] error_total;
  logic                 mer_start;
  logic [SYM_CNT_W-1:0] mer_count;
  logic [ SIGNAL_W-1:0] mer_signal;
  logic [  ERROR_W-1:0] mer_error;

  assign signal_base  = end_first ? '0 : signal_acc;
  assign error_base   = end_first ? '0 : error_acc;
  assign signal_total = end_data ? signal_base + SIGNAL_W'(power_11) : signal_base;
  assign error_total  = end_data ? error_base + ERROR_W'(cell_error_11) : error_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      signal_acc <= '0;
      error_acc  <= '0;
      mer_start  <= 1'b0;
      mer_count  <= '0;
      mer_signal <= '0;
      mer_error  <= '0;
    end else begin
      mer_start <= 1'b0;
      if (end_valid) begin
        signal_acc <= signal_total;
        error_acc  <= error_total;
      end
      if (end_last_data) begin
        mer_start  <= 1'b1;
        mer_count  <= hdr_q[LATENCY].tag.count;
        mer_signal <= signal_total;
        mer_error  <= error_total;
      end
    end
  end


  scv_demap_mer #(
      .SIGNAL_W  (SIGNAL_W),
      .ERROR_W   (ERROR_W),
      .ERROR_FRAC(ERROR_FRAC)
  ) u_mer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mer_start),
      .in_count (mer_count),
      .in_signal(mer_signal),
      .in_error (mer_error),
      .result   (mer)
  );

  // Symbols held, per mode
  logic [1:0][OCC_W-1:0] mode_cells;
  logic                  in_mode;
  logic                  out_mode;
  logic                  end_mode;

  assign in_mode  = in_cell.hdr.tag.cfg.mode;
  assign out_mode = out_cell.tag.cfg.mode;
  assign end_mode = hdr_q[LATENCY].tag.cfg.mode;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_cells <= '0;
    end else begin
      for (int m = 0; m < 2; m++) begin
        mode_cells[m] <= mode_cells[m] + OCC_W'(in_fire && (in_mode == 1'(m)))
            - OCC_W'(out_fire && (out_mode == 1'(m))) - OCC_W'(consumed && (end_mode == 1'(m)));
      end
    end
  end

  assign busy_modes[0] = (mode_cells[0] != '0);
  assign busy_modes[1] = (mode_cells[1] != '0);

`ifndef SYNTHESIS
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

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= OCC_W'(OUT_DEPTH));

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !out_full);

  a_soft_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> (out_cell.soft_bits[0] != 4'b1000) && (out_cell.soft_bits[1] != 4'b1000));

  a_last_on_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_valid && hdr_q[LATENCY].last_data |-> hdr_q[LATENCY].kind == CELL_DATA);
`endif

endmodule
