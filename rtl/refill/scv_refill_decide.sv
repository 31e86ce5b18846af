// First decision of a cell from both branches and its rebuilt value H X per branch
module scv_refill_decide
  import scv_pkg::*;
#(
    parameter int unsigned V_W = 16
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       in_valid,
    input  scv_cell_val_t  [NUM_BRANCHES-1:0]          in_y,
    input  scv_chan_val_t  [NUM_BRANCHES-1:0]          in_h,
    input  scv_cell_type_e                             in_kind,
    input  logic                                       in_ref_bit,
    input  scv_const_e                                 constel,
    input  scv_alpha_e                                 alpha,
    output logic                                       out_valid,
    output logic signed    [NUM_BRANCHES-1:0][V_W-1:0] out_v_re,
    output logic signed    [NUM_BRANCHES-1:0][V_W-1:0] out_v_im
);

  localparam int unsigned LATENCY = 9;
  localparam int unsigned PROD_W = CELL_W + CHAN_W;
  localparam int unsigned Z_W = PROD_W + 2;
  localparam int unsigned Z_SUM_W = Z_W + $clog2(NUM_BRANCHES);
  localparam int unsigned SCALED_W = Z_SUM_W + 12;
  localparam int unsigned X_W = 12;
  localparam int unsigned HX_W = CHAN_W + X_W + 1;
  localparam int unsigned NUM_RINGS = 3;
  localparam logic signed [X_W-1:0] PILOT_X = X_W'(1365);
  localparam logic signed [X_W-1:0] TPS_X = X_W'(1024);

  // Grid scale of the decision and level scale of the rebuilt cell
  function automatic logic [11:0] grid_scale(scv_const_e c, logic [2:0] a);
    case (c)
      CONST_QPSK: return 12'd362;
      CONST_QAM16: return (a == 3'd4) ? 12'd1846 : ((a == 3'd2) ? 12'd1145 : 12'd810);
      default: return (a == 3'd4) ? 12'd2660 : ((a == 3'd2) ? 12'd1983 : 12'd1659);
    endcase
  endfunction

  function automatic logic [10:0] level_scale(scv_const_e c, logic [2:0] a);
    case (c)
      CONST_QPSK: return 11'd724;
      CONST_QAM16: return (a == 3'd4) ? 11'd142 : ((a == 3'd2) ? 11'd229 : 11'd324);
      default: return (a == 3'd4) ? 11'd99 : ((a == 3'd2) ? 11'd132 : 11'd158);
    endcase
  endfunction

  function automatic logic [1:0] ring_count(scv_const_e c);
    case (c)
      CONST_QPSK: return 2'd0;
      CONST_QAM16: return 2'd1;
      default: return 2'd3;
    endcase
  endfunction

  logic [LATENCY-1:0] valid_q;
  logic [2:0] alpha_v;
  assign alpha_v = alpha_value(constel, alpha);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], in_valid};
    end
  end

  // Kind, reference bit and channel travel alongside
  scv_cell_type_e                    kind_q[LATENCY];
  logic                              ref_q [LATENCY];
  scv_chan_val_t  [NUM_BRANCHES-1:0] h_q   [LATENCY];

  always_ff @(posedge clk) begin
    kind_q[0] <= in_kind;
    ref_q[0]  <= in_ref_bit;
    h_q[0]    <= in_h;
    for (int i = 1; i < LATENCY; i++) begin
      kind_q[i] <= kind_q[i-1];
      ref_q[i]  <= ref_q[i-1];
      h_q[i]    <= h_q[i-1];
    end
  end

  // Products with conj(H)
  logic signed [PROD_W-1:0] p_rr[NUM_BRANCHES], p_ii[NUM_BRANCHES], p_ri[NUM_BRANCHES];
  logic signed [PROD_W-1:0] p_ir[NUM_BRANCHES], p_hr[NUM_BRANCHES], p_hi[NUM_BRANCHES];

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      p_rr[b] <= in_h[b].re * in_y[b].re;
      p_ii[b] <= in_h[b].im * in_y[b].im;
      p_ri[b] <= in_h[b].re * in_y[b].im;
      p_ir[b] <= in_h[b].im * in_y[b].re;
      p_hr[b] <= in_h[b].re * in_h[b].re;
      p_hi[b] <= in_h[b].im * in_h[b].im;
    end
  end

  // Per-branch sums
  logic signed [Z_W-1:0] zb_re[NUM_BRANCHES], zb_im[NUM_BRANCHES], pb[NUM_BRANCHES];

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      zb_re[b] <= Z_W'(p_rr[b]) + Z_W'(p_ii[b]);
      zb_im[b] <= Z_W'(p_ri[b]) - Z_W'(p_ir[b]);
      pb[b]    <= Z_W'(p_hr[b]) + Z_W'(p_hi[b]);
    end
  end

  // Combined over branches
  logic signed [Z_SUM_W-1:0] z_re, z_im, power;

  always_ff @(posedge clk) begin
    logic signed [Z_SUM_W-1:0] sum_re, sum_im, sum_p;
    sum_re = '0;
    sum_im = '0;
    sum_p  = '0;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      sum_re += Z_SUM_W'(zb_re[b]);
      sum_im += Z_SUM_W'(zb_im[b]);
      sum_p += Z_SUM_W'(pb[b]);
    end
    z_re  <= sum_re;
    z_im  <= sum_im;
    power <= sum_p;
  end

  // Magnitudes and ring thresholds
  logic [Z_SUM_W-1:0] mag_re, mag_im;
  logic neg_re, neg_im;
  logic [NUM_RINGS-1:0][SCALED_W-1:0] threshold;

  always_ff @(posedge clk) begin
    mag_re <= z_re[Z_SUM_W-1] ? Z_SUM_W'(-z_re) : Z_SUM_W'(z_re);
    mag_im <= z_im[Z_SUM_W-1] ? Z_SUM_W'(-z_im) : Z_SUM_W'(z_im);
    neg_re <= z_re[Z_SUM_W-1];
    neg_im <= z_im[Z_SUM_W-1];
    for (int j = 0; j < NUM_RINGS; j++) begin
      threshold[j] <= SCALED_W'(power) * SCALED_W'(4'(alpha_v) + 4'(2 * j + 1));
    end
  end

  // Scaled magnitudes
  logic [SCALED_W-1:0] scaled_re, scaled_im;
  logic [NUM_RINGS-1:0][SCALED_W-1:0] threshold_d;
  logic neg_re_d, neg_im_d;

  always_ff @(posedge clk) begin
    scaled_re   <= SCALED_W'(mag_re) * SCALED_W'(grid_scale(constel, alpha_v));
    scaled_im   <= SCALED_W'(mag_im) * SCALED_W'(grid_scale(constel, alpha_v));
    threshold_d <= threshold;
    neg_re_d    <= neg_re;
    neg_im_d    <= neg_im;
  end

  // Levels alpha + 2r
  logic [3:0] level_re, level_im;
  logic neg_re_l, neg_im_l;

  always_ff @(posedge clk) begin
    logic [3:0] rings_re, rings_im;
    rings_re = '0;
    rings_im = '0;
    for (int j = 0; j < NUM_RINGS; j++) begin
      if (j < int'(ring_count(constel))) begin
        rings_re += 4'(scaled_re >= (threshold_d[j] << 8));
        rings_im += 4'(scaled_im >= (threshold_d[j] << 8));
      end
    end
    level_re <= 4'(alpha_v) + (rings_re << 1);
    level_im <= 4'(alpha_v) + (rings_im << 1);
    neg_re_l <= neg_re_d;
    neg_im_l <= neg_im_d;
  end

  // Decided cell in Q.10, pilots and TPS at their own values
  logic signed [X_W-1:0] x_re, x_im;

  always_ff @(posedge clk) begin
    logic signed [X_W-1:0] value_re, value_im;
    value_re = X_W'(level_re * level_scale(constel, alpha_v));
    value_im = X_W'(level_im * level_scale(constel, alpha_v));
    case (kind_q[5])
      CELL_SP, CELL_CP: begin
        x_re <= ref_q[5] ? -PILOT_X : PILOT_X;
        x_im <= '0;
      end
      CELL_TPS: begin
        x_re <= neg_re_l ? -TPS_X : TPS_X;
        x_im <= '0;
      end
      CELL_DATA: begin
        x_re <= neg_re_l ? -value_re : value_re;
        x_im <= neg_im_l ? -value_im : value_im;
      end
      default: begin
        x_re <= '0;
        x_im <= '0;
      end
    endcase
  end

  // H X per branch
  logic signed [HX_W-1:0]
      q_rr[NUM_BRANCHES], q_ii[NUM_BRANCHES], q_ri[NUM_BRANCHES], q_ir[NUM_BRANCHES];

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      q_rr[b] <= h_q[6][b].re * x_re;
      q_ii[b] <= h_q[6][b].im * x_im;
      q_ri[b] <= h_q[6][b].re * x_im;
      q_ir[b] <= h_q[6][b].im * x_re;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      logic signed [HX_W-1:0] sum_re, sum_im;
      sum_re = q_rr[b] - q_ii[b];
      sum_im = q_ri[b] + q_ir[b];
      out_v_re[b] <= V_W'(sum_re >>> 8);
      out_v_im[b] <= V_W'(sum_im >>> 8);
    end
  end

  assign out_valid = valid_q[LATENCY-1];

`ifndef SYNTHESIS
  // Assertions
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));
`endif

endmodule
