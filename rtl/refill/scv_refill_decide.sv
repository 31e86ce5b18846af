// First decision of a cell from both branches and its rebuilt value H X per branch
//
// The ring takes one decided cell per 22-cycle trip, so one cell is worked at a
// time on four shared 12x12 multipliers, branch by branch, and the next may
// enter DECIDE_INTERVAL cycles later. Every product and sum keeps its full
// width, so the result is the same as a fully parallel datapath.
module scv_refill_decide
  import scv_pkg::*;
#(
    parameter int unsigned V_W = 16,
    parameter int unsigned INTERVAL = 12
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

  localparam int unsigned STEPS = 13;
  localparam int unsigned NUM_MULS = 4;
  localparam int unsigned OPERAND_W = 12;
  localparam int unsigned PROD_W = 2 * OPERAND_W;
  localparam int unsigned Z_W = PROD_W + 3;
  localparam int unsigned SCALED_W = Z_W + 12;
  localparam int unsigned X_W = 12;
  localparam int unsigned HX_W = PROD_W + 1;
  localparam int unsigned NUM_RINGS = 3;
  localparam logic signed [X_W-1:0] PILOT_X = X_W'(1365);
  localparam logic signed [X_W-1:0] TPS_X = X_W'(1024);

  // Steps of one cell, counted from the cycle after in_valid
  localparam int unsigned S_YH_0 = 0;
  localparam int unsigned S_YH_1 = 1;
  localparam int unsigned S_HH = 2;
  localparam int unsigned S_POWER = 3;
  localparam int unsigned S_MAG = 4;
  localparam int unsigned S_SCALE_RE = 5;
  localparam int unsigned S_SCALE_IM = 6;
  localparam int unsigned S_LEVEL = 7;
  localparam int unsigned S_X = 8;
  localparam int unsigned S_HX_0 = 9;
  localparam int unsigned S_HX_1 = 10;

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

  logic [STEPS-1:0] step;
  logic [2:0] alpha_v;
  assign alpha_v = alpha_value(constel, alpha);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= '0;
    end else begin
      step <= {step[STEPS-2:0], in_valid};
    end
  end

  assign out_valid = step[STEPS-1];

  // Cell held for the whole decision
  scv_cell_val_t  [NUM_BRANCHES-1:0] y_q;
  scv_chan_val_t  [NUM_BRANCHES-1:0] h_q;
  scv_cell_type_e                    kind_q;
  logic                              ref_q;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      y_q    <= in_y;
      h_q    <= in_h;
      kind_q <= in_kind;
      ref_q  <= in_ref_bit;
    end
  end

  // Shared multipliers
  logic signed [X_W-1:0] x_re, x_im;
  logic signed [NUM_MULS-1:0][OPERAND_W-1:0] factor_a, factor_b;
  logic signed [PROD_W-1:0] product[NUM_MULS];

  always_comb begin
    factor_a = '0;
    factor_b = '0;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      if (step[S_YH_0+b]) begin
        factor_a = {h_q[b].im, h_q[b].re, h_q[b].im, h_q[b].re};
        factor_b = {y_q[b].re, y_q[b].im, y_q[b].im, y_q[b].re};
      end
      if (step[S_HX_0+b]) begin
        factor_a = {h_q[b].im, h_q[b].re, h_q[b].im, h_q[b].re};
        factor_b = {OPERAND_W'(x_re), OPERAND_W'(x_im), OPERAND_W'(x_im), OPERAND_W'(x_re)};
      end
    end
    if (step[S_HH]) begin
      factor_a = {h_q[1].im, h_q[1].re, h_q[0].im, h_q[0].re};
      factor_b = factor_a;
    end
  end

  always_ff @(posedge clk) begin
    for (int m = 0; m < NUM_MULS; m++) begin
      product[m] <= $signed(factor_a[m]) * $signed(factor_b[m]);
    end
  end

  // conj(H) Y and abs(H)^2 summed over the branches
  logic signed [Z_W-1:0] z_re, z_im;
  logic [Z_W-1:0] power;

  always_ff @(posedge clk) begin
    logic signed [Z_W-1:0] part_re, part_im;
    part_re = Z_W'(product[0]) + Z_W'(product[1]);
    part_im = Z_W'(product[2]) - Z_W'(product[3]);
    if (step[S_YH_1]) begin
      z_re <= part_re;
      z_im <= part_im;
    end
    if (step[S_HH]) begin
      z_re <= z_re + part_re;
      z_im <= z_im + part_im;
    end
    if (step[S_POWER]) begin
      power <= Z_W'(product[0]) + Z_W'(product[1]) + Z_W'(product[2]) + Z_W'(product[3]);
    end
  end

  // Magnitudes and ring thresholds
  logic [Z_W-1:0] mag_re, mag_im;
  logic neg_re, neg_im;
  logic [NUM_RINGS-1:0][SCALED_W-1:0] threshold;

  always_ff @(posedge clk) begin
    if (step[S_MAG]) begin
      mag_re <= z_re[Z_W-1] ? Z_W'(-z_re) : Z_W'(z_re);
      mag_im <= z_im[Z_W-1] ? Z_W'(-z_im) : Z_W'(z_im);
      neg_re <= z_re[Z_W-1];
      neg_im <= z_im[Z_W-1];
      for (int j = 0; j < NUM_RINGS; j++) begin
        threshold[j] <= SCALED_W'(power) * SCALED_W'(4'(alpha_v) + 4'(2 * j + 1));
      end
    end
  end

  // Scaled magnitudes, one axis a cycle
  logic [SCALED_W-1:0] scaled, scaled_re, scaled_im;

  assign scaled = SCALED_W'(step[S_SCALE_RE] ? mag_re : mag_im) * SCALED_W'(grid_scale(
      constel, alpha_v
  ));

  always_ff @(posedge clk) begin
    if (step[S_SCALE_RE]) begin
      scaled_re <= scaled;
    end
    if (step[S_SCALE_IM]) begin
      scaled_im <= scaled;
    end
  end

  // Levels alpha + 2r
  logic [3:0] level_re, level_im;

  always_ff @(posedge clk) begin
    logic [3:0] rings_re, rings_im;
    rings_re = '0;
    rings_im = '0;
    for (int j = 0; j < NUM_RINGS; j++) begin
      if (j < int'(ring_count(constel))) begin
        rings_re += 4'(scaled_re >= (threshold[j] << 8));
        rings_im += 4'(scaled_im >= (threshold[j] << 8));
      end
    end
    if (step[S_LEVEL]) begin
      level_re <= 4'(alpha_v) + (rings_re << 1);
      level_im <= 4'(alpha_v) + (rings_im << 1);
    end
  end

  // Decided cell in Q.10, pilots and TPS at their own values
  always_ff @(posedge clk) begin
    logic signed [X_W-1:0] value_re, value_im;
    value_re = X_W'(level_re * level_scale(constel, alpha_v));
    value_im = X_W'(level_im * level_scale(constel, alpha_v));
    if (step[S_X]) begin
      case (kind_q)
        CELL_SP, CELL_CP: begin
          x_re <= ref_q ? -PILOT_X : PILOT_X;
          x_im <= '0;
        end
        CELL_TPS: begin
          x_re <= neg_re ? -TPS_X : TPS_X;
          x_im <= '0;
        end
        CELL_DATA: begin
          x_re <= neg_re ? -value_re : value_re;
          x_im <= neg_im ? -value_im : value_im;
        end
        default: begin
          x_re <= '0;
          x_im <= '0;
        end
      endcase
    end
  end

  // H X per branch
  always_ff @(posedge clk) begin
    logic signed [HX_W-1:0] sum_re, sum_im;
    sum_re = HX_W'(product[0]) - HX_W'(product[1]);
    sum_im = HX_W'(product[2]) + HX_W'(product[3]);
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      if (step[S_HX_1+b]) begin
        out_v_re[b] <= V_W'(sum_re >>> 8);
        out_v_im[b] <= V_W'(sum_im >>> 8);
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_interval :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> step[INTERVAL-2:0] == '0);
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid));
`endif

endmodule
