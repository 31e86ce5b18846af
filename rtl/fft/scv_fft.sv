// FFT unit: framer, ping-pong buffers, shared engine and read ports
//
// Each branch owns two symbol buffers (slots) of four banks. The framer fills
// one slot while the engine transforms the other and postsync reads it, and
// the slots are used strictly in turn, so symbols leave in the order they were
// framed. The engine runs the forward transforms of both branches of a slot
// first and the CIR inverse transform on the aux buffer only when no slot is
// waiting. A window that finds its slot still occupied is dropped whole.
module scv_fft
  import scv_pkg::*;
  import scv_fft_pkg::*;
#(
    parameter type rsample_t = scv_rsample_t,
    parameter type buf_req_t = scv_buf_req_t,
    parameter type buf_rsp_t = scv_buf_rsp_t,
    parameter type aux_req_t = scv_aux_req_t,
    parameter type aux_rsp_t = scv_aux_rsp_t
) (
    input logic     clk,
    // The reset also disables the concurrent assertions, which Verilator sees
    // as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input scv_cfg_t cfg,

    // Resampled stream and framer control
    input  logic                            in_valid,
    input  rsample_t                        in_sample,
    input  logic                            gap,
    input  scv_framer_cmd_t                 framer_cmd,
    input  logic                            move_valid,
    input  logic signed     [WIN_OFS_W-1:0] move_samples,
    output logic                            boundary,
    output scv_tag_t                        boundary_tag,
    output logic                            overrun,
    output logic                            gap_drop,
    output logic            [         31:0] sym_cycles,
    output logic                            sym_cycles_valid,

    // Blanked instants of each window towards the refill
    output logic           blank_valid,
    input  logic           blank_ready,
    output scv_blank_rec_t blank_rec,

    // Transformed symbols towards postsync
    output logic           sym_valid,
    input  logic           sym_ready,
    output scv_sym_ready_t sym_info,
    input  logic           buf_req_valid,
    output logic           buf_req_ready,
    input  buf_req_t       buf_req,
    output logic           buf_rsp_valid,
    output buf_rsp_t       buf_rsp,
    input  logic           sym_release,

    // Inverse transform for the CIR
    input  logic                       cir_start_valid,
    output logic                       cir_start_ready,
    input  scv_cir_start_t             cir_start,
    input  logic                       aux_req_valid,
    output logic                       aux_req_ready,
    input  aux_req_t                   aux_req,
    output logic                       aux_rsp_valid,
    output aux_rsp_t                   aux_rsp,
    output logic                       cir_done,
    output logic           [EXP_W-1:0] cir_exponent,

    output logic [1:0] busy_modes
);

  localparam int unsigned NUM_SLOTS = 2;
  localparam int unsigned READ_LATENCY = 4;
  localparam int unsigned AUX_ROW_W = AUX_LOG2 - 2;

  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_COLLECT,
    SLOT_FULL,
    SLOT_XFORM,
    SLOT_READY,
    SLOT_DRAIN
  } slot_state_e;

  typedef enum logic [1:0] {
    AUX_HOST,
    AUX_PENDING,
    AUX_XFORM
  } aux_state_e;

  typedef enum logic {
    SCH_IDLE,
    SCH_RUN
  } sched_state_e;

  // Framer
  logic                                           slot_free;
  logic                                           win_claim;
  logic                                           win_done;
  logic                                           win_abort;
  scv_mode_e                                      win_mode;
  scv_tag_t                                       win_tag;
  logic             [NUM_BRANCHES-1:0][MAG_W-1:0] win_magnitude;
  logic                                           fr_wr_valid;
  fft_addr_t                                      fr_wr_addr;
  scv_fft_word_t    [NUM_BRANCHES-1:0]            fr_wr_data;
  scv_blank_slots_t [NUM_BRANCHES-1:0]            fr_wr_instants;

  scv_fft_framer #(
      .rsample_t(rsample_t)
  ) u_framer (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .in_valid     (in_valid),
      .in_sample    (in_sample),
      .gap          (gap),
      .framer_cmd   (framer_cmd),
      .move_valid   (move_valid),
      .move_samples (move_samples),
      .boundary     (boundary),
      .boundary_tag (boundary_tag),
      .overrun      (overrun),
      .gap_drop     (gap_drop),
      .slot_free    (slot_free),
      .win_claim    (win_claim),
      .win_done     (win_done),
      .win_abort    (win_abort),
      .win_mode     (win_mode),
      .win_tag      (win_tag),
      .win_magnitude(win_magnitude),
      .wr_valid     (fr_wr_valid),
      .wr_addr      (fr_wr_addr),
      .wr_data      (fr_wr_data),
      .wr_instants  (fr_wr_instants)
  );

  scv_fft_blank u_blank (
      .clk        (clk),
      .rst_n      (rst_n),
      .win_claim  (win_claim),
      .win_mode   (win_mode),
      .win_abort  (win_abort),
      .win_done   (win_done),
      .win_count  (win_tag.count),
      .wr_valid   (fr_wr_valid),
      .wr_addr    (fr_wr_addr),
      .wr_instants(fr_wr_instants),
      .blank_valid(blank_valid),
      .blank_ready(blank_ready),
      .blank_rec  (blank_rec)
  );

  // Slot ownership
  slot_state_e [NUM_SLOTS-1:0]                              slot_state_q;
  scv_mode_e   [NUM_SLOTS-1:0]                              slot_mode_q;
  scv_tag_t    [NUM_SLOTS-1:0]                              slot_tag_q;
  logic        [NUM_SLOTS-1:0][NUM_BRANCHES-1:0][MAG_W-1:0] slot_magnitude_q;
  logic        [NUM_SLOTS-1:0][NUM_BRANCHES-1:0][EXP_W-1:0] slot_exponent_q;
  logic        [NUM_SLOTS-1:0][            31:0]            slot_end_q;
  logic                                                     collect_ptr_q;
  logic                                                     xform_ptr_q;
  logic                                                     drain_ptr_q;
  logic        [         31:0]                              cycle_q;

  assign slot_free = (slot_state_q[collect_ptr_q] == SLOT_FREE);

  // Engine and its scheduler
  sched_state_e                  sched_q;
  logic                          engine_start_q;
  logic                          job_aux_q;
  logic                          job_slot_q;
  logic          [ BRANCH_W-1:0] job_branch_q;
  logic          [   LOG2_W-1:0] job_log2_q;
  logic                          job_inverse_q;
  logic          [    MAG_W-1:0] job_magnitude_q;
  logic                          engine_busy;
  logic                          engine_done;
  logic          [    EXP_W-1:0] engine_exponent;
  logic          [NUM_BANKS-1:0] eng_en;
  logic          [NUM_BANKS-1:0] eng_we;
  bank_addr_t    [NUM_BANKS-1:0] eng_addr;
  scv_fft_word_t [NUM_BANKS-1:0] eng_wdata;
  scv_fft_word_t [NUM_BANKS-1:0] eng_rdata;

  scv_fft_engine u_engine (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (engine_start_q),
      .log2_size   (job_log2_q),
      .inverse     (job_inverse_q),
      .in_magnitude(job_magnitude_q),
      .busy        (engine_busy),
      .done        (engine_done),
      .exponent    (engine_exponent),
      .mem_en      (eng_en),
      .mem_we      (eng_we),
      .mem_addr    (eng_addr),
      .mem_wdata   (eng_wdata),
      .mem_rdata   (eng_rdata)
  );

  // Aux buffer ownership
  aux_state_e              aux_state_q;
  logic       [LOG2_W-1:0] cir_log2_q;
  logic       [ MAG_W-1:0] aux_magnitude_q;
  logic       [ MAG_W-1:0] cir_magnitude_q;

  // The aux port stays closed while the unit is in reset and opens the cycle after
  logic                    alive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign cir_start_ready = alive_q && (aux_state_q == AUX_HOST);
  assign aux_req_ready   = alive_q && (aux_state_q == AUX_HOST);

  logic cir_accept;
  logic sym_accept;
  logic last_branch;
  logic next_branch_ready;

  assign cir_accept = cir_start_valid && cir_start_ready;
  assign sym_accept = sym_valid && sym_ready;
  assign last_branch = (job_branch_q == BRANCH_W'(NUM_BRANCHES - 1));

  // The slot under transform still has a branch to go
  assign next_branch_ready = (slot_state_q[xform_ptr_q] == SLOT_XFORM) && !last_branch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_state_q     <= {NUM_SLOTS{SLOT_FREE}};
      slot_mode_q      <= {NUM_SLOTS{MODE_2K}};
      slot_tag_q       <= '0;
      slot_magnitude_q <= '0;
      slot_exponent_q  <= '0;
      slot_end_q       <= '0;
      collect_ptr_q    <= 1'b0;
      xform_ptr_q      <= 1'b0;
      drain_ptr_q      <= 1'b0;
      sched_q          <= SCH_IDLE;
      engine_start_q   <= 1'b0;
      job_aux_q        <= 1'b0;
      job_slot_q       <= 1'b0;
      job_branch_q     <= '0;
      job_log2_q       <= LOG2_W'(MIN_FFT_LOG2);
      job_inverse_q    <= 1'b0;
      job_magnitude_q  <= '0;
      aux_state_q      <= AUX_HOST;
      cir_log2_q       <= LOG2_W'(MIN_FFT_LOG2);
      cir_done         <= 1'b0;
      cir_exponent     <= '0;
    end else begin
      engine_start_q <= 1'b0;
      cir_done       <= 1'b0;

      // Collect side
      if (win_claim) begin
        slot_state_q[collect_ptr_q] <= SLOT_COLLECT;
        slot_mode_q[collect_ptr_q]  <= win_mode;
      end
      if (win_abort) begin
        slot_state_q[collect_ptr_q] <= SLOT_FREE;
      end
      if (win_done) begin
        slot_state_q[collect_ptr_q]     <= SLOT_FULL;
        slot_tag_q[collect_ptr_q]       <= win_tag;
        slot_magnitude_q[collect_ptr_q] <= win_magnitude;
        slot_end_q[collect_ptr_q]       <= cycle_q;
        collect_ptr_q                   <= !collect_ptr_q;
      end

      // Aux side
      if (cir_accept) begin
        aux_state_q <= AUX_PENDING;
        cir_log2_q  <= LOG2_W'(cir_start.log2_size);
      end

      // Engine jobs, forward transforms first
      unique case (sched_q)
        SCH_IDLE: begin
          if (engine_busy) begin
            sched_q <= SCH_IDLE;
          end else if (slot_state_q[xform_ptr_q] == SLOT_FULL) begin
            sched_q                   <= SCH_RUN;
            engine_start_q            <= 1'b1;
            job_aux_q                 <= 1'b0;
            job_slot_q                <= xform_ptr_q;
            job_branch_q              <= '0;
            job_log2_q                <= LOG2_W'(fft_log2(slot_mode_q[xform_ptr_q]));
            job_inverse_q             <= 1'b0;
            job_magnitude_q           <= slot_magnitude_q[xform_ptr_q][0];
            slot_state_q[xform_ptr_q] <= SLOT_XFORM;
          end else if (next_branch_ready) begin
            sched_q         <= SCH_RUN;
            engine_start_q  <= 1'b1;
            job_branch_q    <= job_branch_q + 1'b1;
            job_magnitude_q <= slot_magnitude_q[xform_ptr_q][job_branch_q+1'b1];
          end else if (aux_state_q == AUX_PENDING) begin
            sched_q         <= SCH_RUN;
            engine_start_q  <= 1'b1;
            job_aux_q       <= 1'b1;
            job_log2_q      <= cir_log2_q;
            job_inverse_q   <= 1'b1;
            job_magnitude_q <= cir_magnitude_q;
            aux_state_q     <= AUX_XFORM;
          end
        end

        SCH_RUN: begin
          if (engine_done) begin
            sched_q <= SCH_IDLE;
            if (job_aux_q) begin
              aux_state_q  <= AUX_HOST;
              cir_done     <= 1'b1;
              cir_exponent <= engine_exponent;
            end else begin
              slot_exponent_q[job_slot_q][job_branch_q] <= engine_exponent;
              if (last_branch) begin
                slot_state_q[job_slot_q] <= SLOT_READY;
                xform_ptr_q              <= !xform_ptr_q;
              end
            end
          end
        end

        default: begin
          sched_q <= SCH_IDLE;
        end
      endcase

      // Read side
      if (sym_accept) begin
        slot_state_q[drain_ptr_q] <= SLOT_DRAIN;
      end
      if (sym_release) begin
        slot_state_q[drain_ptr_q] <= SLOT_FREE;
        drain_ptr_q               <= !drain_ptr_q;
      end
    end
  end

  assign sym_valid = (slot_state_q[drain_ptr_q] == SLOT_READY);

  always_comb begin
    sym_info.tag      = slot_tag_q[drain_ptr_q];
    sym_info.exponent = slot_exponent_q[drain_ptr_q];
  end

  // Aux input headroom covers the words chest wrote since the last start
  logic [MAG_W-1:0] aux_write_magnitude;

  assign aux_write_magnitude = (aux_req_valid && aux_req_ready && aux_req.write) ? magnitude(
      aux_req.data
  ) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aux_magnitude_q <= '0;
      cir_magnitude_q <= '0;
    end else if (cir_accept) begin
      aux_magnitude_q <= '0;
      cir_magnitude_q <= aux_magnitude_q | aux_write_magnitude;
    end else begin
      aux_magnitude_q <= aux_magnitude_q | aux_write_magnitude;
    end
  end

  // Buffer read port: one bin of both branches per cycle
  logic       drain_slot_q;
  logic       read_q;
  bank_t      read_bank_q;
  bank_addr_t read_row_q;
  fft_addr_t  read_addr;

  assign buf_req_ready = (slot_state_q[drain_ptr_q] == SLOT_DRAIN);
  assign read_addr = digit_reverse(
      fft_addr_t'(buf_req.bin), LOG2_W'(fft_log2(slot_mode_q[drain_ptr_q]))
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= buf_req_valid && buf_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (buf_req_valid && buf_req_ready) begin
      drain_slot_q <= drain_ptr_q;
      read_bank_q  <= bank_of(read_addr);
      read_row_q   <= row_of(read_addr);
    end
  end

  // Aux port: writes in natural order, reads through the CIR output order
  logic                          aux_read_q;
  logic                          aux_write_q;
  bank_t                         aux_bank_q;
  logic          [AUX_ROW_W-1:0] aux_row_q;
  scv_fft_word_t                 aux_wdata_q;
  fft_addr_t                     aux_addr;
  logic                          aux_take;

  assign aux_take = aux_req_valid && aux_req_ready;
  assign aux_addr = aux_req.write ? fft_addr_t'(aux_req.addr) : digit_reverse(
      fft_addr_t'(aux_req.addr), cir_log2_q
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aux_read_q  <= 1'b0;
      aux_write_q <= 1'b0;
    end else begin
      aux_read_q  <= aux_take && !aux_req.write;
      aux_write_q <= aux_take && aux_req.write;
    end
  end

  always_ff @(posedge clk) begin
    if (aux_take) begin
      aux_bank_q  <= bank_of(aux_addr);
      aux_row_q   <= AUX_ROW_W'(row_of(aux_addr));
      aux_wdata_q <= aux_req.data;
    end
  end

  // Main buffers: the slot state picks the owner of every bank
  scv_fft_word_t [NUM_BRANCHES-1:0][NUM_SLOTS-1:0][NUM_BANKS-1:0] main_rdata;
  bank_t                                                          fr_bank;

  assign fr_bank = bank_of(fr_wr_addr);

  for (genvar b = 0; b < NUM_BRANCHES; b++) begin : g_branch
    for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
      for (genvar k = 0; k < NUM_BANKS; k++) begin : g_bank
        logic          ram_en;
        logic          ram_we;
        bank_addr_t    ram_addr;
        scv_fft_word_t ram_wdata;

        always_comb begin
          ram_en    = 1'b0;
          ram_we    = 1'b0;
          ram_addr  = read_row_q;
          ram_wdata = fr_wr_data[b];
          unique case (slot_state_q[s])
            SLOT_COLLECT: begin
              ram_en   = fr_wr_valid && (collect_ptr_q == 1'(s)) && (fr_bank == bank_t'(k));
              ram_we   = 1'b1;
              ram_addr = row_of(fr_wr_addr);
            end
            SLOT_XFORM: begin
              if (!job_aux_q && job_slot_q == 1'(s) && job_branch_q == BRANCH_W'(b)) begin
                ram_en    = eng_en[k];
                ram_we    = eng_we[k];
                ram_addr  = eng_addr[k];
                ram_wdata = eng_wdata[k];
              end
            end
            SLOT_DRAIN: begin
              ram_en = read_q && (drain_slot_q == 1'(s)) && (read_bank_q == bank_t'(k));
            end
            default: begin
              ram_en = 1'b0;
            end
          endcase
        end

        scv_ram_sp #(
            .DEPTH(BANK_DEPTH),
            .WIDTH(WORD_W)
        ) u_ram (
            .clk  (clk),
            .en   (ram_en),
            .we   (ram_we),
            .addr (ram_addr),
            .wdata(ram_wdata),
            .rdata(main_rdata[b][s][k])
        );
      end
    end
  end

  // Aux buffer
  scv_fft_word_t [NUM_BANKS-1:0] aux_rdata;
  logic                          engine_on_aux;

  assign engine_on_aux = job_aux_q && (aux_state_q == AUX_XFORM);

  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_aux_bank
    logic                          ram_en;
    logic                          ram_we;
    logic          [AUX_ROW_W-1:0] ram_addr;
    scv_fft_word_t                 ram_wdata;

    always_comb begin
      if (engine_on_aux) begin
        ram_en    = eng_en[k];
        ram_we    = eng_we[k];
        ram_addr  = AUX_ROW_W'(eng_addr[k]);
        ram_wdata = eng_wdata[k];
      end else begin
        ram_en    = (aux_read_q || aux_write_q) && (aux_bank_q == bank_t'(k));
        ram_we    = aux_write_q;
        ram_addr  = aux_row_q;
        ram_wdata = aux_wdata_q;
      end
    end

    // The aux banks are declared at full bank depth with the top row bit held
    // low. A 1024-word bank maps onto the same 2048 x 39 macro anyway, and the
    // wrapper handles only exact macro depths.
    scv_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (BANK_ADDR_W'(ram_addr)),
        .wdata(ram_wdata),
        .rdata(aux_rdata[k])
    );
  end

  // Engine read data from the buffer it works on
  always_comb begin
    if (job_aux_q) begin
      eng_rdata = aux_rdata;
    end else begin
      eng_rdata = main_rdata[job_branch_q][job_slot_q];
    end
  end

  // Read responses, fixed latency
  logic  [READ_LATENCY-1:2] read_pipe_q;
  logic  [READ_LATENCY-1:2] aux_read_pipe_q;
  logic  [READ_LATENCY-1:2] drain_slot_pipe_q;
  bank_t [READ_LATENCY-1:2] read_bank_pipe_q;
  bank_t [READ_LATENCY-1:2] aux_bank_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe_q     <= '0;
      aux_read_pipe_q <= '0;
      buf_rsp_valid   <= 1'b0;
      aux_rsp_valid   <= 1'b0;
    end else begin
      read_pipe_q     <= {read_pipe_q[READ_LATENCY-2:2], read_q};
      aux_read_pipe_q <= {aux_read_pipe_q[READ_LATENCY-2:2], aux_read_q};
      buf_rsp_valid   <= read_pipe_q[READ_LATENCY-1];
      aux_rsp_valid   <= aux_read_pipe_q[READ_LATENCY-1];
    end
  end

  always_ff @(posedge clk) begin
    drain_slot_pipe_q <= {drain_slot_pipe_q[READ_LATENCY-2:2], drain_slot_q};
    read_bank_pipe_q  <= {read_bank_pipe_q[READ_LATENCY-2:2], read_bank_q};
    aux_bank_pipe_q   <= {aux_bank_pipe_q[READ_LATENCY-2:2], aux_bank_q};
    if (read_pipe_q[READ_LATENCY-1]) begin
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        buf_rsp.branch[b] <= main_rdata[b][drain_slot_pipe_q[READ_LATENCY-1]][read_bank_pipe_q[READ_LATENCY-1]];
      end
    end
    if (aux_read_pipe_q[READ_LATENCY-1]) begin
      aux_rsp.data <= aux_rdata[aux_bank_pipe_q[READ_LATENCY-1]];
    end
  end

  // Cycle use from the end of a window to its release, or to the end of a CIR
  // transform that was pending at the release or starts before the next window ends
  logic [31:0] released_end_q;
  logic        cir_follow_q;
  logic        cir_track_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q          <= '0;
      released_end_q   <= '0;
      cir_follow_q     <= 1'b0;
      cir_track_q      <= 1'b0;
      sym_cycles       <= '0;
      sym_cycles_valid <= 1'b0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      sym_cycles_valid <= 1'b0;
      if (sym_release) begin
        sym_cycles       <= cycle_q - slot_end_q[drain_ptr_q];
        sym_cycles_valid <= 1'b1;
        released_end_q   <= slot_end_q[drain_ptr_q];
        cir_follow_q     <= 1'b1;
        cir_track_q      <= (aux_state_q != AUX_HOST) || cir_accept;
      end else begin
        if (win_done) begin
          cir_follow_q <= 1'b0;
        end
        if (cir_accept && cir_follow_q) begin
          cir_track_q  <= 1'b1;
          cir_follow_q <= 1'b0;
        end
        if (cir_done && cir_track_q) begin
          sym_cycles <= cycle_q - released_end_q;
          sym_cycles_valid <= 1'b1;
          cir_track_q <= 1'b0;
        end
      end
    end
  end

  // Modes held: a slot from its claim until its release
  always_comb begin
    busy_modes = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot_state_q[s] != SLOT_FREE) begin
        busy_modes[slot_mode_q[s]] = 1'b1;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_sym_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    sym_valid && !sym_ready |=> sym_valid && $stable(
      sym_info
  ))
  else $error("scv_fft: sym_info changed while waiting");

  a_buf_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    buf_req_valid && !buf_req_ready |=> buf_req_valid && $stable(
      buf_req
  ))
  else $error("scv_fft: buffer request dropped while stalled");

  a_cir_start_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cir_start_valid && !cir_start_ready |=> cir_start_valid && $stable(
      cir_start
  ))
  else $error("scv_fft: CIR start dropped while stalled");

  a_aux_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    aux_req_valid && !aux_req_ready |=> aux_req_valid && $stable(
      aux_req
  ))
  else $error("scv_fft: aux request dropped while stalled");

  a_buf_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    buf_req_valid && buf_req_ready |-> ##READ_LATENCY buf_rsp_valid)
  else $error("scv_fft: buffer response late");

  a_aux_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    aux_req_valid && aux_req_ready && !aux_req.write |-> ##READ_LATENCY aux_rsp_valid)
  else $error("scv_fft: aux response late");

  a_release_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    sym_release |-> slot_state_q[drain_ptr_q] == SLOT_DRAIN)
  else $error("scv_fft: release without a symbol in the drain");

  a_one_collect :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(slot_state_q[0] == SLOT_COLLECT && slot_state_q[1] == SLOT_COLLECT))
  else $error("scv_fft: two slots collecting");

  a_one_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    sym_valid |-> slot_state_q[0] != SLOT_DRAIN && slot_state_q[1] != SLOT_DRAIN)
  else $error("scv_fft: second symbol offered while one drains");

  a_collect_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    fr_wr_valid |-> slot_state_q[collect_ptr_q] == SLOT_COLLECT)
  else $error("scv_fft: framer writes a slot it does not own");

  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    win_claim |-> slot_state_q[collect_ptr_q] == SLOT_FREE)
  else $error("scv_fft: window claims an occupied slot");

  a_engine_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_busy && !job_aux_q |-> slot_state_q[job_slot_q] == SLOT_XFORM)
  else $error("scv_fft: engine works on a slot it does not own");

  a_aux_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_busy && job_aux_q |-> aux_state_q == AUX_XFORM)
  else $error("scv_fft: engine works on the aux buffer without a CIR start");

  a_aux_host_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    aux_state_q == AUX_XFORM |-> !aux_read_q && !aux_write_q)
  else $error("scv_fft: aux port access during the CIR transform");

  a_cir_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    cir_accept |-> 32'(cir_start.log2_size) >= MIN_FFT_LOG2 && 32'(cir_start.log2_size) <= AUX_LOG2)
  else $error("scv_fft: CIR size 2^%0d outside the aux buffer", cir_start.log2_size);

  a_bank_map :
  assert property (@(posedge clk) disable iff (!rst_n) fr_wr_valid |-> fr_bank == bank_t'(bank_of(
      fr_wr_addr & ~fft_addr_t'(3)
  ) + fr_wr_addr[1:0]))
  else $error("scv_fft: four neighbouring addresses do not cover the four banks");

  a_busy_while_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_state_q[drain_ptr_q] != SLOT_FREE |-> busy_modes[slot_mode_q[drain_ptr_q]])
  else $error("scv_fft: busy_modes dropped while a symbol is held");
`endif

endmodule
