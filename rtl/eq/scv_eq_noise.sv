// Per-carrier noise tracking of both branches
//
// The state of every carrier is the log2 of its residual power per branch, in
// 1/128 steps, held in one single-port RAM word per carrier. The equalizer
// reads the word when the cell enters and hands us the cell with its
// per-branch products. Each branch is measured against its own decision and,
// on a second residual path, against the other branch's. The branch whose
// equalized cell lies closer to its own point decides the sent point (each
// branch its own in a symbol that starts afresh), and every branch's state
// moves by a power-of-two share of the log difference to |Y_b - H_b d|^2
// before the word is written back. The word also counts the measurements the
// states hold. The share starts at a half on the second measurement and falls
// to 2^-noise_shift, so the first measurements are averaged almost plainly.
module scv_eq_noise
  import scv_pkg::*;
  import scv_eq_noise_pkg::*;
#(
    localparam int unsigned STATE_W = 12,
    localparam int unsigned NUM_W   = CELL_W + CHAN_W + 3,
    localparam int unsigned DEN_W   = CELL_W + CHAN_W + 2,
    localparam int unsigned DEPTH   = CARRIERS_8K,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic          [              3:0]              noise_shift,
    // Lookup when the cell is taken, states two cycles later
    input  logic                                           lookup_valid,
    input  logic          [    CARRIER_W-1:0]              lookup_carrier,
    output logic          [ NUM_BRANCHES-1:0][STATE_W-1:0] state,
    output logic          [NOISE_COUNT_W-1:0]              count,
    // Cell capture, three cycles after the lookup
    input  logic                                           capture_valid,
    input  scv_cell_val_t [ NUM_BRANCHES-1:0]              capture_y,
    input  scv_chan_val_t [ NUM_BRANCHES-1:0]              capture_h,
    // conj(H) Y and |H|^2 of every branch
    input  logic          [ NUM_BRANCHES-1:0][  NUM_W-1:0] capture_num_re,
    input  logic          [ NUM_BRANCHES-1:0][  NUM_W-1:0] capture_num_im,
    input  logic          [ NUM_BRANCHES-1:0][  DEN_W-1:0] capture_pow,
    // The tag is read for the constellation only
    /* verilator lint_off UNUSEDSIGNAL */
    input  scv_cell_hdr_t                                  capture_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                           capture_init,
    output logic                                           ready,
    output logic                                           busy,
    output logic                                           writing,
    // Branch levels, offsets and weight floor, frozen at each symbol start
    input  logic                                           symbol_start,
    input  logic                                           symbol_init,
    output logic          [ NUM_BRANCHES-1:0][STATE_W-1:0] held_state_level,
    output logic          [ NUM_BRANCHES-1:0][STATE_W-1:0] held_offset,
    output logic          [      STATE_W-1:0]              floor_level,
    output logic          [ NUM_BRANCHES-1:0][STATE_W-1:0] fresh_offset
);

  localparam int unsigned SCALE_W = 12;
  localparam int unsigned SCALE_LOG_W = 10;
  localparam int unsigned POINT_W = 5;
  localparam int unsigned SCALED_W = CELL_W + SCALE_W;
  localparam int unsigned ROUNDED_W = SCALED_W - 8;
  localparam int unsigned HA_W = CHAN_W + POINT_W;
  localparam int unsigned ERROR_W = HA_W + 2;
  localparam int unsigned POWER_W = 2 * ERROR_W;
  localparam int unsigned POS_W = $clog2(POWER_W);
  localparam int unsigned DEN_POS_W = $clog2(DEN_W);
  localparam int unsigned LEVEL_W = POS_W + NOISE_FRAC + 2;
  localparam int unsigned LOG_POW_W = DEN_POS_W + NOISE_FRAC;
  localparam int unsigned SCORE_W = STATE_W + 2;
  localparam int unsigned STEP_W = 4;
  localparam int unsigned RINGS = 3;
  localparam int unsigned ALPHA_W = 3;
  localparam int unsigned COMPARE_W = NUM_W + SCALE_W + 1;
  localparam int unsigned ITEM_STAGES = 14;
  localparam int signed STATE_MAX = (1 << STATE_W) - 1;
  // The branch means restart with every symbol and average over all of its
  // measured cells, with steps down to 2^-MEAN_SHIFT. A state is not taken
  // below its branch mean plus FLOOR_MARGIN (12 dB), so the scatter of single
  // measurements in plain noise does not reach the weights or CSI.
  localparam int unsigned MEAN_SHIFT = 13;
  localparam int unsigned MEAN_W = STATE_W + MEAN_SHIFT;
  localparam int unsigned MEAN_COUNT_W = 13;
  localparam int unsigned FLOOR_MARGIN = 4 << NOISE_FRAC;
  // Branch levels closer than LEVEL_DEAD (0.75 dB) weigh alike. The means
  // scatter a little between symbols, and following that would move every
  // symbol's CSI scale by a few percent for no gain in combining.
  localparam int unsigned LEVEL_DEAD = 32;
  // A symbol that starts afresh keeps the levels held from the symbol before
  // until LIVE_CELLS of its measured cells have entered the means, because the
  // first few cells of a plain average scatter by several dB.
  localparam int unsigned LIVE_CELLS = 32;
  // A branch whose level offset exceeds DECIDE_OFFSET_MAX (12 dB) never
  // decides for the other
  localparam int unsigned DECIDE_OFFSET_MAX = 512;
  localparam int unsigned WORD_W = NUM_BRANCHES * STATE_W + NOISE_COUNT_W;

  typedef struct packed {
    logic [SCALE_W-1:0]     scale;
    logic [SCALE_LOG_W-1:0] scale_log;
  } grid_t;

  typedef struct packed {
    scv_cell_val_t [NUM_BRANCHES-1:0]     y;
    scv_chan_val_t [NUM_BRANCHES-1:0]     h;
    logic [NUM_BRANCHES-1:0][NUM_W-1:0]   num_re;
    logic [NUM_BRANCHES-1:0][NUM_W-1:0]   num_im;
    logic [NUM_BRANCHES-1:0][DEN_W-1:0]   pow;
    logic [NUM_BRANCHES-1:0][STATE_W-1:0] state;
    logic [NOISE_COUNT_W-1:0]             count;
    logic [ADDR_W-1:0]                    carrier;
    scv_cell_type_e                       kind;
    scv_const_e                           constel;
    scv_alpha_e                           alpha;
    logic                                 init;
    logic                                 first;
    logic                                 last;
  } cell_t;

  // What a branch item carries past its decision
  typedef struct packed {
    logic                     pilot;
    logic                     barred;
    logic                     no_channel;
    logic [LOG_POW_W-1:0]     log_pow;
    logic                     init;
    logic                     first;
    logic                     last;
    logic [ADDR_W-1:0]        carrier;
    logic [STATE_W-1:0]       old;
    logic [NOISE_COUNT_W-1:0] count;
    logic [SCALE_LOG_W-1:0]   scale_log;
  } item_t;

  // Grid scale K = round(256 sqrt(mean power)) and C = round(128 log2 of the
  // mean power), for the data cells of a constellation or for TPS cells
  function automatic grid_t grid_of(input logic tps, input scv_const_e constel,
                                    input scv_alpha_e alpha);
    if (tps) begin
      return '{scale: 12'd256, scale_log: 10'd0};
    end
    case (constel)
      CONST_QPSK: return '{scale: 12'd362, scale_log: 10'd128};
      CONST_QAM16: begin
        case (alpha)
          ALPHA_2: return '{scale: 12'd1145, scale_log: 10'd553};
          ALPHA_4: return '{scale: 12'd1846, scale_log: 10'd730};
          default: return '{scale: 12'd810, scale_log: 10'd425};
        endcase
      end
      default: begin
        case (alpha)
          ALPHA_2: return '{scale: 12'd1983, scale_log: 10'd756};
          ALPHA_4: return '{scale: 12'd2660, scale_log: 10'd865};
          default: return '{scale: 12'd1659, scale_log: 10'd690};
        endcase
      end
    endcase
  endfunction

  // Rings above the innermost level on each axis
  function automatic logic [1:0] top_ring(input logic tps, input scv_const_e constel);
    if (tps) begin
      return 2'd0;
    end
    return (constel == CONST_QAM64) ? 2'd3 : (constel == CONST_QAM16) ? 2'd1 : 2'd0;
  endfunction

  // State RAM, one word per carrier with both branches and the count
  logic              ram_en;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_wdata;
  logic [WORD_W-1:0] ram_rdata;
  logic              write_valid;
  logic [ADDR_W-1:0] write_addr;

  assign ram_en   = lookup_valid || write_valid;
  assign ram_we   = write_valid;
  assign ram_addr = write_valid ? write_addr : ADDR_W'(lookup_carrier);

  scv_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_state_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign {count, state} = ram_rdata;

  // The state word is valid only in the cycle two after its read
  logic [              1:0]              lookup_q;
  logic [ NUM_BRANCHES-1:0][STATE_W-1:0] state_q;
  logic [NOISE_COUNT_W-1:0]              count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_q <= '0;
    end else begin
      lookup_q <= {lookup_q[0], lookup_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_q[1]) begin
      state_q <= state;
      count_q <= count;
    end
  end

  // Captured cell
  // Cells come at least two cycles apart, so each cell register below holds
  // its cell for two cycles, long enough for both branch items to read it.
  cell_t       cell_1;
  logic  [3:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:1], capture_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (capture_valid) begin
      cell_1.y       <= capture_y;
      cell_1.h       <= capture_h;
      cell_1.num_re  <= capture_num_re;
      cell_1.num_im  <= capture_num_im;
      cell_1.pow     <= capture_pow;
      cell_1.state   <= state_q;
      cell_1.count   <= count_q;
      cell_1.carrier <= ADDR_W'(capture_hdr.carrier);
      cell_1.kind    <= capture_hdr.kind;
      cell_1.constel <= capture_hdr.tag.cfg.constel;
      cell_1.alpha   <= capture_hdr.tag.cfg.alpha;
      cell_1.init    <= capture_init;
      cell_1.first   <= capture_hdr.first;
      cell_1.last    <= capture_hdr.last;
    end
  end

  // Log2 of each branch's |H|^2
  logic [NUM_BRANCHES-1:0][ DEN_POS_W-1:0] pow_pos_2;
  logic [NUM_BRANCHES-1:0][NOISE_FRAC-1:0] pow_index_2;
  logic [NUM_BRANCHES-1:0]                 pow_zero_2;

  always_ff @(posedge clk) begin
    for (int b = 0; b < int'(NUM_BRANCHES); b++) begin
      logic [DEN_POS_W-1:0] top;
      // Only the bits below the leading one are kept
      /* verilator lint_off UNUSEDSIGNAL */
      logic [DEN_W+NOISE_FRAC-1:0] aligned;
      /* verilator lint_on UNUSEDSIGNAL */
      top = '0;
      for (int i = 0; i < int'(DEN_W); i++) begin
        if (cell_1.pow[b][i]) begin
          top = DEN_POS_W'(i);
        end
      end
      aligned = (DEN_W + NOISE_FRAC)'(cell_1.pow[b]) << (NOISE_FRAC + DEN_W - 1 - 32'(top));
      pow_pos_2[b]   <= top;
      pow_index_2[b] <= aligned[DEN_W+NOISE_FRAC-2-:NOISE_FRAC];
      pow_zero_2[b]  <= (cell_1.pow[b] == '0);
    end
  end

  // Log2 |H|^2 and the bar on deciding, per branch
  cell_t                                   cell_3;
  logic  [NUM_BRANCHES-1:0][LOG_POW_W-1:0] log_pow_3;
  logic  [NUM_BRANCHES-1:0]                no_channel_3;
  logic  [NUM_BRANCHES-1:0]                barred_3;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int b = 0; b < int'(NUM_BRANCHES); b++) begin
        log_pow_3[b] <= (LOG_POW_W'(pow_pos_2[b]) << NOISE_FRAC)
            + LOG_POW_W'(NOISE_LOG2[pow_index_2[b]]);
        no_channel_3[b] <= pow_zero_2[b];
        barred_3[b] <= (held_offset[b] > STATE_W'(DECIDE_OFFSET_MAX));
      end
      cell_3 <= cell_1;
    end
  end

  // Branch items
  // Branch 0 enters the decision and residual stages one cycle ahead of branch
  // 1, and each is decided by its own cell.
  logic                      second;
  logic                      item_valid;
  logic                      item_branch;
  logic signed [  NUM_W-1:0] item_num_re;
  logic signed [  NUM_W-1:0] item_num_im;
  logic        [  DEN_W-1:0] item_pow;
  grid_t                     item_grid;
  logic                      item_tps;
  item_t                     item_in;
  logic        [ALPHA_W-1:0] item_alpha;

  assign item_valid  = valid_q[3] || second;
  assign item_branch = second;
  assign item_num_re = $signed(cell_3.num_re[item_branch]);
  assign item_num_im = $signed(cell_3.num_im[item_branch]);
  assign item_pow    = cell_3.pow[item_branch];
  assign item_tps    = (cell_3.kind == CELL_TPS);
  assign item_grid   = grid_of(item_tps, cell_3.constel, cell_3.alpha);
  assign item_alpha  = item_tps ? ALPHA_W'(1) : alpha_value(cell_3.constel, cell_3.alpha);

  always_comb begin
    item_in.pilot      = (cell_3.kind == CELL_SP) || (cell_3.kind == CELL_CP);
    item_in.barred     = barred_3[item_branch];
    item_in.no_channel = no_channel_3[item_branch];
    item_in.log_pow    = log_pow_3[item_branch];
    item_in.init       = cell_3.init;
    item_in.first      = cell_3.first;
    item_in.last       = cell_3.last;
    item_in.carrier    = cell_3.carrier;
    item_in.old        = cell_3.state[item_branch];
    item_in.count      = cell_3.count;
    item_in.scale_log  = item_grid.scale_log;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second <= 1'b0;
    end else begin
      second <= valid_q[3];
    end
  end

  logic  [ITEM_STAGES:1] item_valid_q;
  logic  [ITEM_STAGES:1] item_branch_q;
  item_t                 item_q        [1:ITEM_STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_q <= '0;
    end else begin
      item_valid_q <= {item_valid_q[ITEM_STAGES-1:1], item_valid};
    end
  end

  always_ff @(posedge clk) begin
    item_branch_q <= {item_branch_q[ITEM_STAGES-1:1], item_branch};
    item_q[1]     <= item_in;
    for (int s = 2; s <= int'(ITEM_STAGES); s++) begin
      item_q[s] <= item_q[s-1];
    end
  end

  // Decision products: |conj(H) Y| K against |H|^2 (alpha + 1 + 2 j) 256
  logic          [COMPARE_W-1:0] scaled_re_1;
  logic          [COMPARE_W-1:0] scaled_im_1;
  logic          [COMPARE_W-1:0] bound_1       [RINGS];
  logic                          negative_re_1;
  logic                          negative_im_1;
  logic                          tps_1;
  logic          [          1:0] top_1;
  logic          [  ALPHA_W-1:0] alpha_1;
  scv_cell_val_t                 y_1;
  scv_chan_val_t                 h_1;
  logic          [  SCALE_W-1:0] scale_1;

  always_ff @(posedge clk) begin
    logic [NUM_W-1:0] magnitude_re;
    logic [NUM_W-1:0] magnitude_im;
    magnitude_re = (item_num_re < 0) ? NUM_W'(-item_num_re) : NUM_W'(item_num_re);
    magnitude_im = (item_num_im < 0) ? NUM_W'(-item_num_im) : NUM_W'(item_num_im);
    scaled_re_1 <= COMPARE_W'(magnitude_re) * COMPARE_W'(item_grid.scale);
    scaled_im_1 <= COMPARE_W'(magnitude_im) * COMPARE_W'(item_grid.scale);
    for (int j = 0; j < int'(RINGS); j++) begin
      bound_1[j] <= (COMPARE_W'(item_pow) * (COMPARE_W'(item_alpha) + COMPARE_W'(1 + 2 * j))) << 8;
    end
    negative_re_1 <= (item_num_re < 0);
    negative_im_1 <= (item_num_im < 0);
    tps_1         <= item_tps;
    top_1         <= top_ring(item_tps, cell_3.constel);
    alpha_1       <= item_alpha;
    y_1           <= cell_3.y[item_branch];
    h_1           <= cell_3.h[item_branch];
    scale_1       <= item_grid.scale;
  end

  // Point on each axis, and the cell on the grid
  logic signed   [ POINT_W-1:0] point_re_2;
  logic signed   [ POINT_W-1:0] point_im_2;
  logic signed   [SCALED_W-1:0] y_re_2;
  logic signed   [SCALED_W-1:0] y_im_2;
  scv_chan_val_t                h_2;

  function automatic logic signed [POINT_W-1:0] point_of(
      input logic [COMPARE_W-1:0] scaled, input logic [COMPARE_W-1:0] bound[RINGS],
      input logic [1:0] top, input logic [ALPHA_W-1:0] alpha, input logic negative);
    logic        [        1:0] ring;
    logic signed [POINT_W-1:0] level;
    ring = '0;
    for (int j = 0; j < int'(RINGS); j++) begin
      if (2'(j) < top && scaled >= bound[j]) begin
        ring = ring + 1'b1;
      end
    end
    level = POINT_W'(alpha) + POINT_W'({ring, 1'b0});
    return negative ? -level : level;
  endfunction

  // Leading one of a residual power and the seven bits below it, and the
  // level in cell units
  typedef struct packed {
    logic [POS_W-1:0]      position;
    logic [NOISE_FRAC-1:0] index;
    logic                  zero;
  } lead_t;

  function automatic lead_t lead_of(input logic [POWER_W-1:0] power);
    lead_t                          lead;
    // Only the bits below the leading one are kept
    /* verilator lint_off UNUSEDSIGNAL */
    logic  [POWER_W+NOISE_FRAC-1:0] aligned;
    /* verilator lint_on UNUSEDSIGNAL */
    lead.position = '0;
    for (int i = 0; i < int'(POWER_W); i++) begin
      if (power[i]) begin
        lead.position = POS_W'(i);
      end
    end
    aligned = (POWER_W + NOISE_FRAC)'(power) << (NOISE_FRAC + POWER_W - 1 - 32'(lead.position));
    lead.index = aligned[POWER_W+NOISE_FRAC-2-:NOISE_FRAC];
    lead.zero = (power == '0);
    return lead;
  endfunction

  function automatic logic [STATE_W-1:0] level_of(input lead_t lead,
                                                  input logic [SCALE_LOG_W-1:0] scale_log);
    logic signed [LEVEL_W-1:0] level;
    level = (LEVEL_W'(lead.position) <<< NOISE_FRAC) + LEVEL_W'(NOISE_LOG2[lead.index])
        - LEVEL_W'(scale_log);
    if (lead.zero || level < 0) begin
      return '0;
    end else if (level > LEVEL_W'(STATE_MAX)) begin
      return STATE_W'(STATE_MAX);
    end
    return STATE_W'(level);
  endfunction

  always_ff @(posedge clk) begin
    point_re_2 <= point_of(scaled_re_1, bound_1, top_1, alpha_1, negative_re_1);
    point_im_2 <= tps_1 ? '0 : point_of(scaled_im_1, bound_1, top_1, alpha_1, negative_im_1);
    y_re_2     <= SCALED_W'(y_1.re) * SCALED_W'($signed({1'b0, scale_1}));
    y_im_2     <= SCALED_W'(y_1.im) * SCALED_W'($signed({1'b0, scale_1}));
    h_2        <= h_1;
  end

  // Round the scaled cell, channel times point
  logic signed [ROUNDED_W-1:0] yr_re_3;
  logic signed [ROUNDED_W-1:0] yr_im_3;
  logic signed [     HA_W-1:0] hr_pr_3;
  logic signed [     HA_W-1:0] hi_pi_3;
  logic signed [     HA_W-1:0] hr_pi_3;
  logic signed [     HA_W-1:0] hi_pr_3;

  always_ff @(posedge clk) begin
    yr_re_3 <= ROUNDED_W'((y_re_2 + SCALED_W'(128)) >>> 8);
    yr_im_3 <= ROUNDED_W'((y_im_2 + SCALED_W'(128)) >>> 8);
    hr_pr_3 <= HA_W'(h_2.re) * HA_W'(point_re_2);
    hi_pi_3 <= HA_W'(h_2.im) * HA_W'(point_im_2);
    hr_pi_3 <= HA_W'(h_2.re) * HA_W'(point_im_2);
    hi_pr_3 <= HA_W'(h_2.im) * HA_W'(point_re_2);
  end

  // H d
  logic signed [ROUNDED_W-1:0] yr_re_4;
  logic signed [ROUNDED_W-1:0] yr_im_4;
  logic signed [       HA_W:0] hd_re_4;
  logic signed [       HA_W:0] hd_im_4;

  always_ff @(posedge clk) begin
    yr_re_4 <= yr_re_3;
    yr_im_4 <= yr_im_3;
    hd_re_4 <= (HA_W + 1)'(hr_pr_3) - (HA_W + 1)'(hi_pi_3);
    hd_im_4 <= (HA_W + 1)'(hr_pi_3) + (HA_W + 1)'(hi_pr_3);
  end

  // Residual
  logic signed [ERROR_W-1:0] error_re_5;
  logic signed [ERROR_W-1:0] error_im_5;

  always_ff @(posedge clk) begin
    error_re_5 <= ERROR_W'(yr_re_4) - ERROR_W'(hd_re_4);
    error_im_5 <= ERROR_W'(yr_im_4) - ERROR_W'(hd_im_4);
  end

  // Squares
  logic [POWER_W-1:0] square_re_6;
  logic [POWER_W-1:0] square_im_6;

  always_ff @(posedge clk) begin
    square_re_6 <= POWER_W'(error_re_5 * error_re_5);
    square_im_6 <= POWER_W'(error_im_5 * error_im_5);
  end

  // Residual power
  logic [POWER_W-1:0] power_7;

  always_ff @(posedge clk) begin
    power_7 <= square_re_6 + square_im_6;
  end

  // Leading one of the residual
  lead_t lead_8;

  always_ff @(posedge clk) begin
    lead_8 <= lead_of(power_7);
  end

  // Residual against the other branch's decision
  // This path trails the own one by a cycle. Branch 0 takes branch 1's point
  // as it leaves the decision stage, and branch 1 takes branch 0's two cycles
  // after it did.
  scv_chan_val_t               h_3;
  logic signed   [POINT_W-1:0] point_re_3;
  logic signed   [POINT_W-1:0] point_im_3;
  logic signed   [POINT_W-1:0] point_re_4;
  logic signed   [POINT_W-1:0] point_im_4;
  logic signed   [POINT_W-1:0] other_re_3;
  logic signed   [POINT_W-1:0] other_im_3;
  logic signed   [   HA_W-1:0] cross_hr_pr_4;
  logic signed   [   HA_W-1:0] cross_hi_pi_4;
  logic signed   [   HA_W-1:0] cross_hr_pi_4;
  logic signed   [   HA_W-1:0] cross_hi_pr_4;

  assign other_re_3 = item_branch_q[3] ? point_re_4 : point_re_2;
  assign other_im_3 = item_branch_q[3] ? point_im_4 : point_im_2;

  always_ff @(posedge clk) begin
    h_3           <= h_2;
    point_re_3    <= point_re_2;
    point_im_3    <= point_im_2;
    point_re_4    <= point_re_3;
    point_im_4    <= point_im_3;
    cross_hr_pr_4 <= HA_W'(h_3.re) * HA_W'(other_re_3);
    cross_hi_pi_4 <= HA_W'(h_3.im) * HA_W'(other_im_3);
    cross_hr_pi_4 <= HA_W'(h_3.re) * HA_W'(other_im_3);
    cross_hi_pr_4 <= HA_W'(h_3.im) * HA_W'(other_re_3);
  end

  logic signed [ROUNDED_W-1:0] cross_yr_re_5;
  logic signed [ROUNDED_W-1:0] cross_yr_im_5;
  logic signed [       HA_W:0] cross_hd_re_5;
  logic signed [       HA_W:0] cross_hd_im_5;

  always_ff @(posedge clk) begin
    cross_yr_re_5 <= yr_re_4;
    cross_yr_im_5 <= yr_im_4;
    cross_hd_re_5 <= (HA_W + 1)'(cross_hr_pr_4) - (HA_W + 1)'(cross_hi_pi_4);
    cross_hd_im_5 <= (HA_W + 1)'(cross_hr_pi_4) + (HA_W + 1)'(cross_hi_pr_4);
  end

  logic signed [ERROR_W-1:0] cross_error_re_6;
  logic signed [ERROR_W-1:0] cross_error_im_6;
  logic        [POWER_W-1:0] cross_square_re_7;
  logic        [POWER_W-1:0] cross_square_im_7;
  logic        [POWER_W-1:0] cross_power_8;
  lead_t                     cross_lead_9;

  always_ff @(posedge clk) begin
    cross_error_re_6  <= ERROR_W'(cross_yr_re_5) - ERROR_W'(cross_hd_re_5);
    cross_error_im_6  <= ERROR_W'(cross_yr_im_5) - ERROR_W'(cross_hd_im_5);
    cross_square_re_7 <= POWER_W'(cross_error_re_6 * cross_error_re_6);
    cross_square_im_7 <= POWER_W'(cross_error_im_6 * cross_error_im_6);
    cross_power_8     <= cross_square_re_7 + cross_square_im_7;
    cross_lead_9      <= lead_of(cross_power_8);
  end

  // Own and other residual levels
  logic [STATE_W-1:0] own_9;
  logic [STATE_W-1:0] own_10;
  logic [STATE_W-1:0] own_11;
  logic [STATE_W-1:0] own_12;
  logic [STATE_W-1:0] cross_10;
  logic [STATE_W-1:0] cross_11;
  logic [STATE_W-1:0] cross_12;

  always_ff @(posedge clk) begin
    own_9    <= level_of(lead_8, item_q[8].scale_log);
    own_10   <= own_9;
    own_11   <= own_10;
    own_12   <= own_11;
    cross_10 <= level_of(cross_lead_9, item_q[9].scale_log);
    cross_11 <= cross_10;
    cross_12 <= cross_11;
  end

  // Deciding branch: the lower l - log2 |H|^2
  // The score is the own residual on the equalized grid. A cell moved by a
  // strong tone or lost in a deep fade lies anywhere within half a grid step
  // of its own point, while a clean cell stays within its noise. The branch
  // levels are left out on purpose, because they are measured against the
  // picks and would feed back into them from symbol to symbol. The pick is
  // taken when branch 1's score is in, with branch 0's a cycle older.
  logic signed [SCORE_W-1:0] score_10;
  logic signed [SCORE_W-1:0] score_11;
  logic                      blocked_10;
  logic                      blocked_11;
  logic                      no_channel_11;
  logic                      pick_12;

  always_ff @(posedge clk) begin
    score_10 <= SCORE_W'(own_9) - SCORE_W'(item_q[9].log_pow);
    blocked_10 <= item_q[9].barred;
    score_11 <= score_10;
    blocked_11 <= blocked_10;
    no_channel_11 <= item_q[10].no_channel;
    if (item_valid_q[10] && item_branch_q[10]) begin
      pick_12 <= !item_q[10].no_channel && (no_channel_11 || blocked_11 ||
          (!blocked_10 && (score_10 < score_11)));
    end
  end

  // Level measured against the deciding branch's point
  // A pilot's channel estimate is built from the pilot itself, so its residual
  // says nothing about the noise. Pilot cells keep their state, and when the
  // states start afresh they take the level last measured on a data or TPS
  // cell of the branch, the carrier just below in the symbol.
  logic signed [LEVEL_W-1:0] level_12;
  logic signed [LEVEL_W-1:0] level_13;
  logic signed [LEVEL_W-1:0] recent      [NUM_BRANCHES];
  logic                      pilot_12;
  logic                      branch_12;
  logic                      own_pick_12;

  assign pilot_12 = item_q[12].pilot;
  assign branch_12 = item_branch_q[12];
  assign own_pick_12 = item_q[12].init || (pick_12 == branch_12);
  assign level_12 = own_pick_12 ? LEVEL_W'(own_12) : LEVEL_W'(cross_12);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < int'(NUM_BRANCHES); b++) begin
        recent[b] <= '0;
      end
    end else if (item_valid_q[12] && !pilot_12) begin
      recent[branch_12] <= level_12;
    end
  end

  // Mean level of each branch over the measured cells of the symbol
  // The step is 2^-k, with k the bit length of the cells counted since the
  // first measured cell of the symbol. That is close to a plain average over
  // the whole symbol, so the levels held for the next symbol do not lean on
  // the last carriers of this one, and a symbol that starts afresh can weigh
  // its cells by its own means a few dozen cells in.
  logic        [NUM_BRANCHES-1:0][MEAN_W-1:0] mean_acc;
  logic                                       mean_fresh;
  logic                                       mean_restart;
  logic                                       mean_started;
  logic        [MEAN_COUNT_W-1:0]             mean_count;
  logic        [             3:0]             mean_step;
  logic signed [        MEAN_W:0]             mean_old;
  logic signed [        MEAN_W:0]             mean_delta;
  // The step never takes the mean below 0, so the sign bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [        MEAN_W:0]             mean_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mean_restart = mean_fresh || item_q[12].first;
  assign mean_old     = $signed({1'b0, mean_acc[branch_12]});
  assign mean_delta   = $signed({1'b0, MEAN_W'(level_12) << MEAN_SHIFT}) - mean_old;
  assign mean_next    = mean_old + (mean_delta >>> mean_step);

  always_comb begin
    mean_step = 4'(MEAN_SHIFT);
    for (int i = int'(MEAN_COUNT_W) - 1; i >= 0; i--) begin
      if (mean_count < MEAN_COUNT_W'(1 << i)) begin
        mean_step = 4'(i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_acc     <= '0;
      mean_fresh   <= 1'b0;
      mean_count   <= '0;
      mean_started <= 1'b0;
    end else begin
      if (symbol_start && symbol_init) begin
        mean_started <= 1'b0;
      end
      if (item_valid_q[12]) begin
        if (pilot_12) begin
          if (item_q[12].first) begin
            mean_fresh <= 1'b1;
          end
        end else begin
          if (mean_restart) begin
            mean_acc[branch_12] <= MEAN_W'(level_12) << MEAN_SHIFT;
          end else begin
            mean_acc[branch_12] <= MEAN_W'(mean_next);
          end
          if (branch_12) begin
            mean_fresh <= 1'b0;
            if (mean_restart) begin
              mean_count   <= MEAN_COUNT_W'(1);
              mean_started <= 1'b1;
            end else if (mean_count != '1) begin
              mean_count <= mean_count + 1'b1;
            end
          end
        end
      end
    end
  end

  // Branch levels, the lower one and each branch's excess over it
  logic [NUM_BRANCHES-1:0][STATE_W-1:0] mean_level;
  logic [NUM_BRANCHES-1:0][STATE_W-1:0] held_level;
  logic [     STATE_W-1:0]              mean_low;
  logic [     STATE_W-1:0]              held_low;

  always_comb begin
    for (int b = 0; b < int'(NUM_BRANCHES); b++) begin
      mean_level[b] = STATE_W'(mean_acc[b] >> MEAN_SHIFT);
    end
    mean_low = mean_level[0];
    held_low = held_level[0];
    for (int b = 1; b < int'(NUM_BRANCHES); b++) begin
      if (mean_level[b] < mean_low) begin
        mean_low = mean_level[b];
      end
      if (held_level[b] < held_low) begin
        held_low = held_level[b];
      end
    end
  end

  function automatic logic [STATE_W-1:0] past_dead(input logic [STATE_W-1:0] offset);
    return (offset > STATE_W'(LEVEL_DEAD)) ? offset - STATE_W'(LEVEL_DEAD) : '0;
  endfunction

  // A symbol that starts afresh takes the held offsets until enough cells
  // have restarted the means, and the live offsets from then on
  logic live_ready;

  assign live_ready = mean_started && (mean_count >= MEAN_COUNT_W'(LIVE_CELLS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_level   <= '0;
      held_offset  <= '0;
      fresh_offset <= '0;
      floor_level  <= '0;
    end else begin
      if (symbol_start) begin
        held_level <= mean_level;
      end
      for (int b = 0; b < int'(NUM_BRANCHES); b++) begin
        held_offset[b]  <= past_dead(held_level[b] - held_low);
        fresh_offset[b] <= live_ready ? past_dead(mean_level[b] - mean_low) : held_offset[b];
      end
      floor_level <= (32'(held_low) + FLOOR_MARGIN > STATE_MAX) ? STATE_W'(STATE_MAX)
          : held_low + STATE_W'(FLOOR_MARGIN);
    end
  end

  // Share of the state step, from the measurements the states hold
  // The share is 2^-s with s the bit length of the count, at most
  // noise_shift, and noise_shift once the count has saturated.
  logic [STEP_W-1:0] count_shift_12;
  logic [STEP_W-1:0] update_shift;

  always_comb begin
    count_shift_12 = noise_shift;
    if (item_q[12].count != '1) begin
      for (int i = int'(NOISE_COUNT_W); i >= 0; i--) begin
        if (32'(item_q[12].count) < (1 << i) && STEP_W'(i) < noise_shift) begin
          count_shift_12 = STEP_W'(i);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    update_shift <= count_shift_12;
  end

  always_ff @(posedge clk) begin
    level_13 <= pilot_12 ? recent[branch_12] : level_12;
  end

  // Move the average, or start it; the word is written with branch 1
  logic        [ NUM_BRANCHES-1:0][STATE_W-1:0] state_14;
  logic        [NOISE_COUNT_W-1:0]              count_14;
  logic                                         branch_13;
  logic signed [        LEVEL_W:0]              delta_13;
  logic signed [        LEVEL_W:0]              step_13;
  logic        [      STATE_W-1:0]              new_13;

  assign branch_13 = item_branch_q[13];
  assign delta_13 = (LEVEL_W + 1)'(level_13) - (LEVEL_W + 1)'({1'b0, item_q[13].old});
  assign step_13   = (update_shift == '0) ? delta_13 :
      (delta_13 + ((LEVEL_W + 1)'(1) <<< (update_shift - STEP_W'(1)))) >>> update_shift;

  always_comb begin
    if (item_q[13].init) begin
      new_13 = STATE_W'(level_13);
    end else if (item_q[13].pilot) begin
      new_13 = item_q[13].old;
    end else begin
      new_13 = STATE_W'((LEVEL_W + 1)'({1'b0, item_q[13].old}) + step_13);
    end
  end

  always_ff @(posedge clk) begin
    if (item_valid_q[13]) begin
      state_14[branch_13] <= new_13;
    end
  end

  // Measurements held, counted once per carrier
  always_ff @(posedge clk) begin
    if (item_valid_q[13] && branch_13) begin
      if (item_q[13].init) begin
        count_14 <= NOISE_COUNT_W'(1);
      end else if (item_q[13].pilot || item_q[13].count == '1) begin
        count_14 <= item_q[13].count;
      end else begin
        count_14 <= item_q[13].count + 1'b1;
      end
    end
  end

  // Mean of the new states of each branch, with the steps of the mean level
  // The rise of a carrier is taken against it rather than against the mean
  // level, because the states follow a change of the noise only by their share
  // per symbol. A level that moved at once would make every carrier of a
  // branch whose noise has just fallen look risen.
  logic        [             3:0]              mean_step_13;
  logic        [             3:0]              mean_step_14;
  logic                                        mean_restart_13;
  logic                                        mean_restart_14;
  logic        [NUM_BRANCHES-1:0][ MEAN_W-1:0] state_acc;
  logic        [NUM_BRANCHES-1:0][STATE_W-1:0] state_level;
  logic                                        branch_14;
  logic signed [        MEAN_W:0]              state_old;
  logic signed [        MEAN_W:0]              state_delta;
  // The step never takes the mean below 0, so the sign bit is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [        MEAN_W:0]              state_next;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    mean_step_13    <= mean_step;
    mean_step_14    <= mean_step_13;
    mean_restart_13 <= mean_restart;
    mean_restart_14 <= mean_restart_13;
  end

  assign branch_14   = item_branch_q[14];
  assign state_old   = $signed({1'b0, state_acc[branch_14]});
  assign state_delta = $signed({1'b0, MEAN_W'(state_14[branch_14]) << MEAN_SHIFT}) - state_old;
  assign state_next  = state_old + (state_delta >>> mean_step_14);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_acc <= '0;
    end else if (item_valid_q[14] && !item_q[14].pilot) begin
      if (mean_restart_14) begin
        state_acc[branch_14] <= MEAN_W'(state_14[branch_14]) << MEAN_SHIFT;
      end else begin
        state_acc[branch_14] <= MEAN_W'(state_next);
      end
    end
  end

  always_comb begin
    for (int b = 0; b < int'(NUM_BRANCHES); b++) begin
      state_level[b] = STATE_W'(state_acc[b] >> MEAN_SHIFT);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_state_level <= '0;
    end else if (symbol_start) begin
      held_state_level <= state_level;
    end
  end

  assign write_valid = item_valid_q[14] && item_branch_q[14];
  assign write_addr  = item_q[14].carrier;
  assign ram_wdata   = {count_14, state_14};
  assign writing     = write_valid;
  assign busy        = (|valid_q) || second || (|item_valid_q);

  // The state is usable once a whole symbol has been written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready <= 1'b0;
    end else if (write_valid && item_q[14].last) begin
      ready <= 1'b1;
    end else if (capture_valid && capture_init && capture_hdr.first) begin
      ready <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(lookup_valid && write_valid));

  a_pick_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    item_valid_q[10] && item_branch_q[10] |-> item_valid_q[11] && !item_branch_q[11]);

  a_capture_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) capture_valid |-> !valid_q[1]);

  a_lower_branch :
  assert property (@(posedge clk) disable iff (!rst_n)
    (held_offset[0] == '0) || (held_offset[1] == '0));

  a_fresh_held :
  assert property (@(posedge clk) disable iff (!rst_n) !mean_started |=> fresh_offset == $past(
      held_offset
  ));

  a_count_written :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> count_14 != '0);

  a_lookup_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_valid |-> 32'(lookup_carrier) < DEPTH);
`endif

endmodule
