// Per-carrier noise tracking of both branches
//
// The state of every carrier is the log2 of its residual power per branch, in
// 1/128 steps, held in one single-port RAM word per carrier. The equalizer
// reads a carrier's word when the cell enters and pushes the cell into a small
// FIFO. Once its equalized value is known we decide the sent point, measure
// |Y_b - H_b d|^2 on every branch and move the state by 2^-noise_shift of the
// difference of the logs, then write the word back.
module scv_eq_noise
  import scv_pkg::*;
  import scv_eq_noise_pkg::*;
#(
    parameter  int unsigned STATE_W = 12,
    parameter  int unsigned DEPTH   = CARRIERS_8K,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic          [             3:0]              noise_shift,
    // Lookup, one cycle after the cell is taken
    input  logic                                          lookup_valid,
    input  logic          [   CARRIER_W-1:0]              lookup_carrier,
    output logic          [NUM_BRANCHES-1:0][STATE_W-1:0] state,
    // Cell capture, two cycles after the lookup
    input  logic                                          capture_valid,
    input  scv_cell_val_t [NUM_BRANCHES-1:0]              capture_y,
    input  scv_chan_val_t [NUM_BRANCHES-1:0]              capture_h,
    // The tag is read for the constellation only
    /* verilator lint_off UNUSEDSIGNAL */
    input  scv_cell_hdr_t                                 capture_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                          capture_init,
    // Equalized cell, in capture order
    input  logic                                          decide_valid,
    input  scv_eq_val_t                                   decide_x,
    output logic                                          ready,
    output logic                                          busy,
    output logic                                          write_next,
    // Level below which states weigh 1, frozen at each symbol start
    input  logic                                          symbol_start,
    output logic          [     STATE_W-1:0]              floor_level
);

  localparam int unsigned SCALE_W = 12;
  localparam int unsigned GRID_W = EQ_W + SCALE_W;
  localparam int unsigned GRID_FRAC = EQ_FRAC + 8;
  localparam int unsigned POINT_W = 5;
  localparam int unsigned SCALED_W = CELL_W + SCALE_W;
  localparam int unsigned ROUNDED_W = SCALED_W - 8;
  localparam int unsigned HA_W = CHAN_W + POINT_W;
  localparam int unsigned ERROR_W = HA_W + 2;
  localparam int unsigned POWER_W = 2 * ERROR_W;
  localparam int unsigned POS_W = $clog2(POWER_W);
  localparam int unsigned LEVEL_W = POS_W + NOISE_FRAC + 2;
  localparam int unsigned STAGES = 2;
  localparam int unsigned ITEM_STAGES = 10;
  localparam int unsigned PENDING_DEPTH = 8;
  localparam int signed STATE_MAX = (1 << STATE_W) - 1;
  // The branch mean moves by 2^-8 per measured cell. States up to FLOOR_MARGIN
  // (12 dB) above the higher branch mean weigh 1, so the scatter of single
  // measurements in plain noise does not reach the weights or CSI.
  localparam int unsigned MEAN_SHIFT = 8;
  localparam int unsigned MEAN_W = STATE_W + MEAN_SHIFT;
  localparam int unsigned FLOOR_MARGIN = 4 << NOISE_FRAC;

  typedef struct packed {
    scv_cell_val_t [NUM_BRANCHES-1:0]     y;
    scv_chan_val_t [NUM_BRANCHES-1:0]     h;
    logic [NUM_BRANCHES-1:0][STATE_W-1:0] state;
    logic [ADDR_W-1:0]                    carrier;
    scv_cell_type_e                       kind;
    logic                                 ref_bit;
    scv_const_e                           constel;
    scv_alpha_e                           alpha;
    logic                                 init;
    logic                                 first;
    logic                                 last;
  } pending_t;

  // Grid scale sqrt(mean power) in Q4.8 and 128 log2 of its square, per cell kind
  function automatic logic [SCALE_W-1:0] grid_scale(
      input scv_cell_type_e kind, input scv_const_e constel, input scv_alpha_e alpha);
    if (kind == CELL_SP || kind == CELL_CP) begin
      return 12'd768;
    end else if (kind == CELL_TPS) begin
      return 12'd256;
    end
    case (constel)
      CONST_QPSK: return 12'd362;
      CONST_QAM16: begin
        case (alpha)
          ALPHA_2: return 12'd1145;
          ALPHA_4: return 12'd1846;
          default: return 12'd810;
        endcase
      end
      default: begin
        case (alpha)
          ALPHA_2: return 12'd1983;
          ALPHA_4: return 12'd2660;
          default: return 12'd1659;
        endcase
      end
    endcase
  endfunction

  function automatic logic [9:0] scale_log(input scv_cell_type_e kind, input scv_const_e constel,
                                           input scv_alpha_e alpha);
    if (kind == CELL_SP || kind == CELL_CP) begin
      return 10'd406;
    end else if (kind == CELL_TPS) begin
      return 10'd0;
    end
    case (constel)
      CONST_QPSK: return 10'd128;
      CONST_QAM16: begin
        case (alpha)
          ALPHA_2: return 10'd553;
          ALPHA_4: return 10'd730;
          default: return 10'd425;
        endcase
      end
      default: begin
        case (alpha)
          ALPHA_2: return 10'd756;
          ALPHA_4: return 10'd865;
          default: return 10'd690;
        endcase
      end
    endcase
  endfunction

  // Nearest level alpha + 2 j of one grid coordinate, with its sign
  function automatic logic signed [POINT_W-1:0] nearest(
      input logic signed [GRID_W-1:0] coord, input logic [2:0] alpha, input scv_const_e constel);
    logic signed [   GRID_W:0] offset;
    logic signed [   GRID_W:0] step;
    logic        [        1:0] top;
    logic        [        1:0] ring;
    logic signed [POINT_W-1:0] level;
    offset = (coord < 0) ? -(GRID_W + 1)'(coord) : (GRID_W + 1)'(coord);
    offset = offset - ((GRID_W + 1)'(alpha - 3'd1) <<< GRID_FRAC);
    step   = offset >>> (GRID_FRAC + 1);
    top    = (constel == CONST_QAM64) ? 2'd3 : (constel == CONST_QAM16) ? 2'd1 : 2'd0;
    if (step < 0) begin
      ring = 2'd0;
    end else if (step > (GRID_W + 1)'(top)) begin
      ring = top;
    end else begin
      ring = 2'(step);
    end
    level = POINT_W'(alpha) + POINT_W'({ring, 1'b0});
    return (coord < 0) ? -level : level;
  endfunction

  // State RAM, one word per carrier with both branches
  logic                                 ram_en;
  logic                                 ram_we;
  logic [      ADDR_W-1:0]              ram_addr;
  logic [NUM_BRANCHES-1:0][STATE_W-1:0] ram_wdata;
  logic                                 write_valid;
  logic [      ADDR_W-1:0]              write_addr;

  assign ram_en   = lookup_valid || write_valid;
  assign ram_we   = write_valid;
  assign ram_addr = write_valid ? write_addr : ADDR_W'(lookup_carrier);

  scv_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(NUM_BRANCHES * STATE_W)
  ) u_state_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(state)
  );

  // Cells waiting for their equalized value
  pending_t                               pending_in;
  pending_t                               pending;
  logic                                   pending_empty;
  logic                                   pending_full;
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [$clog2(PENDING_DEPTH+1)-1:0] pending_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    pending_in.y       = capture_y;
    pending_in.h       = capture_h;
    pending_in.state   = state;
    pending_in.carrier = ADDR_W'(capture_hdr.carrier);
    pending_in.kind    = capture_hdr.kind;
    pending_in.ref_bit = capture_hdr.ref_bit;
    pending_in.constel = capture_hdr.tag.cfg.constel;
    pending_in.alpha   = capture_hdr.tag.cfg.alpha;
    pending_in.init    = capture_init;
    pending_in.first   = capture_hdr.first;
    pending_in.last    = capture_hdr.last;
  end

  scv_fifo #(
      .data_t(pending_t),
      .DEPTH (PENDING_DEPTH)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (capture_valid),
      .push_data(pending_in),
      .pop      (decide_valid),
      .head     (pending),
      .empty    (pending_empty),
      .full     (pending_full),
      .count    (pending_count)
  );

  logic [STAGES:1] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], decide_valid};
    end
  end

  // Grid coordinates
  pending_t                  cell_1;
  logic signed [ GRID_W-1:0] u_re_1;
  logic signed [ GRID_W-1:0] u_im_1;
  logic        [SCALE_W-1:0] scale;

  assign scale = grid_scale(pending.kind, pending.constel, pending.alpha);

  always_ff @(posedge clk) begin
    cell_1 <= pending;
    u_re_1 <= GRID_W'(decide_x.re) * GRID_W'($signed({1'b0, scale}));
    u_im_1 <= GRID_W'(decide_x.im) * GRID_W'($signed({1'b0, scale}));
  end

  // Decision, or the known pilot value
  pending_t                  cell_2;
  logic signed [POINT_W-1:0] point_re_2;
  logic signed [POINT_W-1:0] point_im_2;
  logic        [SCALE_W-1:0] scale_2;
  logic        [        9:0] scale_log_2;

  always_ff @(posedge clk) begin
    cell_2      <= cell_1;
    scale_2     <= grid_scale(cell_1.kind, cell_1.constel, cell_1.alpha);
    scale_log_2 <= scale_log(cell_1.kind, cell_1.constel, cell_1.alpha);
    case (cell_1.kind)
      CELL_SP, CELL_CP: begin
        point_re_2 <= cell_1.ref_bit ? -POINT_W'(4) : POINT_W'(4);
        point_im_2 <= '0;
      end
      CELL_TPS: begin
        point_re_2 <= (u_re_1 < 0) ? -POINT_W'(1) : POINT_W'(1);
        point_im_2 <= '0;
      end
      default: begin
        point_re_2 <= nearest(u_re_1, alpha_value(cell_1.constel, cell_1.alpha), cell_1.constel);
        point_im_2 <= nearest(u_im_1, alpha_value(cell_1.constel, cell_1.alpha), cell_1.constel);
      end
    endcase
  end

  // Branch items
  // Cells arrive at least two cycles apart, so the branches go through the
  // residual and average stages one after the other on one set of multipliers.
  // Branch 0 follows the decision at once and branch 1 a cycle later.
  pending_t                    held_cell;
  logic signed   [POINT_W-1:0] held_point_re;
  logic signed   [POINT_W-1:0] held_point_im;
  logic          [SCALE_W-1:0] held_scale;
  logic          [        9:0] held_scale_log;
  logic                        second;
  logic                        item_valid;
  logic                        item_branch;
  pending_t                    item_cell;
  logic signed   [POINT_W-1:0] item_point_re;
  logic signed   [POINT_W-1:0] item_point_im;
  logic          [SCALE_W-1:0] item_scale;
  logic          [        9:0] item_scale_log;
  scv_cell_val_t               item_y;
  scv_chan_val_t               item_h;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second <= 1'b0;
    end else begin
      second <= valid_q[2];
    end
  end

  always_ff @(posedge clk) begin
    held_cell      <= cell_2;
    held_point_re  <= point_re_2;
    held_point_im  <= point_im_2;
    held_scale     <= scale_2;
    held_scale_log <= scale_log_2;
  end

  assign item_valid     = valid_q[2] || second;
  assign item_branch    = second;
  assign item_cell      = second ? held_cell : cell_2;
  assign item_point_re  = second ? held_point_re : point_re_2;
  assign item_point_im  = second ? held_point_im : point_im_2;
  assign item_scale     = second ? held_scale : scale_2;
  assign item_scale_log = second ? held_scale_log : scale_log_2;
  assign item_y         = item_cell.y[item_branch];
  assign item_h         = item_cell.h[item_branch];

  logic [ITEM_STAGES:3] item_valid_q;
  logic [ITEM_STAGES:3] item_branch_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_q <= '0;
    end else begin
      item_valid_q <= {item_valid_q[ITEM_STAGES-1:3], item_valid};
    end
  end

  always_ff @(posedge clk) begin
    item_branch_q <= {item_branch_q[ITEM_STAGES-1:3], item_branch};
  end

  // Scaled cell and channel times point
  logic signed [SCALED_W-1:0] y_re_3;
  logic signed [SCALED_W-1:0] y_im_3;
  logic signed [    HA_W-1:0] hr_pr_3;
  logic signed [    HA_W-1:0] hi_pi_3;
  logic signed [    HA_W-1:0] hr_pi_3;
  logic signed [    HA_W-1:0] hi_pr_3;
  pending_t                   cell_3;
  logic        [         9:0] scale_log_3;

  always_ff @(posedge clk) begin
    y_re_3      <= SCALED_W'(item_y.re) * SCALED_W'($signed({1'b0, item_scale}));
    y_im_3      <= SCALED_W'(item_y.im) * SCALED_W'($signed({1'b0, item_scale}));
    hr_pr_3     <= HA_W'(item_h.re) * HA_W'(item_point_re);
    hi_pi_3     <= HA_W'(item_h.im) * HA_W'(item_point_im);
    hr_pi_3     <= HA_W'(item_h.re) * HA_W'(item_point_im);
    hi_pr_3     <= HA_W'(item_h.im) * HA_W'(item_point_re);
    cell_3      <= item_cell;
    scale_log_3 <= item_scale_log;
  end

  // Round the scaled cell, form H d
  logic signed [ROUNDED_W-1:0] yr_re_4;
  logic signed [ROUNDED_W-1:0] yr_im_4;
  logic signed [       HA_W:0] hd_re_4;
  logic signed [       HA_W:0] hd_im_4;
  pending_t                    cell_4;
  logic        [          9:0] scale_log_4;

  always_ff @(posedge clk) begin
    yr_re_4     <= ROUNDED_W'((y_re_3 + SCALED_W'(128)) >>> 8);
    yr_im_4     <= ROUNDED_W'((y_im_3 + SCALED_W'(128)) >>> 8);
    hd_re_4     <= (HA_W + 1)'(hr_pr_3) - (HA_W + 1)'(hi_pi_3);
    hd_im_4     <= (HA_W + 1)'(hr_pi_3) + (HA_W + 1)'(hi_pr_3);
    cell_4      <= cell_3;
    scale_log_4 <= scale_log_3;
  end

  // Residual
  logic signed [ERROR_W-1:0] error_re_5;
  logic signed [ERROR_W-1:0] error_im_5;
  pending_t                  cell_5;
  logic        [        9:0] scale_log_5;

  always_ff @(posedge clk) begin
    error_re_5  <= ERROR_W'(yr_re_4) - ERROR_W'(hd_re_4);
    error_im_5  <= ERROR_W'(yr_im_4) - ERROR_W'(hd_im_4);
    cell_5      <= cell_4;
    scale_log_5 <= scale_log_4;
  end

  // Squares
  logic     [POWER_W-1:0] square_re_6;
  logic     [POWER_W-1:0] square_im_6;
  pending_t               cell_6;
  logic     [        9:0] scale_log_6;

  always_ff @(posedge clk) begin
    square_re_6 <= POWER_W'(error_re_5 * error_re_5);
    square_im_6 <= POWER_W'(error_im_5 * error_im_5);
    cell_6      <= cell_5;
    scale_log_6 <= scale_log_5;
  end

  // Residual power
  logic     [POWER_W-1:0] power_7;
  pending_t               cell_7;
  logic     [        9:0] scale_log_7;

  always_ff @(posedge clk) begin
    power_7     <= square_re_6 + square_im_6;
    cell_7      <= cell_6;
    scale_log_7 <= scale_log_6;
  end

  // Leading one and the seven bits below it
  logic     [     POS_W-1:0] position_8;
  logic     [NOISE_FRAC-1:0] index_8;
  logic                      zero_8;
  pending_t                  cell_8;
  logic     [           9:0] scale_log_8;

  always_ff @(posedge clk) begin
    logic [POS_W-1:0] top;
    // Only the bits below the leading one are kept
    /* verilator lint_off UNUSEDSIGNAL */
    logic [POWER_W+NOISE_FRAC-1:0] aligned;
    /* verilator lint_on UNUSEDSIGNAL */
    top = '0;
    for (int i = 0; i < int'(POWER_W); i++) begin
      if (power_7[i]) begin
        top = POS_W'(i);
      end
    end
    aligned = (POWER_W + NOISE_FRAC)'(power_7) << (NOISE_FRAC + POWER_W - 1 - 32'(top));
    position_8  <= top;
    index_8     <= aligned[POWER_W+NOISE_FRAC-2-:NOISE_FRAC];
    zero_8      <= (power_7 == '0);
    cell_8      <= cell_7;
    scale_log_8 <= scale_log_7;
  end

  // Log2 of the residual in cell units
  // A pilot's channel estimate is built from the pilot itself, so its residual
  // says nothing about the noise. Pilot cells keep their state, and when the
  // states start afresh they take the level last measured on a data or TPS
  // cell of the branch, the carrier just below in the symbol.
  logic signed [LEVEL_W-1:0] level_8;
  logic signed [LEVEL_W-1:0] level_9;
  logic signed [LEVEL_W-1:0] recent   [NUM_BRANCHES];
  logic                      pilot_8;
  logic                      pilot_9;
  logic                      branch_8;
  // The cell values are spent by now, only state, carrier and flags go on
  /* verilator lint_off UNUSEDSIGNAL */
  pending_t                  cell_9;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pilot_8  = (cell_8.kind == CELL_SP) || (cell_8.kind == CELL_CP);
  assign branch_8 = item_branch_q[8];

  always_comb begin
    logic signed [LEVEL_W-1:0] level;
    level = (LEVEL_W'(position_8) <<< NOISE_FRAC) + LEVEL_W'(NOISE_LOG2[index_8])
        - LEVEL_W'(scale_log_8);
    if (zero_8 || level < 0) begin
      level_8 = '0;
    end else if (level > LEVEL_W'(STATE_MAX)) begin
      level_8 = LEVEL_W'(STATE_MAX);
    end else begin
      level_8 = level;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < int'(NUM_BRANCHES); b++) begin
        recent[b] <= '0;
      end
    end else if (item_valid_q[8] && !pilot_8) begin
      recent[branch_8] <= level_8;
    end
  end

  // Mean level of each branch over the measured cells, restarted by the first
  // measured cell of a symbol that starts afresh
  logic [NUM_BRANCHES-1:0][MEAN_W-1:0] mean_acc;
  logic                                mean_fresh;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_acc   <= '0;
      mean_fresh <= 1'b0;
    end else if (item_valid_q[8]) begin
      if (pilot_8) begin
        if (cell_8.first && cell_8.init) begin
          mean_fresh <= 1'b1;
        end
      end else begin
        if (branch_8) begin
          mean_fresh <= 1'b0;
        end
        if (mean_fresh || (cell_8.first && cell_8.init)) begin
          mean_acc[branch_8] <= MEAN_W'(level_8) << MEAN_SHIFT;
        end else begin
          mean_acc[branch_8] <= mean_acc[branch_8] + MEAN_W'(level_8)
              - (mean_acc[branch_8] >> MEAN_SHIFT);
        end
      end
    end
  end

  // The floor is common to the branches, the higher mean plus the margin
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_level <= '0;
    end else if (symbol_start) begin
      logic [MEAN_W-MEAN_SHIFT:0] raised;
      raised = '0;
      for (int b = 0; b < int'(NUM_BRANCHES); b++) begin
        logic [MEAN_W-MEAN_SHIFT:0] mean;
        mean = (MEAN_W - MEAN_SHIFT + 1)'(mean_acc[b] >> MEAN_SHIFT)
            + (MEAN_W - MEAN_SHIFT + 1)'(FLOOR_MARGIN);
        if (mean > raised) begin
          raised = mean;
        end
      end
      floor_level <= (32'(raised) > STATE_MAX) ? STATE_W'(STATE_MAX) : STATE_W'(raised);
    end
  end

  always_ff @(posedge clk) begin
    level_9 <= pilot_8 ? recent[branch_8] : level_8;
    cell_9  <= cell_8;
    pilot_9 <= pilot_8;
  end

  // Move the average, or start it; the word is written with branch 1
  logic        [NUM_BRANCHES-1:0][STATE_W-1:0] state_10;
  logic        [      ADDR_W-1:0]              carrier_10;
  logic                                        last_10;
  logic                                        branch_9;
  logic        [     STATE_W-1:0]              old_9;
  logic signed [       LEVEL_W:0]              delta_9;
  logic signed [       LEVEL_W:0]              step_9;
  logic        [     STATE_W-1:0]              new_9;

  assign branch_9 = item_branch_q[9];
  assign old_9 = cell_9.state[branch_9];
  assign delta_9 = (LEVEL_W + 1)'(level_9) - (LEVEL_W + 1)'({1'b0, old_9});
  assign step_9   = (noise_shift == '0) ? delta_9 :
      (delta_9 + ((LEVEL_W + 1)'(1) <<< (noise_shift - 4'd1))) >>> noise_shift;

  always_comb begin
    if (cell_9.init) begin
      new_9 = STATE_W'(level_9);
    end else if (pilot_9) begin
      new_9 = old_9;
    end else begin
      new_9 = STATE_W'((LEVEL_W + 1)'({1'b0, old_9}) + step_9);
    end
  end

  always_ff @(posedge clk) begin
    if (item_valid_q[9]) begin
      state_10[branch_9] <= new_9;
    end
    carrier_10 <= cell_9.carrier;
    last_10    <= cell_9.last;
  end

  assign write_valid = item_valid_q[ITEM_STAGES] && item_branch_q[ITEM_STAGES];
  assign write_addr  = carrier_10;
  assign ram_wdata   = state_10;
  assign write_next  = item_valid_q[ITEM_STAGES-1] && item_branch_q[ITEM_STAGES-1];
  assign busy        = !pending_empty || (|valid_q) || second || (|item_valid_q);

  // The state is usable once a whole symbol has been written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready <= 1'b0;
    end else if (write_valid && last_10) begin
      ready <= 1'b1;
    end else if (capture_valid && capture_init && capture_hdr.first) begin
      ready <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(lookup_valid && write_valid));

  a_pending_room :
  assert property (@(posedge clk) disable iff (!rst_n) capture_valid |-> !pending_full);

  a_pending_held :
  assert property (@(posedge clk) disable iff (!rst_n) decide_valid |-> !pending_empty);

  a_lookup_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    lookup_valid |-> 32'(lookup_carrier) < DEPTH);
`endif

endmodule
