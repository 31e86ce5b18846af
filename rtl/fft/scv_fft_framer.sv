// Symbol framer: window placement, boundary strobe, tag snapshot and collect writes
//
// The framer compares the resampled-sample index with the programmed window
// start and writes the N samples of each window, both branches at once, into
// the collect slot that the buffer control offers. Every window start gives a
// boundary strobe and a tag snapshot one cycle later, so the tag sees the
// configuration that scv_regs commits on the strobe. Without framing the strobe
// repeats every 4096 cycles.
module scv_fft_framer
  import scv_pkg::*;
  import scv_fft_pkg::*;
#(
    parameter type rsample_t = scv_rsample_t
) (
    input logic     clk,
    // The reset also disables the concurrent assertions, which Verilator sees
    // as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Only the per-symbol fields of the configuration enter the tag
    /* verilator lint_off UNUSEDSIGNAL */
    input scv_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Resampled stream and commands
    input logic                            in_valid,
    input rsample_t                        in_sample,
    input logic                            gap,
    input scv_framer_cmd_t                 framer_cmd,
    input logic                            move_valid,
    input logic signed     [WIN_OFS_W-1:0] move_samples,

    // Boundary and events
    output logic     boundary,
    output scv_tag_t boundary_tag,
    output logic     overrun,
    output logic     gap_drop,

    // Collect slot
    input  logic                                           slot_free,
    output logic                                           win_claim,
    output logic                                           win_done,
    output logic                                           win_abort,
    output scv_mode_e                                      win_mode,
    output scv_tag_t                                       win_tag,
    output logic             [NUM_BRANCHES-1:0][MAG_W-1:0] win_magnitude,
    output logic                                           wr_valid,
    output fft_addr_t                                      wr_addr,
    output scv_fft_word_t    [NUM_BRANCHES-1:0]            wr_data,
    output scv_blank_slots_t [NUM_BRANCHES-1:0]            wr_instants
);

  localparam int unsigned IDLE_PERIOD_LOG2 = 12;
  localparam int unsigned BLANK_MAX = (1 << BLANK_CNT_W) - 1;

  // Input register and start comparison
  logic                 sample_valid_q;
  rsample_t             sample_q;
  logic                 due_q;
  logic                 run_q;
  logic     [RSI_W-1:0] next_start_q;
  logic     [RSI_W-1:0] to_start;

  // A sample in the cycle that run rises is compared with the new start,
  // because next_start_q still holds the previous run's
  assign to_start = in_sample.index - ((framer_cmd.run && !run_q) ? framer_cmd.start : next_start_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_valid_q <= 1'b0;
    end else begin
      sample_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      sample_q <= in_sample;
      due_q    <= !to_start[RSI_W-1];
    end
  end

  // Window geometry of the commanded mode, registered to keep the guard add
  // out of the next-start path
  logic [ADDR_W:0] window_len;
  logic [ADDR_W:0] period_q;

  assign window_len = (ADDR_W + 1)'(1 << fft_log2(framer_cmd.mode));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_q <= '0;
    end else begin
      period_q <= window_len + (ADDR_W + 1)'(guard_len(framer_cmd.mode, framer_cmd.guard));
    end
  end

  // Framing state
  logic                               armed_q;
  logic                               collecting_q;
  fft_addr_t                          position_q;
  fft_addr_t                          last_position_q;
  scv_mode_e                          mode_q;
  scv_guard_e                         guard_q;
  logic        [       SYM_CNT_W-1:0] count_q;
  logic        [       SYM_CNT_W-1:0] start_count_q;
  logic        [           RSI_W-1:0] start_index_q;
  logic signed [       WIN_OFS_W-1:0] win_offset_q;
  logic signed [       WIN_OFS_W-1:0] start_offset_q;
  logic signed [       WIN_OFS_W-1:0] pending_move_q;
  logic                               pending_overrun_q;
  logic                               pending_gap_q;
  logic        [     BLANK_CNT_W-1:0] blank_q;
  logic        [IDLE_PERIOD_LOG2-1:0] idle_count_q;
  logic                               snapshot_q;

  logic                               run_rise;
  logic                               run_fall;
  logic                               abort_now;
  logic                               start_now;
  logic                               write_now;
  logic                               last_now;
  logic                               idle_strobe;
  logic                               any_blank;

  always_comb begin
    run_rise    = framer_cmd.run && !run_q;
    run_fall    = !framer_cmd.run && run_q;
    abort_now   = collecting_q && (gap || run_fall);
    start_now   = sample_valid_q && armed_q && framer_cmd.run && due_q && !collecting_q && !gap;
    write_now   = sample_valid_q && !abort_now && (collecting_q || (start_now && slot_free));
    last_now    = write_now && collecting_q && (position_q == last_position_q);
    idle_strobe = !run_q && (idle_count_q == '1);
    any_blank   = 1'b0;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      any_blank = any_blank || sample_q.branch[b].blank;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q             <= 1'b0;
      armed_q           <= 1'b0;
      collecting_q      <= 1'b0;
      position_q        <= '0;
      last_position_q   <= '0;
      mode_q            <= MODE_2K;
      guard_q           <= GUARD_1_32;
      next_start_q      <= '0;
      count_q           <= '0;
      start_count_q     <= '0;
      start_index_q     <= '0;
      win_offset_q      <= '0;
      start_offset_q    <= '0;
      pending_move_q    <= '0;
      pending_overrun_q <= 1'b0;
      pending_gap_q     <= 1'b0;
      blank_q           <= '0;
      idle_count_q      <= '0;
      snapshot_q        <= 1'b0;
    end else begin
      run_q      <= framer_cmd.run;
      snapshot_q <= boundary;

      if (run_q) begin
        idle_count_q <= '0;
      end else begin
        idle_count_q <= idle_count_q + 1'b1;
      end

      // Window start and moves; a move reaches the start one cycle later
      if (run_rise) begin
        armed_q        <= 1'b1;
        next_start_q   <= framer_cmd.start;
        win_offset_q   <= '0;
        pending_move_q <= '0;
      end else begin
        if (run_fall) begin
          armed_q <= 1'b0;
        end
        if (start_now) begin
          next_start_q <= sample_q.index + RSI_W'(period_q);
        end else begin
          next_start_q <= next_start_q + RSI_W'(pending_move_q);
        end
        if (start_now) begin
          pending_move_q <= move_valid ? pending_move_q + move_samples : pending_move_q;
        end else begin
          pending_move_q <= move_valid ? move_samples : '0;
        end
        if (move_valid) begin
          win_offset_q <= win_offset_q + move_samples;
        end
      end

      if (start_now) begin
        count_q        <= count_q + 1'b1;
        start_count_q  <= count_q;
        start_index_q  <= sample_q.index;
        start_offset_q <= win_offset_q;
        mode_q         <= framer_cmd.mode;
        guard_q        <= framer_cmd.guard;
        if (!slot_free) begin
          pending_overrun_q <= 1'b1;
          blank_q           <= '0;
        end
      end else if (idle_strobe) begin
        mode_q  <= framer_cmd.mode;
        guard_q <= framer_cmd.guard;
      end

      // Collection
      if (abort_now) begin
        collecting_q <= 1'b0;
      end else if (start_now && slot_free) begin
        collecting_q    <= 1'b1;
        position_q      <= fft_addr_t'(1);
        last_position_q <= fft_addr_t'(window_len - 1'b1);
        blank_q         <= BLANK_CNT_W'(any_blank);
      end else if (write_now) begin
        position_q <= position_q + 1'b1;
        if (any_blank && blank_q != BLANK_CNT_W'(BLANK_MAX)) begin
          blank_q <= blank_q + 1'b1;
        end
        if (last_now) begin
          collecting_q <= 1'b0;
        end
      end

      if (last_now) begin
        pending_overrun_q <= 1'b0;
        pending_gap_q     <= 1'b0;
      end
      if (gap) begin
        pending_gap_q <= 1'b1;
      end
    end
  end

  // Strobes and slot events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boundary <= 1'b0;
      overrun  <= 1'b0;
      gap_drop <= 1'b0;
      win_done <= 1'b0;
      wr_valid <= 1'b0;
    end else begin
      boundary <= start_now || idle_strobe;
      overrun  <= start_now && !slot_free;
      gap_drop <= abort_now && gap;
      win_done <= last_now;
      wr_valid <= write_now;
    end
  end

  // Claim and abort are not registered, so the slot changes owner before the
  // first write lands and never sees an abort and a new claim in one cycle
  assign win_claim = start_now && slot_free;
  assign win_abort = abort_now;

  // Collect write, branches sign-extended into the buffer word
  scv_fft_word_t [NUM_BRANCHES-1:0] write_word;

  always_comb begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      write_word[b].re = FFT_W'(sample_q.branch[b].value.re);
      write_word[b].im = FFT_W'(sample_q.branch[b].value.im);
    end
  end

  always_ff @(posedge clk) begin
    if (write_now) begin
      wr_addr <= collecting_q ? position_q : '0;
      wr_data <= write_word;
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        wr_instants[b] <= sample_q.branch[b].instants;
      end
    end
  end

  // Input headroom of each branch for the first pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_magnitude <= '0;
    end else if (write_now) begin
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        win_magnitude[b] <= (collecting_q ? win_magnitude[b] : '0) | magnitude(write_word[b]);
      end
    end
  end

  // Tag snapshot the cycle after the strobe
  scv_tag_t tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (snapshot_q) begin
      tag_q.count          <= start_count_q;
      tag_q.sp_phase       <= start_count_q[1:0] + framer_cmd.sp_offset;
      tag_q.win_offset     <= start_offset_q;
      tag_q.win_start      <= start_index_q;
      tag_q.int_offset     <= framer_cmd.int_offset;
      tag_q.blank_count    <= '0;
      tag_q.cfg.mode       <= mode_q;
      tag_q.cfg.guard      <= guard_q;
      tag_q.cfg.constel    <= cfg.constel;
      tag_q.cfg.alpha      <= cfg.alpha;
      tag_q.cfg.soft4      <= cfg.soft4;
      tag_q.cfg.odd        <= start_count_q[0] ^ cfg.parity;
      tag_q.cfg.data_cells <= (mode_q == MODE_8K) ? cfg.data_cells_8k : cfg.data_cells_2k;
      tag_q.cfg.fi_auto    <= cfg.fi_auto;
      tag_q.cfg.fi_set     <= cfg.fi_set;
      tag_q.flags          <= framer_cmd.flags;
      tag_q.flags.overrun  <= framer_cmd.flags.overrun || pending_overrun_q;
      tag_q.flags.gap      <= framer_cmd.flags.gap || pending_gap_q;
    end
  end

  always_comb begin
    boundary_tag             = tag_q;
    boundary_tag.blank_count = blank_q;
    win_tag                  = boundary_tag;
  end

  // Sampled with the claim, in the cycle the window starts
  assign win_mode = framer_cmd.mode;

  // Assertions
`ifndef SYNTHESIS
  // The start comparison and a pending move need two quiet cycles after a sample
  a_sample_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |=> !in_valid ##1 !in_valid)
  else $error("scv_fft_framer: samples closer than three cycles");

  a_boundary_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) boundary |=> !boundary)
  else $error("scv_fft_framer: boundary strobe longer than one cycle");

  a_claim_then_done :
  assert property (@(posedge clk) disable iff (!rst_n) win_claim |=> !win_claim until (win_done || win_abort))
  else $error("scv_fft_framer: second claim before the window closed");

  a_write_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> (32'(wr_addr) < 32'(1 << fft_log2(
      mode_q
  ))))
  else $error("scv_fft_framer: write beyond the window");
`endif

endmodule
