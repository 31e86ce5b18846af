// Impulse refill between the channel estimator and the equalizer
//
// A symbol whose window had blanked instants is held in a one-symbol buffer.
// The first pass decides every cell from both branches and sums, for every
// instant, the rebuilt time sample of each branch blanked there. The second pass
// adds each sample's share back to every cell. Symbols without instants, or with
// more than REFILL_MAX, pass straight through once the buffer is empty.
module scv_refill
  import scv_pkg::*;
  import scv_refill_pkg::*;
  import scv_sine_pkg::SINE_W;
#(
    parameter type chcell_t = scv_chcell_t,
    parameter type blank_rec_t = scv_blank_rec_t,
    parameter int unsigned LIST_DEPTH = 512
) (
    input  logic             clk,
    input  logic             rst_n,
    // Only the input format is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  scv_cfg_t         cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             flush,
    input  logic             blank_valid,
    output logic             blank_ready,
    input  blank_rec_t       blank_rec,
    input  logic             in_valid,
    output logic             in_ready,
    input  chcell_t          in_cell,
    output logic             out_valid,
    input  logic             out_ready,
    output chcell_t          out_cell,
    output logic       [1:0] busy_modes
);

  localparam int unsigned V_DEPTH = 2;
  localparam int unsigned E_DEPTH = 2;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned CREDIT_W = 3;
  localparam int unsigned DECIDE_INTERVAL = 12;
  localparam int unsigned SPACING_W = $clog2(DECIDE_INTERVAL);
  localparam int unsigned RING_READ_AGE = 5;
  localparam int unsigned RING_GO_AGE = RING_READ_AGE + 3;
  localparam int unsigned AGE_W = $clog2(RING_GO_AGE + 1);
  localparam int unsigned COUNT_W = CARRIER_W + 1;
  localparam int unsigned TAU_W = WIN_OFS_W + 10;
  localparam int unsigned BUF_AW = $clog2(CARRIERS_8K);

  typedef struct packed {
    scv_cell_val_t [NUM_BRANCHES-1:0] y;
    scv_chan_val_t [NUM_BRANCHES-1:0] h;
    logic [CARRIER_W-1:0]             carrier;
    scv_cell_type_e                   kind;
    logic                             ref_bit;
    logic                             grid;
    logic                             first;
    logic                             last;
    logic                             last_data;
  } entry_t;

  typedef struct packed {
    v_t [NUM_BRANCHES-1:0] re;
    v_t [NUM_BRANCHES-1:0] im;
  } v_pair_t;

  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_LOOKUP  = 3'd1,
    ST_DECIDE  = 3'd2,
    ST_PAD     = 3'd3,
    ST_THROUGH = 3'd4,
    ST_RUN     = 3'd5
  } state_e;

  typedef enum logic [2:0] {
    PH_SUM    = 3'd0,
    PH_SCALE  = 3'd1,
    PH_MIRROR = 3'd2,
    PH_SPREAD = 3'd3,
    PH_END    = 3'd4
  } phase_e;

  state_e     state;
  phase_e     phase;
  scv_tag_t   tag_q;
  logic       low_if;
  logic       mode_8k;

  // Record queue
  blank_rec_t head;
  logic       head_valid;
  logic       list_empty;
  logic       list_pop;

  scv_refill_list #(
      .rec_t(blank_rec_t),
      .DEPTH(LIST_DEPTH)
  ) u_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (flush),
      .push_valid(blank_valid),
      .push_ready(blank_ready),
      .push_rec  (blank_rec),
      .pop       (list_pop),
      .head      (head),
      .head_valid(head_valid),
      .empty     (list_empty)
  );

  // Lookup of the symbol's list
  logic signed [SYM_CNT_W-1:0] age;
  logic                        head_ours;
  logic                        head_stale;
  logic                        take_instant;

  assign age = SYM_CNT_W'(head.count - tag_q.count);
  assign head_ours = head_valid && (age == '0);
  assign head_stale = head_valid && age[SYM_CNT_W-1];
  assign list_pop = (state == ST_LOOKUP) && (head_stale || head_ours);
  assign take_instant = (state == ST_LOOKUP) && head_ours && head.instant;

  logic                            overflow;
  logic  [    JOB_W-1:0]           jobs;
  logic  [          1:0]           lane_next;
  logic  [NUM_LANES-1:0][SLOT_W:0] loaded;
  logic  [NUM_LANES-1:0]           lane_load;
  item_t                           load_item;
  logic                            room;

  assign room = 32'(jobs) < REFILL_MAX;

  // Phase step per carrier: (position + ramp offset) / N in turns
  always_comb begin
    logic [TURN_W-1:0] offset;
    offset             = TURN_W'({head.position, 4'b0}) + TURN_W'(TAU_W'(tag_q.win_offset) <<< 10);
    load_item          = '0;
    load_item.valid    = (state == ST_LOOKUP);
    load_item.branches = head.branches;
    load_item.mix      = head.phase;
    load_item.step     = mode_8k ? (offset << (14 - FFT_LOG2_8K)) : (offset << (14 - FFT_LOG2_2K));
  end

  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_load[l] = (take_instant && room && (32'(lane_next) == l))
          || ((state == ST_PAD) && (32'(loaded[l]) < SLOTS));
    end
  end

  // Buffer, written at the input's pace and read by both passes
  logic                   ram_en;
  logic                   ram_we;
  logic   [   BUF_AW-1:0] ram_addr;
  entry_t                 ram_wdata;
  entry_t                 ram_rdata;
  logic   [          1:0] read_pipe;
  logic   [          1:0] read_second;
  logic                   accept;
  logic                   ram_second;
  logic                   total_known;
  logic   [  COUNT_W-1:0] written;
  logic   [  COUNT_W-1:0] total;
  logic   [  COUNT_W-1:0] fetched;
  logic                   second_fetch;
  logic                   want_read;
  logic   [ CREDIT_W-1:0] v_credit;
  logic   [ CREDIT_W-1:0] e_credit;
  logic   [SPACING_W-1:0] decide_wait;

  scv_ram_sp #(
      .DEPTH(CARRIERS_8K),
      .WIDTH($bits(entry_t))
  ) u_buffer (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign accept = in_valid && in_ready;
  assign want_read = (state == ST_RUN) && (second_fetch
      ? ((fetched < total) && (32'(e_credit) < E_DEPTH))
      : ((fetched < written) && (32'(v_credit) < V_DEPTH) && (phase == PH_SUM)
         && (decide_wait == '0)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_en      <= 1'b0;
      ram_we      <= 1'b0;
      ram_addr    <= '0;
      ram_second  <= 1'b0;
      read_pipe   <= '0;
      read_second <= '0;
    end else begin
      ram_en      <= (accept && (state == ST_RUN)) || want_read;
      ram_we      <= accept && (state == ST_RUN);
      ram_addr    <= (accept && (state == ST_RUN)) ? BUF_AW'(written) : BUF_AW'(fetched);
      read_pipe   <= {read_pipe[0], ram_en && !ram_we};
      ram_second  <= second_fetch;
      read_second <= {read_second[0], ram_second};
    end
  end

  always_ff @(posedge clk) begin
    ram_wdata <= '{
        y: in_cell.y,
        h: in_cell.h,
        carrier: in_cell.hdr.carrier,
        kind: in_cell.hdr.kind,
        ref_bit: in_cell.hdr.ref_bit,
        grid: in_cell.hdr.grid,
        first: in_cell.hdr.first,
        last: in_cell.hdr.last,
        last_data: in_cell.hdr.last_data
    };
  end

  // First decision and H X
  logic    v_valid;
  v_pair_t v_new;
  v_pair_t v_head;
  logic    v_empty;
  logic    v_full;
  logic    v_pop;
  logic [$clog2(V_DEPTH+1)-1:0] v_count;

  scv_refill_decide #(
      .V_W     (V_W),
      .INTERVAL(DECIDE_INTERVAL)
  ) u_decide (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (read_pipe[1] && !read_second[1]),
      .in_y      (ram_rdata.y),
      .in_h      (ram_rdata.h),
      .in_kind   (ram_rdata.kind),
      .in_ref_bit(ram_rdata.ref_bit),
      .constel   (tag_q.cfg.constel),
      .alpha     (tag_q.cfg.alpha),
      .out_valid (v_valid),
      .out_v_re  (v_new.re),
      .out_v_im  (v_new.im)
  );

  scv_fifo #(
      .data_t(v_pair_t),
      .DEPTH (V_DEPTH)
  ) u_v_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (v_valid),
      .push_data(v_new),
      .pop      (v_pop),
      .head     (v_head),
      .empty    (v_empty),
      .full     (v_full),
      .count    (v_count)
  );

  // Cells waiting for their correction
  entry_t                         e_head;
  logic                           e_empty;
  logic                           e_full;
  logic                           e_pop;
  logic   [$clog2(E_DEPTH+1)-1:0] e_count;

  scv_fifo #(
      .data_t(entry_t),
      .DEPTH (E_DEPTH)
  ) u_e_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (read_pipe[1] && read_second[1]),
      .push_data(ram_rdata),
      .pop      (e_pop),
      .head     (e_head),
      .empty    (e_empty),
      .full     (e_full),
      .count    (e_count)
  );

  // Trips of the ring
  logic    [             SLOT_W-1:0] slot;
  logic    [              AGE_W-1:0] run_age;
  logic                              ring_read;
  logic                              go;
  trip_e                             trip_now;
  trip_e                             trip_q;
  logic    [            COUNT_W-1:0] trips;
  logic    [                    1:0] spread_pending;
  logic    [            COUNT_W-1:0] pushed;
  logic                              out_push_corr;
  logic    [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic    [                    1:0] v_take;
  v_pair_t                           v_stage;
  v_sum_t  [       NUM_BRANCHES-1:0] v_sum;

  // The ring turns every cycle in a run. Its reads start once the last loads
  // have landed, and its first trip once the first reads have come back.
  assign ring_read = (state == ST_RUN) && (32'(run_age) >= RING_READ_AGE);

  always_comb begin
    go = 1'b0;
    trip_now = TRIP_HOLD;
    if (state == ST_RUN && slot == '0 && 32'(run_age) == RING_GO_AGE) begin
      case (phase)
        PH_SUM: begin
          go = !v_empty;
          trip_now = TRIP_SUM;
        end
        PH_SCALE: begin
          go = 1'b1;
          trip_now = TRIP_SCALE;
        end
        PH_MIRROR: begin
          go = 1'b1;
          trip_now = TRIP_MIRROR;
        end
        PH_SPREAD: begin
          go = (32'(e_count) > 32'(spread_pending))
              && (32'(out_count) + 32'(spread_pending) + 1 <= OUT_DEPTH);
          trip_now = TRIP_SPREAD;
        end
        default: ;
      endcase
      if (!go) begin
        trip_now = TRIP_HOLD;
      end
    end else if (slot != '0) begin
      trip_now = trip_q;
    end
  end

  // The V pair is taken two cycles after its trip starts, when the trip's
  // first instant reaches the multipliers, and held for the whole trip
  assign v_pop = v_take[1];

  always_ff @(posedge clk) begin
    if (v_pop) begin
      v_stage <= v_head;
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        v_sum[b] <= (V_W + 1)'(v_head.re[b]) + (V_W + 1)'(v_head.im[b]);
      end
    end
  end

  // Lanes
  logic  [NUM_LANES-1:0]                   term_valid;
  logic  [NUM_LANES-1:0]                   term_first;
  logic  [NUM_LANES-1:0]                   term_last;
  term_t [NUM_LANES-1:0][NUM_BRANCHES-1:0] term_re;
  term_t [NUM_LANES-1:0][NUM_BRANCHES-1:0] term_im;

  // Twiddle tables, filled after every reset
  logic                                    table_ready;
  logic                                    table_we;
  logic  [ TABLE_AW-1:0]                   table_waddr;
  logic  [ 4*SINE_W-1:0]                   table_wdata;

  scv_refill_table u_table (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (table_we),
      .waddr(table_waddr),
      .wdata(table_wdata),
      .ready(table_ready)
  );

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    scv_refill_lane u_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .table_ready (table_ready),
        .table_we    (table_we),
        .table_waddr (table_waddr),
        .table_wdata (table_wdata),
        .load        (lane_load[l]),
        .load_slot   (SLOT_W'(loaded[l])),
        .load_item   ((state == ST_PAD) ? '0 : load_item),
        .ring_read   (ring_read),
        .slot        (slot),
        .trip        (trip_now),
        .mode_8k     (mode_8k),
        .low_if      (low_if),
        .odd_carriers(total[0]),
        .v_re        (v_stage.re),
        .v_im        (v_stage.im),
        .v_sum       (v_sum),
        .term_valid  (term_valid[l]),
        .term_first  (term_first[l]),
        .term_last   (term_last[l]),
        .term_re     (term_re[l]),
        .term_im     (term_im[l])
    );
  end

  // Correction of a cell: the lanes' terms per branch, then over the slots
  logic signed [NUM_BRANCHES-1:0][CORR_W-1:0] lanes_re, lanes_im;
  logic signed [NUM_BRANCHES-1:0][CORR_W-1:0] corr_re, corr_im;
  logic signed [NUM_BRANCHES-1:0][CORR_W-1:0] final_re, final_im;
  logic lanes_valid, lanes_first, lanes_last;
  logic final_valid;

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      logic signed [CORR_W-1:0] sum_re, sum_im;
      sum_re = '0;
      sum_im = '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        sum_re += CORR_W'(term_re[l][b]);
        sum_im += CORR_W'(term_im[l][b]);
      end
      lanes_re[b] <= sum_re;
      lanes_im[b] <= sum_im;
    end
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      if (lanes_valid) begin
        corr_re[b] <= (lanes_first ? '0 : corr_re[b]) + lanes_re[b];
        corr_im[b] <= (lanes_first ? '0 : corr_im[b]) + lanes_im[b];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_valid <= 1'b0;
      lanes_first <= 1'b0;
      lanes_last  <= 1'b0;
      final_valid <= 1'b0;
    end else begin
      lanes_valid <= term_valid[0];
      lanes_first <= term_first[0];
      lanes_last  <= term_last[0];
      final_valid <= lanes_valid && lanes_last;
    end
  end

  assign final_re = corr_re;
  assign final_im = corr_im;

  function automatic logic signed [CELL_W-1:0] corrected(logic signed [CELL_W-1:0] y,
                                                         logic signed [CORR_W-1:0] c);
    logic signed [CORR_W:0] sum;
    sum = (CORR_W + 1)'(y) + (((CORR_W + 1)'(c) + (CORR_W + 1)'(1 << (R_FRAC - 1))) >>> R_FRAC);
    if (sum > (CORR_W + 1)'((1 << (CELL_W - 1)) - 1)) begin
      return CELL_W'((1 << (CELL_W - 1)) - 1);
    end
    if (sum < -(CORR_W + 1)'(1 << (CELL_W - 1))) begin
      return CELL_W'(1 << (CELL_W - 1));
    end
    return CELL_W'(sum);
  endfunction

  // Output queue
  chcell_t through_cell;
  chcell_t fixed_cell;
  chcell_t push_cell;
  logic    out_push;
  logic    out_empty;
  logic    out_full;

  always_comb begin
    fixed_cell               = '0;
    fixed_cell.hdr.tag       = tag_q;
    fixed_cell.hdr.carrier   = e_head.carrier;
    fixed_cell.hdr.kind      = e_head.kind;
    fixed_cell.hdr.ref_bit   = e_head.ref_bit;
    fixed_cell.hdr.grid      = e_head.grid;
    fixed_cell.hdr.first     = e_head.first;
    fixed_cell.hdr.last      = e_head.last;
    fixed_cell.hdr.last_data = e_head.last_data;
    fixed_cell.h             = e_head.h;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      fixed_cell.y[b].re = corrected(e_head.y[b].re, final_re[b]);
      fixed_cell.y[b].im = corrected(e_head.y[b].im, final_im[b]);
    end
  end

  assign through_cell = in_cell;
  assign out_push_corr = final_valid;
  assign e_pop = final_valid;
  assign out_push = out_push_corr || (accept && (state == ST_THROUGH));
  assign push_cell = out_push_corr ? fixed_cell : through_cell;

  scv_fifo #(
      .data_t(chcell_t),
      .DEPTH (OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .push     (out_push),
      .push_data(push_cell),
      .pop      (out_valid && out_ready),
      .head     (out_cell),
      .empty    (out_empty),
      .full     (out_full),
      .count    (out_count)
  );

  assign out_valid = !out_empty;

  // Input side

  always_comb begin
    in_ready = 1'b0;
    if (state == ST_THROUGH) begin
      in_ready = !out_full;
    end else if (state == ST_RUN) begin
      in_ready = !total_known && (32'(written) < CARRIERS_8K);
    end
  end

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= ST_IDLE;
      phase          <= PH_SUM;
      tag_q          <= '0;
      low_if         <= 1'b0;
      mode_8k        <= 1'b0;
      overflow       <= 1'b0;
      jobs           <= '0;
      lane_next      <= '0;
      loaded         <= '0;
      written        <= '0;
      total          <= '0;
      total_known    <= 1'b0;
      fetched        <= '0;
      second_fetch   <= 1'b0;
      v_credit       <= '0;
      e_credit       <= '0;
      decide_wait    <= '0;
      slot           <= '0;
      v_take         <= '0;
      run_age        <= '0;
      trip_q         <= TRIP_HOLD;
      trips          <= '0;
      spread_pending <= '0;
      pushed         <= '0;
    end else begin
      // Lane loading
      for (int l = 0; l < NUM_LANES; l++) begin
        if (lane_load[l]) begin
          loaded[l] <= loaded[l] + 1'b1;
        end
      end
      if (take_instant) begin
        if (room) begin
          jobs      <= jobs + 1'b1;
          lane_next <= (32'(lane_next) == NUM_LANES - 1) ? '0 : lane_next + 1'b1;
        end else begin
          overflow <= 1'b1;
        end
      end

      // Fetch credits and buffer addresses
      if (accept && state == ST_RUN) begin
        written <= written + 1'b1;
        if (in_cell.hdr.last) begin
          total       <= written + 1'b1;
          total_known <= 1'b1;
        end
      end else if (want_read) begin
        fetched <= fetched + 1'b1;
      end
      v_credit <= v_credit + CREDIT_W'(want_read && !accept && !second_fetch) - CREDIT_W'(v_pop);
      e_credit <= e_credit + CREDIT_W'(want_read && !accept && second_fetch) - CREDIT_W'(e_pop);
      if (want_read && !accept && !second_fetch) begin
        decide_wait <= SPACING_W'(DECIDE_INTERVAL - 1);
      end else if (decide_wait != '0) begin
        decide_wait <= decide_wait - 1'b1;
      end
      if (state == ST_RUN && !second_fetch && total_known && fetched == total && !(want_read && !accept)) begin
        second_fetch <= 1'b1;
        fetched      <= '0;
      end

      // Ring trips
      slot   <= (32'(slot) == SLOTS - 1) ? '0 : slot + 1'b1;
      v_take <= {v_take[0], go && (phase == PH_SUM)};
      if (state != ST_RUN) begin
        run_age <= '0;
      end else if (32'(run_age) != RING_GO_AGE) begin
        run_age <= run_age + 1'b1;
      end
      if (slot == '0) begin
        trip_q <= trip_now;
      end
      if (go) begin
        trips <= trips + 1'b1;
      end
      if (go && phase == PH_SUM && total_known && trips + 1'b1 == total) begin
        phase <= PH_SCALE;
        trips <= '0;
      end
      if (go && phase == PH_SCALE) begin
        phase <= PH_MIRROR;
      end
      if (go && phase == PH_MIRROR) begin
        phase <= PH_SPREAD;
        trips <= '0;
      end
      if (go && phase == PH_SPREAD && trips + 1'b1 == total) begin
        phase <= PH_END;
      end
      spread_pending <= spread_pending + 2'(go && phase == PH_SPREAD) - 2'(final_valid);
      if (final_valid) begin
        pushed <= pushed + 1'b1;
      end

      case (state)
        ST_IDLE: begin
          if (in_valid) begin
            tag_q     <= in_cell.hdr.tag;
            low_if    <= !cfg.input_zif;
            mode_8k   <= (in_cell.hdr.tag.cfg.mode == MODE_8K);
            overflow  <= 1'b0;
            jobs      <= '0;
            loaded    <= '0;
            lane_next <= '0;
            state     <= ST_LOOKUP;
          end
        end
        ST_LOOKUP: begin
          if (list_empty || (head_valid && !head_stale && !head_ours)) begin
            state <= ST_THROUGH;
          end else if (head_ours && head.last) begin
            if (head.overflow) begin
              overflow <= 1'b1;
            end
            state <= ST_DECIDE;
          end
        end
        ST_DECIDE: begin
          if (overflow || jobs == '0) begin
            state <= ST_THROUGH;
          end else if (table_ready) begin
            state <= ST_PAD;
          end
        end
        ST_PAD: begin
          if (lane_load == '0) begin
            state        <= ST_RUN;
            phase        <= PH_SUM;
            written      <= '0;
            total        <= '0;
            total_known  <= 1'b0;
            fetched      <= '0;
            second_fetch <= 1'b0;
            trips        <= '0;
            pushed       <= '0;
          end
        end
        ST_THROUGH: begin
          if (accept && in_cell.hdr.last) begin
            state <= ST_IDLE;
          end
        end
        ST_RUN: begin
          if (phase == PH_END && total_known && pushed == total && slot == '0) begin
            state <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // Modes of the symbols held here, for the table write protection
  always_comb begin
    busy_modes = '0;
    if (state != ST_IDLE) begin
      busy_modes[tag_q.cfg.mode] = 1'b1;
    end
    if (out_valid) begin
      busy_modes[tag_q.cfg.mode] = 1'b1;
      busy_modes[out_cell.hdr.tag.cfg.mode] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
      out_cell
  ));
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid && $stable(
      in_cell
  ));
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> !out_full);
  a_e_ready :
  assert property (@(posedge clk) disable iff (!rst_n) final_valid |-> !e_empty);
  a_v_room :
  assert property (@(posedge clk) disable iff (!rst_n) v_valid |-> !v_full && 32'(v_count) < 32'(v_credit));
  a_e_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_pipe[1] && read_second[1] |-> !e_full);
  a_lanes_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      term_valid == {NUM_LANES{term_valid[0]}} && term_first == {NUM_LANES{term_first[0]}}
      && term_last == {NUM_LANES{term_last[0]}});
  a_whole_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && state == ST_RUN && written != '0 |-> !in_cell.hdr.first);
  a_write_bound :
  assert property (@(posedge clk) disable iff (!rst_n) accept && state == ST_RUN |-> 32'(written) < CARRIERS_8K);
  a_trip_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) trip_now != TRIP_HOLD |-> state == ST_RUN);
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {state, phase, in_ready, out_valid, blank_ready}
  ));
`endif

endmodule
