// Channel estimation. Cells of symbol m enter while the cells of symbol m-3
// leave with their channel estimate, one cell of each every four-cycle beat.
// Scattered pilots of m update the pilot store, the grid of m-3 is
// interpolated in time from that store, centred on the measured channel delay
// and interpolated across carriers by a polyphase FIR. The data cells of m
// wait in a short FIFO until the read side has passed their address in the
// slot that m and m-3 share. A flush discards the held symbols, the rest of the
// one coming in and every window that the framer had started before it, but the
// symbol already leaving finishes from the pilots in the store, so no unit
// downstream ever sees a symbol without its last cell.
module scv_chest
  import scv_pkg::*;
  import scv_fi_coeff_pkg::*;
#(
    parameter type cell_t = scv_cell_t,
    parameter type chcell_t = scv_chcell_t,
    parameter type aux_req_t = scv_aux_req_t,
    parameter type aux_rsp_t = scv_aux_rsp_t
) (
    input logic     clk,
    input logic     rst_n,
    // Only the delay-spread thresholds are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input scv_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic    in_valid,
    output logic    in_ready,
    input  cell_t   in_cell,
    output logic    out_valid,
    input  logic    out_ready,
    output chcell_t out_cell,
    input  logic    flush,
    // Count of the newest window that the framer has started
    input  logic    [SYM_CNT_W-1:0] frame_count,

    input  logic              [RSI_W-1:0] plateau_lead,
    input  logic              [RSI_W-1:0] plateau_trail,
    output logic                          cir_start_valid,
    input  logic                          cir_start_ready,
    output scv_cir_start_t                cir_start,
    output logic                          aux_req_valid,
    input  logic                          aux_req_ready,
    output aux_req_t                      aux_req,
    input  logic                          aux_rsp_valid,
    input  aux_rsp_t                      aux_rsp,
    input  logic                          cir_done,
    input  logic              [EXP_W-1:0] cir_exponent,
    output scv_chest_result_t             result,

    output logic [1:0] busy_modes
);

  localparam int unsigned SLOTS = 3;
  localparam int unsigned K_MAX = CARRIERS_8K;
  localparam int unsigned IDX_W = $clog2(K_MAX + 1);
  localparam int unsigned G_MAX = (CARRIERS_8K + 2) / 3;
  localparam int unsigned G_W = $clog2(G_MAX + 1);
  localparam int unsigned GI_W = $clog2(G_MAX);
  // The first cell leaves once 16 grid carriers (46 cells) of the symbol
  // coming in have reached the store, and those cells wait here meanwhile
  localparam int unsigned SSF_DEPTH = 56;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned GRID_DEPTH = 8;
  localparam int unsigned ROT_LAT = 4;
  localparam int unsigned READ_LAT = 3;
  // Must equal TURN_BITS of scv_ch_fi
  localparam int unsigned TURN_BITS = 24;
  localparam int unsigned CIR_BIN_W = $clog2(MAX_FFT_SIZE / 2) + 1;
  localparam int unsigned FILL_STEPS = FI_TAPS;
  localparam int unsigned FILL_W = $clog2(FILL_STEPS + 1);
  localparam int unsigned SHIFT_FROM = FI_TAPS / 2;
  localparam int unsigned SEEN_W = $clog2(SHIFT_FROM + 1);
  localparam int unsigned ROW_W = $clog2(FI_ROWS);
  localparam int unsigned FLUSH_HOLD = 8;
  // Must equal STORE_GAP_MAX of scv_ch_pilot_store
  localparam int unsigned STORE_GAP_MAX = 8;

  // The carrier is the cell's index in its symbol, so it is not stored
  typedef struct packed {
    scv_cell_type_e                   kind;
    logic                             ref_bit;
    logic                             grid;
    scv_cell_val_t [NUM_BRANCHES-1:0] y;
  } delay_word_t;

  typedef scv_chan_val_t [NUM_BRANCHES-1:0] grid_t;

  function automatic logic [1:0] next_slot(logic [1:0] slot);
    return (slot == 2'd2) ? 2'd0 : slot + 2'd1;
  endfunction

  // Beat phase: 0 input and reads, 1 store update read, 2 delay write, 3 store update write
  logic [1:0] phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + 2'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Slots of the data delay
  // ---------------------------------------------------------------------------
  scv_tag_t                              slot_tag        [SLOTS];
  logic        [              SLOTS-1:0] slot_valid;
  logic        [              IDX_W-1:0] slot_cells      [SLOTS];
  logic        [              IDX_W-1:0] slot_last_data  [SLOTS];
  logic        [                G_W-1:0] slot_grid       [SLOTS];

  // Input side
  logic                                  in_active;
  logic                                  in_done;
  logic                                  skip;
  logic                                  pending_restart;
  logic                                  fence_valid;
  logic        [          SYM_CNT_W-1:0] fence_count;
  logic        [                    1:0] in_slot;
  logic        [              IDX_W-1:0] in_index;
  logic        [                G_W-1:0] in_grid;
  logic                                  in_restart;
  logic                                  in_transient;
  logic        [                G_W-1:0] grid_written;
  logic        [                    2:0] updates_pending;
  logic                                  input_settled;
  logic        [                    3:0] flush_hold;
  logic                                  holding;

  // Output side
  logic                                  out_active;
  logic        [                    1:0] out_slot;
  scv_tag_t                              out_tag;
  logic        [              IDX_W-1:0] out_cells;
  logic        [              IDX_W-1:0] out_last_data;
  logic        [                G_W-1:0] out_grid;
  logic        [                    1:0] out_set;
  logic        [              IDX_W-1:0] out_index;
  logic        [                G_W-1:0] grid_requested;
  logic        [                G_W-1:0] grid_consumed;
  logic        [             FILL_W-1:0] fill_step;
  logic        [             SEEN_W-1:0] grid_cells;
  logic        [              ROW_W-1:0] row_next;
  logic        [              ROW_W-1:0] cell_row;
  logic        [                    3:0] cells_inflight;
  logic        [                    2:0] grid_inflight;
  logic        [          TURN_BITS-1:0] step_cell;
  logic        [          TURN_BITS-1:0] step_grid;
  logic        [          TURN_BITS-1:0] grid_phase;
  logic        [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic                                  out_finish;

  logic                                  accept;
  logic                                  start_ok;
  logic                                  take_first;
  logic        [                    1:0] start_slot;
  logic                                  start_restart;
  logic                                  out_starts;

  logic                                  delay_push;
  delay_word_t                           delay_push_word;
  logic        [$clog2(SSF_DEPTH+1)-1:0] ssf_count;

  assign holding = (flush_hold != '0);
  assign start_ok = !out_active && !holding;
  assign in_ready = skip || (!holding && (phase == 2'd0) && (32'(ssf_count) < SSF_DEPTH)
                             && (!in_cell.hdr.first || start_ok));
  assign accept = in_valid && in_ready && !flush;

  // A window that the framer had started before the flush is skipped whole,
  // deliverable or not. Its pilots belong to the old epoch, and once the
  // receiver is disabled no later window would ever push it out of its slot.
  logic                        stale_first;
  logic signed [SYM_CNT_W-1:0] fence_age;

  assign fence_age = in_cell.hdr.tag.count - fence_count;
  assign stale_first = in_cell.hdr.first && fence_valid && (fence_age <= 0);
  assign take_first = accept && !skip && in_cell.hdr.first && !stale_first;
  assign start_slot = next_slot(in_slot);
  // A symbol more than STORE_GAP_MAX counts after the one before restarts
  // the fill, because every pilot in the store is then past its hold limit
  // and older stamps could alias
  logic [SYM_CNT_W-1:0] store_gap;

  assign store_gap = in_cell.hdr.tag.count - slot_tag[in_slot].count;
  assign start_restart = in_cell.hdr.tag.flags.restart || pending_restart
                       || (slot_valid[in_slot] && (32'(store_gap) > STORE_GAP_MAX));
  assign out_starts = take_first && !start_restart && slot_valid[start_slot];

  logic             cell_kept;
  logic [      1:0] cell_slot;
  logic [IDX_W-1:0] cell_index;
  logic [  G_W-1:0] cell_grid;

  assign cell_kept  = accept && !skip && ((in_cell.hdr.first && !stale_first) || in_active);
  assign cell_slot  = in_cell.hdr.first ? start_slot : in_slot;
  assign cell_index = in_cell.hdr.first ? '0 : in_index;
  assign cell_grid  = in_cell.hdr.first ? '0 : in_grid;

  assign delay_push = cell_kept;

  always_comb begin
    delay_push_word.kind    = in_cell.hdr.kind;
    delay_push_word.ref_bit = in_cell.hdr.ref_bit;
    delay_push_word.grid    = in_cell.hdr.grid;
    delay_push_word.y       = in_cell.y;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        slot_tag[s]       <= '0;
        slot_cells[s]     <= '0;
        slot_last_data[s] <= '0;
        slot_grid[s]      <= '0;
      end
      in_active       <= 1'b0;
      in_done         <= 1'b0;
      skip            <= 1'b0;
      pending_restart <= 1'b1;
      fence_valid     <= 1'b0;
      fence_count     <= '0;
      in_slot         <= 2'd2;
      in_index        <= '0;
      in_grid         <= '0;
      in_restart      <= 1'b0;
      in_transient    <= 1'b0;
      flush_hold      <= '0;
    end else if (flush) begin
      slot_valid <= '0;
      in_active <= 1'b0;
      in_done <= 1'b0;
      pending_restart <= 1'b1;
      fence_valid <= 1'b1;
      fence_count <= frame_count;
      skip            <= (in_active || (in_valid && in_ready && in_cell.hdr.first))
                       && !(in_valid && in_ready && in_cell.hdr.last);
      flush_hold <= 4'(FLUSH_HOLD);
    end else begin
      if (flush_hold != '0) begin
        flush_hold <= flush_hold - 1'b1;
      end
      if (accept && skip && in_cell.hdr.last) begin
        skip <= 1'b0;
      end
      if (accept && !skip && stale_first && !in_cell.hdr.last) begin
        skip <= 1'b1;
      end

      if (take_first) begin
        if (start_restart) begin
          slot_valid <= '0;
        end
        slot_valid[start_slot] <= 1'b1;
        slot_tag[start_slot]   <= in_cell.hdr.tag;
        in_slot                <= start_slot;
        in_active              <= 1'b1;
        in_done                <= 1'b0;
        in_restart             <= start_restart;
        in_transient           <= in_cell.hdr.tag.flags.transient;
        pending_restart        <= 1'b0;
        fence_valid            <= 1'b0;
      end

      if (cell_kept) begin
        if (in_cell.hdr.kind == CELL_DATA) begin
          slot_last_data[cell_slot] <= cell_index;
        end
        in_index <= cell_index + 1'b1;
        in_grid  <= cell_grid + G_W'(in_cell.hdr.grid);
        if (in_cell.hdr.last) begin
          slot_cells[cell_slot] <= cell_index + 1'b1;
          slot_grid[cell_slot]  <= cell_grid + G_W'(in_cell.hdr.grid);
          in_active             <= 1'b0;
          in_done               <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pilot store
  // ---------------------------------------------------------------------------
  logic  update_valid;
  logic  update_done;
  logic  store_read;
  logic  grid_valid;
  logic  grid_held;
  grid_t grid_h;

  assign update_valid = cell_kept && in_cell.hdr.grid;

  scv_ch_pilot_store #(
      .DEPTH(G_MAX)
  ) u_store (
      .clk(clk),
      .rst_n(rst_n),
      .update_valid(update_valid),
      .update_index(GI_W'(cell_grid)),
      .update_pilot   ((in_cell.hdr.kind == CELL_SP)
                     && !(in_cell.hdr.first ? in_cell.hdr.tag.flags.transient : in_transient)),
      .update_restart(in_cell.hdr.first ? start_restart : in_restart),
      .update_ref_bit(in_cell.hdr.ref_bit),
      .update_time(in_cell.hdr.tag.count[7:0]),
      .update_y(in_cell.y),
      .update_done(update_done),
      .read_valid(store_read),
      .read_index(GI_W'(grid_requested)),
      .read_time(out_tag.count[7:0]),
      .grid_valid(grid_valid),
      .grid_held(grid_held),
      .grid_h(grid_h)
  );

  // Updates of the previous symbol can still be in flight when a symbol
  // starts, so their completions are skipped before counting the new ones
  logic [2:0] stale_updates;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_written    <= '0;
      updates_pending <= '0;
      stale_updates   <= '0;
    end else begin
      updates_pending <= updates_pending + 3'(update_valid) - 3'(update_done);
      if (take_first) begin
        grid_written  <= '0;
        stale_updates <= updates_pending - 3'(update_done);
      end else if (update_done) begin
        if (stale_updates != '0) begin
          stale_updates <= stale_updates - 1'b1;
        end else begin
          grid_written <= grid_written + 1'b1;
        end
      end
    end
  end

  assign input_settled = in_done && (updates_pending == '0) && !update_valid;

  // ---------------------------------------------------------------------------
  // Data delay and the same-slot FIFO
  // ---------------------------------------------------------------------------
  logic        delay_read;
  delay_word_t delay_rdata;

  scv_ch_delay #(
      .word_t    (delay_word_t),
      .K_MAX     (K_MAX),
      .FIFO_DEPTH(SSF_DEPTH)
  ) u_delay (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (flush),
      .push       (delay_push),
      .push_slot  (cell_slot),
      .push_index (cell_index),
      .push_last  (in_cell.hdr.last),
      .push_word  (delay_push_word),
      .fifo_count (ssf_count),
      .write_turn (phase == 2'd2),
      .read_active(out_active),
      .read_slot  (out_slot),
      .read_index (out_index),
      .read       (delay_read),
      .rdata      (delay_rdata)
  );

  // ---------------------------------------------------------------------------
  // Grid stream of m-3 and the tap line
  // ---------------------------------------------------------------------------
  logic                             grid_push;
  logic                             grid_pop;
  grid_t                            grid_head;
  logic                             grid_empty;
  logic                             grid_full;
  logic  [$clog2(GRID_DEPTH+1)-1:0] grid_count;
  grid_t                            grid_centred;
  logic  [             ROT_LAT-1:0] centre_pipe;

  // Centre the channel: grid carrier 3g turns by 3 g centre / N
  // One rotator serves the centring of the grid and, two cycles later in the
  // beat, the rotation back of each estimate
  logic                             rotate_back_valid;
  logic  [                    11:0] rotate_back_phase;
  grid_t                            rotate_back_h;
  grid_t                            rotate_out;

  scv_ch_rotate u_rotate (
      .clk  (clk),
      .phase(grid_valid ? grid_phase[TURN_BITS-1-:12] : rotate_back_phase),
      .in_h (grid_valid ? grid_h : rotate_back_h),
      .out_h(rotate_out)
  );

  assign grid_centred = rotate_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      centre_pipe <= '0;
    end else begin
      centre_pipe <= {centre_pipe[ROT_LAT-2:0], grid_valid};
    end
  end

  assign grid_push = centre_pipe[ROT_LAT-1];

  assign store_read = out_active && (phase == 2'd0) && (grid_requested != out_grid)
                    && ((grid_requested < grid_written) || input_settled || out_finish)
                    && (32'(grid_count) + 32'(grid_inflight) < GRID_DEPTH);

  scv_fifo #(
      .data_t(grid_t),
      .DEPTH (GRID_DEPTH)
  ) u_grid (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (out_starts),
      .push     (grid_push),
      .push_data(grid_centred),
      .pop      (grid_pop),
      .head     (grid_head),
      .empty    (grid_empty),
      .full     (grid_full),
      .count    (grid_count)
  );

  // Tap line per branch over the window w .. w + FI_TAPS - 1 of the grid
  scv_chan_val_t [NUM_BRANCHES-1:0][FI_TAPS-1:0] taps;
  logic                                          fill_shift;
  logic                                          grid_left;
  logic                                          cell_shift;
  logic          [    READ_LAT-1:0]              read_pipe;
  delay_word_t                                   cell_word;
  logic                                          cell_valid;
  logic                                          cell_first;
  logic                                          cell_last;
  logic                                          cell_last_data;
  logic          [       IDX_W-1:0]              read_index_q   [READ_LAT];

  // The fill shifts the first FI_TAPS grid carriers in, zeros past a short
  // grid. The window then moves one grid carrier at each grid cell from
  // grid carrier SHIFT_FROM on, until the last grid carrier has come in.
  assign grid_left = (grid_consumed != out_grid);
  assign fill_shift = out_active && (32'(fill_step) < FILL_STEPS) && (!grid_left || !grid_empty);

  assign cell_valid = read_pipe[READ_LAT-1];
  assign cell_word = delay_rdata;
  assign cell_shift = cell_valid && cell_word.grid && (32'(grid_cells) == SHIFT_FROM) && grid_left;
  assign grid_pop = (fill_shift && grid_left) || cell_shift;

  assign delay_read = out_active && (phase == 2'd0) && (32'(fill_step) == FILL_STEPS)
                    && (out_index != out_cells)
                    && (32'(out_count) + 32'(cells_inflight) < OUT_DEPTH)
                    && ((grid_consumed == out_grid) || !grid_empty);

  always_ff @(posedge clk) begin
    if (fill_shift || cell_shift) begin
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        for (int i = 0; i < FI_TAPS - 1; i++) begin
          taps[b][i] <= taps[b][i+1];
        end
        taps[b][FI_TAPS-1] <= grid_left ? grid_head[b] : '0;
      end
    end else if (out_starts && slot_grid[start_slot] == '0) begin
      taps <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Output sequencing
  // ---------------------------------------------------------------------------
  logic                        cell_push;
  logic        [          1:0] auto_set;
  logic signed [WIN_OFS_W-1:0] cir_centre;
  logic                        out_done;

  assign out_done = out_active && (out_index == out_cells) && (grid_requested == out_grid)
                  && (cells_inflight == '0) && (grid_inflight == '0) && (read_pipe == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_active     <= 1'b0;
      out_slot       <= '0;
      out_tag        <= '0;
      out_cells      <= '0;
      out_last_data  <= '0;
      out_grid       <= '0;
      out_set        <= '0;
      out_index      <= '0;
      grid_requested <= '0;
      grid_consumed  <= '0;
      fill_step      <= '0;
      grid_cells     <= '0;
      row_next       <= '0;
      grid_inflight  <= '0;
      read_pipe      <= '0;
      step_cell      <= '0;
      step_grid      <= '0;
      grid_phase     <= '0;
      for (int i = 0; i < READ_LAT; i++) begin
        read_index_q[i] <= '0;
      end
      out_finish <= 1'b0;
    end else begin
      // The rest of the incoming symbol is skipped after a flush, so its
      // pilots never settle and the leaving symbol reads the store as it is
      if (flush && out_active) begin
        out_finish <= 1'b1;
      end else if (out_starts || out_done) begin
        out_finish <= 1'b0;
      end

      read_pipe       <= {read_pipe[READ_LAT-2:0], delay_read};
      read_index_q[0] <= out_index;
      for (int i = 1; i < READ_LAT; i++) begin
        read_index_q[i] <= read_index_q[i-1];
      end
      grid_inflight <= grid_inflight + 3'(store_read) - 3'(grid_push);
      step_grid     <= step_cell + (step_cell << 1);
      if (grid_valid) begin
        grid_phase <= grid_phase + step_grid;
      end

      if (out_starts) begin
        out_active <= 1'b1;
        out_slot <= start_slot;
        out_tag <= slot_tag[start_slot];
        out_cells <= slot_cells[start_slot];
        out_last_data <= slot_last_data[start_slot];
        out_grid <= slot_grid[start_slot];
        out_set <= slot_tag[start_slot].cfg.fi_auto ? auto_set : slot_tag[start_slot].cfg.fi_set;
        step_cell       <= (slot_tag[start_slot].cfg.mode == MODE_8K)
                         ? TURN_BITS'(cir_centre) << (TURN_BITS - FFT_LOG2_8K)
                         : TURN_BITS'(cir_centre) << (TURN_BITS - FFT_LOG2_2K);
        grid_phase <= '0;
        out_index <= '0;
        grid_requested <= '0;
        grid_consumed <= '0;
        fill_step <= (slot_grid[start_slot] == '0) ? FILL_W'(FILL_STEPS) : '0;
        grid_cells <= '0;
        row_next <= '0;
      end else begin
        if (out_done) begin
          out_active <= 1'b0;
        end
        if (store_read) begin
          grid_requested <= grid_requested + 1'b1;
        end
        if (delay_read) begin
          out_index <= out_index + 1'b1;
        end
        if (fill_shift) begin
          fill_step <= fill_step + 1'b1;
        end
        if (grid_pop) begin
          grid_consumed <= grid_consumed + 1'b1;
        end
        if (cell_valid) begin
          row_next <= cell_row + 1'b1;
          if (cell_word.grid && (32'(grid_cells) < SHIFT_FROM)) begin
            grid_cells <= grid_cells + 1'b1;
          end
        end
      end
    end
  end

  // Frequency interpolation and the centring turned back
  chcell_t cell_out;

  assign cell_row       = cell_shift ? row_next - ROW_W'(FI_PHASES) : row_next;

  assign cell_first     = (read_index_q[READ_LAT-1] == '0);
  assign cell_last      = (read_index_q[READ_LAT-1] + 1'b1 == out_cells);
  assign cell_last_data = (read_index_q[READ_LAT-1] == out_last_data);

  scv_ch_fi u_fi (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (cell_valid),
      .in_carrier  (CARRIER_W'(read_index_q[READ_LAT-1])),
      .in_kind     (cell_word.kind),
      .in_ref_bit  (cell_word.ref_bit),
      .in_grid     (cell_word.grid),
      .in_y        (cell_word.y),
      .in_first    (cell_first),
      .in_last     (cell_last),
      .in_last_data(cell_last_data),
      .in_row      (cell_row),
      .set         (out_set),
      .step        (step_cell),
      .taps        (taps),
      .tag         (out_tag),
      .rotate_valid(rotate_back_valid),
      .rotate_phase(rotate_back_phase),
      .rotate_h    (rotate_back_h),
      .rotated_h   (rotate_out),
      .out_valid   (cell_push),
      .out_cell    (cell_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cells_inflight <= '0;
    end else begin
      cells_inflight <= cells_inflight + 4'(delay_read) - 4'(cell_push);
    end
  end

  scv_ch_out #(
      .chcell_t(chcell_t),
      .DEPTH   (OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cell_push),
      .push_cell(cell_out),
      .count    (out_count),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_cell (out_cell)
  );

  // ---------------------------------------------------------------------------
  // Impulse response and window target
  // ---------------------------------------------------------------------------
  scv_ch_cir u_cir (
      .clk            (clk),
      .rst_n          (rst_n),
      .spread_thr     ({cfg.spread_thr2, cfg.spread_thr1, cfg.spread_thr0}),
      .abort          (flush),
      .restart        (take_first && start_restart),
      .capture_start  (out_starts && !slot_tag[start_slot].flags.transient),
      .capture_mode   (slot_tag[start_slot].cfg.mode),
      .capture_guard  (slot_tag[start_slot].cfg.guard),
      .capture_count  (CIR_BIN_W'(slot_grid[start_slot])),
      .capture_offset (slot_tag[start_slot].win_offset),
      .capture_index  (slot_tag[start_slot].win_start),
      .plateau_lead   (plateau_lead),
      .plateau_trail  (plateau_trail),
      .grid_valid     (grid_valid),
      .grid_held      (grid_held),
      .grid_h         (grid_h[out_tag.count[0]]),
      .cir_start_valid(cir_start_valid),
      .cir_start_ready(cir_start_ready),
      .cir_start      (cir_start),
      .aux_req_valid  (aux_req_valid),
      .aux_req_ready  (aux_req_ready),
      .aux_req        (aux_req),
      .aux_rsp_valid  (aux_rsp_valid),
      .aux_rsp        (aux_rsp),
      .cir_done       (cir_done),
      .cir_exponent   (cir_exponent),
      .result         (result),
      .auto_set       (auto_set),
      .centre         (cir_centre)
  );

  // ---------------------------------------------------------------------------
  // Modes of every symbol held here
  // ---------------------------------------------------------------------------
  always_comb begin
    busy_modes = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_valid[s]) begin
        busy_modes[slot_tag[s].cfg.mode] = 1'b1;
      end
    end
    if (out_active) begin
      busy_modes[out_tag.cfg.mode] = 1'b1;
    end
    if (out_valid) begin
      busy_modes[out_cell.hdr.tag.cfg.mode] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (in_valid && !in_ready && !flush) |=> in_valid);

  a_carrier_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    cell_kept |-> (32'(in_cell.hdr.carrier) == 32'(cell_index)));

  a_grid_room :
  assert property (@(posedge clk) disable iff (!rst_n) grid_push |-> !grid_full);

  a_set_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_active |-> (32'(out_set) < FI_SETS));

  a_rotator_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(grid_valid && rotate_back_valid));

  a_flush_whole :
  assert property (@(posedge clk) disable iff (!rst_n) (flush && out_active && !out_done) |=> out_active);

  a_fence_empty :
  assert property (@(posedge clk) disable iff (!rst_n) fence_valid |-> (slot_valid == '0));
`endif

endmodule
