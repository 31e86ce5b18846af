// Differential products of the continual pilots (CPE and the phase slope) and
// of the TPS cells against the same carriers of the previous symbol, the
// continual-pilot power of both symbols, and the scattered-pilot power per
// pattern. Pilots and TPS cells are stored after the timing ramp, so both
// products see the same reference frame.
module scv_ps_pilots
  import scv_pkg::*;
#(
    parameter int unsigned CP_DEPTH = CP_LIST_8K,
    parameter int unsigned TPS_DEPTH = 128,
    parameter int unsigned SUM_W = 30
) (
    input  logic                                                                   clk,
    input  logic                                                                   rst_n,
    input  logic                                                                   clear,
    input  logic                                                                   in_valid,
    input  logic                                                                   in_pilot,
    input  logic                                                                   in_tps,
    input  logic                                                                   in_last,
    input  logic          [                             1:0]                       in_quarter,
    input  logic          [                             3:0]                       in_sp,
    input  logic          [$clog2(CP_DEPTH + TPS_DEPTH)-1:0]                       in_index,
    input  scv_cell_val_t [                NUM_BRANCHES-1:0]                       in_y,
    input  logic                                                                   tps_prev_valid,
    input  logic          [                   SYM_CNT_W-1:0]                       count,
    output logic signed   [                NUM_BRANCHES-1:0][SUM_W-1:0]            cpe_re,
    output logic signed   [                NUM_BRANCHES-1:0][SUM_W-1:0]            cpe_im,
    output logic signed   [                NUM_BRANCHES-1:0][      3:0][SUM_W-1:0] quarter_re,
    output logic signed   [                NUM_BRANCHES-1:0][      3:0][SUM_W-1:0] quarter_im,
    output logic          [                NUM_BRANCHES-1:0][SUM_W-1:0]            pair_power,
    output logic                                                                   pilot_done,
    output logic                                                                   drain_done,
    output logic          [                             1:0]                       sp_phase,
    output scv_tps_cell_t                                                          tps_cell
);

  localparam int unsigned STORE_DEPTH = CP_DEPTH + TPS_DEPTH;
  localparam int unsigned STORE_W = NUM_BRANCHES * 2 * CELL_W;
  localparam int unsigned PROD_W = 2 * CELL_W;
  localparam int unsigned DROP = 6;
  localparam int unsigned POWER_W = 24;

  typedef struct packed {
    logic                             pilot;
    logic                             tps;
    logic                             last;
    logic [1:0]                       quarter;
    logic [3:0]                       sp;
    scv_cell_val_t [NUM_BRANCHES-1:0] y;
  } item_t;

  typedef struct packed {
    logic       pilot;
    logic       tps;
    logic       last;
    logic [1:0] quarter;
  } flags_t;

  // Store of the previous symbol, read then overwritten
  item_t                                   item_s     [2];
  logic          [                    1:0] valid_s;
  logic          [$clog2(STORE_DEPTH)-1:0] index_s0;
  logic                                    store_en;
  logic                                    store_we;
  logic          [$clog2(STORE_DEPTH)-1:0] store_addr;
  scv_cell_val_t [       NUM_BRANCHES-1:0] prev_y;
  logic                                    read_now;

  assign read_now   = in_valid && (in_pilot || in_tps);
  assign store_en   = read_now || (valid_s[0] && (item_s[0].pilot || item_s[0].tps));
  assign store_we   = !read_now;
  assign store_addr = read_now ? in_index : index_s0;

  scv_ram_sp #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(STORE_W)
  ) u_store (
      .clk  (clk),
      .en   (store_en),
      .we   (store_we),
      .addr (store_addr),
      .wdata(item_s[0].y),
      .rdata(prev_y)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s <= '0;
    end else begin
      valid_s <= {valid_s[0], in_valid && !clear};
    end
  end

  always_ff @(posedge clk) begin
    item_s[0] <= '{
        pilot: in_pilot,
        tps: in_tps,
        last: in_last,
        quarter: in_quarter,
        sp: in_sp,
        y: in_y
    };
    index_s0 <= in_index;
    item_s[1] <= item_s[0];
  end

  // Products y * conj(prev) and |y|^2
  logic signed [NUM_BRANCHES-1:0][PROD_W-1:0] rr;
  logic signed [NUM_BRANCHES-1:0][PROD_W-1:0] ii;
  logic signed [NUM_BRANCHES-1:0][PROD_W-1:0] ir;
  logic signed [NUM_BRANCHES-1:0][PROD_W-1:0] ri;
  logic signed [NUM_BRANCHES-1:0][PROD_W-1:0] square_re;
  logic signed [NUM_BRANCHES-1:0][PROD_W-1:0] square_im;
  flags_t                                     prod_item;
  logic                                       prod_valid;

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      rr[b] <= item_s[1].y[b].re * prev_y[b].re;
      ii[b] <= item_s[1].y[b].im * prev_y[b].im;
      ir[b] <= item_s[1].y[b].im * prev_y[b].re;
      ri[b] <= item_s[1].y[b].re * prev_y[b].im;
      square_re[b] <= item_s[1].y[b].re * item_s[1].y[b].re;
      square_im[b] <= item_s[1].y[b].im * item_s[1].y[b].im;
    end
    prod_item <= '{
        pilot: item_s[1].pilot,
        tps: item_s[1].tps,
        last: item_s[1].last,
        quarter: item_s[1].quarter
    };
  end

  // Complex sum per branch
  logic signed [NUM_BRANCHES-1:0][PROD_W:0] z_re;
  logic signed [NUM_BRANCHES-1:0][PROD_W:0] z_im;
  logic signed [NUM_BRANCHES-1:0][PROD_W:0] z_power;
  flags_t                                   z_item;
  logic                                     z_valid;

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      z_re[b] <= (PROD_W + 1)'($signed(rr[b])) + (PROD_W + 1)'($signed(ii[b]));
      z_im[b] <= (PROD_W + 1)'($signed(ir[b])) - (PROD_W + 1)'($signed(ri[b]));
      z_power[b] <= (PROD_W + 1)'($signed(square_re[b])) + (PROD_W + 1)'($signed(square_im[b]));
    end
    z_item <= prod_item;
  end

  // TPS value over both branches
  logic signed [PROD_W+2:0] tps_sum;
  logic                     comb_pilot;
  logic                     comb_tps;
  logic                     comb_last;
  logic                     comb_valid;

  always_ff @(posedge clk) begin
    logic signed [PROD_W+2:0] sum_tps;
    sum_tps = '0;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      sum_tps = sum_tps + (PROD_W + 3)'($signed(z_re[b]));
    end
    tps_sum    <= sum_tps;
    comb_pilot <= z_item.pilot;
    comb_tps   <= z_item.tps;
    comb_last  <= z_item.last;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid <= 1'b0;
      z_valid    <= 1'b0;
      comb_valid <= 1'b0;
    end else begin
      prod_valid <= valid_s[1] && !clear;
      z_valid    <= prod_valid && !clear;
      comb_valid <= z_valid && !clear;
    end
  end

  // CPE, quarter-band and power accumulation per branch. The branches are
  // weighed only after the pass, from their noise. The terms are rounded
  // because the noise is the small difference of the power and the quarter
  // magnitudes, and a floor would bias it by up to a quarter at 30 dB SNR.
  localparam logic signed [SUM_W-1:0] HALF_DROP = SUM_W'(1) <<< (DROP - 1);

  logic signed [NUM_BRANCHES-1:0][SUM_W-1:0] term_re;
  logic signed [NUM_BRANCHES-1:0][SUM_W-1:0] term_im;
  logic        [NUM_BRANCHES-1:0][SUM_W-1:0] term_power;
  logic        [NUM_BRANCHES-1:0][SUM_W-1:0] power;
  logic        [NUM_BRANCHES-1:0][SUM_W-1:0] stored_power;

  always_comb begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      term_re[b]    = (SUM_W'($signed(z_re[b])) + HALF_DROP) >>> DROP;
      term_im[b]    = (SUM_W'($signed(z_im[b])) + HALF_DROP) >>> DROP;
      term_power[b] = (SUM_W'($signed(z_power[b])) + HALF_DROP) >>> DROP;
    end
  end

  // The store holds the pilots of the last pilot pass, so the power of that
  // pass, kept at the next clear, is the power of the stored pilots.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpe_re       <= '0;
      cpe_im       <= '0;
      quarter_re   <= '0;
      quarter_im   <= '0;
      power        <= '0;
      stored_power <= '0;
      pilot_done   <= 1'b0;
    end else if (clear) begin
      cpe_re       <= '0;
      cpe_im       <= '0;
      quarter_re   <= '0;
      quarter_im   <= '0;
      power        <= '0;
      stored_power <= power;
      pilot_done   <= 1'b0;
    end else begin
      pilot_done <= 1'b0;
      if (z_valid && z_item.pilot) begin
        for (int b = 0; b < NUM_BRANCHES; b++) begin
          cpe_re[b] <= cpe_re[b] + term_re[b];
          cpe_im[b] <= cpe_im[b] + term_im[b];
          quarter_re[b][z_item.quarter] <= quarter_re[b][z_item.quarter] + term_re[b];
          quarter_im[b][z_item.quarter] <= quarter_im[b][z_item.quarter] + term_im[b];
          power[b] <= power[b] + term_power[b];
        end
      end
      if (comb_valid && comb_pilot) begin
        pilot_done <= comb_last;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      pair_power[b] = power[b] + stored_power[b];
    end
  end

  // TPS cells, each held until the next one so the last can be marked
  logic                       tps_pending;
  logic signed [METRIC_W-1:0] tps_value;
  logic                       flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tps_pending <= 1'b0;
      tps_value   <= '0;
      flush       <= 1'b0;
      tps_cell    <= '0;
      drain_done  <= 1'b0;
    end else if (clear) begin
      tps_pending <= 1'b0;
      flush       <= 1'b0;
      tps_cell    <= '0;
      drain_done  <= 1'b0;
    end else begin
      tps_cell.valid <= 1'b0;
      flush          <= comb_valid && !comb_pilot && comb_last;
      drain_done     <= flush;
      if (comb_valid && comb_tps) begin
        tps_pending <= tps_prev_valid;
        tps_value   <= METRIC_W'(tps_sum >>> 2);
        if (tps_pending) begin
          tps_cell <= '{valid: 1'b1, count: count, value: tps_value, last: 1'b0};
        end
      end else if (flush && tps_pending) begin
        tps_pending <= 1'b0;
        tps_cell    <= '{valid: 1'b1, count: count, value: tps_value, last: 1'b1};
      end
    end
  end

  // Scattered-pilot power per pattern, |re| + |im| over both branches
  logic [3:0][POWER_W-1:0] sp_power;
  logic [CELL_W+BRANCH_W:0] cell_level;

  function automatic logic [CELL_W-1:0] magnitude(logic signed [CELL_W-1:0] value);
    return value[CELL_W-1] ? CELL_W'(-value) : CELL_W'(value);
  endfunction

  always_comb begin
    cell_level = '0;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      cell_level = cell_level + (CELL_W + BRANCH_W + 1)'(magnitude(item_s[0].y[b].re)) +
          (CELL_W + BRANCH_W + 1)'(magnitude(item_s[0].y[b].im));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_power <= '0;
    end else if (clear) begin
      sp_power <= '0;
    end else if (valid_s[0] && !item_s[0].pilot) begin
      for (int p = 0; p < 4; p++) begin
        if (item_s[0].sp[p]) begin
          sp_power[p] <= sp_power[p] + POWER_W'(cell_level);
        end
      end
    end
  end

  // Strongest pattern
  logic [        1:0] lower_pick;
  logic [        1:0] upper_pick;
  logic [POWER_W-1:0] lower_power;
  logic [POWER_W-1:0] upper_power;

  always_ff @(posedge clk) begin
    lower_pick  <= (sp_power[1] > sp_power[0]) ? 2'd1 : 2'd0;
    lower_power <= (sp_power[1] > sp_power[0]) ? sp_power[1] : sp_power[0];
    upper_pick  <= (sp_power[3] > sp_power[2]) ? 2'd3 : 2'd2;
    upper_power <= (sp_power[3] > sp_power[2]) ? sp_power[3] : sp_power[2];
    sp_phase    <= (upper_power > lower_power) ? upper_pick : lower_pick;
  end

`ifndef SYNTHESIS
  a_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid);

  a_pilot_or_tps :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !(in_pilot && in_tps));
`endif

endmodule
