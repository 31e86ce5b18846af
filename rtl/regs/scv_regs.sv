// APB4 registers, table access, shadow configuration and statistics
//
// We decode each APB transfer while it is in its setup phase and load the
// answer of a register access (pready, pslverr, the read word and the TPS pop)
// into flops then, so it completes without wait states and no APB output is
// combinational from the bus or from another unit. Table accesses go
// through scv_regs_table to the owning unit and complete when the owner has
// taken the write or returned the read word. The configuration copies live in
// scv_regs_config and the counters in scv_regs_stats.
module scv_regs
  import scv_pkg::*;
  import scv_regs_pkg::*;
#(
    parameter type tbl_req_t = scv_tbl_req_t,
    parameter type tbl_rsp_t = scv_tbl_rsp_t
) (
    input logic clk,
    // rst_n also feeds the assertions' disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    // pprot is accepted and ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [             2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    pready,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pslverr,

    output scv_cfg_t       cfg,
    output logic           rx_enable,
    output logic           resync,
    input  logic           boundary,
    input  logic     [1:0] busy_modes,

    // The TPS overflow pulse arrives through events, and MER and chest results
    // carry fields that only other units use
    /* verilator lint_off UNUSEDSIGNAL */
    input  scv_ctrl_status_t                          ctrl_status,
    input  scv_events_t                               events,
    input  logic                                      adc_in_reset,
    input  logic              [NUM_BRANCHES-1:0]      clip,
    input  logic              [NUM_BRANCHES-1:0]      agc_saturated,
    input  logic              [NUM_BRANCHES-1:0][2:0] notch_locked,
    input  logic              [            31:0]      sym_cycles,
    input  logic                                      sym_cycles_valid,
    input  logic                                      sym_delivered,
    input  scv_mer_result_t                           mer,
    input  scv_chest_result_t                         chest_result,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                      tps_pop,
    input  logic              [  APB_DATA_W-1:0]      tps_word,

    output logic     ps_tbl_req_valid,
    input  logic     ps_tbl_req_ready,
    output tbl_req_t ps_tbl_req,
    input  logic     ps_tbl_rsp_valid,
    input  tbl_rsp_t ps_tbl_rsp,
    output logic     di_tbl_req_valid,
    input  logic     di_tbl_req_ready,
    output tbl_req_t di_tbl_req,
    input  logic     di_tbl_rsp_valid,
    input  tbl_rsp_t di_tbl_rsp,

    output logic irq
);

  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam int unsigned WAIT_W = 5;

  // Reset window
  // pready, rx_enable and irq stay low for one cycle after the synchronized
  // reset releases, which with the two-stage synchronizer at the top gives the
  // three cycles after rst_n rises.
  logic alive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Address decode
  decode_t decode;

  scv_regs_decode u_decode (
      .paddr (paddr),
      .decode(decode)
  );

  // Register state
  scv_cfg_t                              shadow;
  logic                                  enable_q;
  logic                                  commit_pending;
  logic                                  resync_q;
  logic     [NUM_EVENTS-2:0]             irq_status_q;
  logic     [NUM_EVENTS-1:0]             irq_enable_q;
  logic                                  locked_q;
  logic     [ NUM_STATS-1:0][DATA_W-1:0] stat;
  logic     [          15:0]             mer_value;
  logic     [ SYM_CNT_W-1:0]             mer_symbol;
  logic     [  SPREAD_W-1:0]             spread;
  logic     [           1:0]             fi_set;
  logic                                  irq_q;

  // Transfer state
  decode_t                               access_q;
  logic                                  wstrb_full_q;
  logic                                  capture;
  logic                                  reg_ready_q;
  logic                                  reg_error_q;
  logic     [    DATA_W-1:0]             read_q;
  logic                                  tps_pop_q;
  logic     [TBL_DATA_W-1:0]             tbl_rdata;
  logic                                  tbl_start;
  logic                                  tbl_idle;
  logic                                  tbl_finished;
  logic                                  tbl_error;

  logic                                  access_phase;
  logic                                  reg_done;
  logic                                  reg_error;
  logic                                  reg_write;
  logic                                  reg_read;
  logic     [    DATA_W-1:0]             strobe_mask;
  logic     [    DATA_W-1:0]             read_value;
  logic                                  tables_free;

  assign access_phase = alive_q && psel && penable;
  assign reg_done = access_phase && (access_q.kind != REG_TABLE);

  // A write to a statistic clears it, so it is the one read-only write that succeeds
  function automatic logic refused(reg_e kind, logic write);
    case (kind)
      REG_NONE: return 1'b1;
      REG_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_STAT, REG_SHADOW: return 1'b0;
      default: return write;
    endcase
  endfunction

  assign reg_error = refused(access_q.kind, pwrite);
  assign reg_write = reg_done && pwrite && !reg_error;
  assign reg_read  = reg_done && !pwrite;

  for (genvar i = 0; i < STRB_W; i++) begin : g_strobe
    assign strobe_mask[8*i+:8] = {8{pstrb[i]}};
  end

  assign tables_free = !enable_q && (busy_modes == 2'b00);

  // Read value
  logic [DATA_W-1:0] acq_value;

  assign acq_value = {ctrl_status.relocks, 6'b0, ctrl_status.attempts, ctrl_status.acq_symbols};

  always_comb begin
    read_value = '0;
    case (decode.kind)
      REG_ID:         read_value = ID_VALUE;
      REG_CTRL:       read_value = {30'b0, commit_pending, enable_q};
      REG_STATUS: begin
        read_value[3:0]   = ctrl_status.state;
        read_value[4]     = ctrl_status.locked;
        read_value[5]     = ctrl_status.mode;
        read_value[7:6]   = ctrl_status.guard;
        read_value[8]     = adc_in_reset;
        read_value[9]     = commit_pending;
        read_value[10]    = tables_free;
        read_value[11]    = ctrl_status.tps_empty;
        read_value[13:12] = agc_saturated[1:0];
        read_value[16:14] = notch_locked[0];
        read_value[19:17] = notch_locked[1];
      end
      REG_IRQ_STATUS: read_value = DATA_W'({events.tps_avail, irq_status_q});
      REG_IRQ_ENABLE: read_value = DATA_W'(irq_enable_q);
      REG_TPS_FIFO:   read_value = tps_word;
      REG_FREQ:       read_value = DATA_W'(signed'(ctrl_status.freq));
      REG_RATE:       read_value = DATA_W'(ctrl_status.rate_offset);
      REG_INT_OFFSET: read_value = DATA_W'(signed'(ctrl_status.int_offset));
      REG_ACQ:        read_value = acq_value;
      REG_MER:        read_value = DATA_W'(mer_value);
      REG_MER_SYMBOL: read_value = DATA_W'(mer_symbol);
      REG_CYCLES:     read_value = sym_cycles;
      REG_STAT:       read_value = stat[decode.stat];
      REG_SPREAD:     read_value = DATA_W'({fi_set, spread});
      REG_SHADOW:     read_value = cfg_word(shadow, decode.word);
      REG_ACTIVE:     read_value = cfg_word(cfg, decode.word);
      default:        read_value = '0;
    endcase
  end

  // Setup-phase capture
  // The decode is also taken in access-phase cycles before alive_q, so a
  // transfer started inside the reset window completes with reset values.
  assign capture = psel && (!penable || !alive_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q     <= '0;
      wstrb_full_q <= 1'b0;
    end else if (capture) begin
      access_q     <= decode;
      wstrb_full_q <= &pstrb;
    end
  end

  // Register answer
  // The access phase always follows a capture, so we answer it from flops. A
  // register read returns the value of the cycle before its access phase. The
  // TPS head cannot change in between, because only the pop advances it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_ready_q <= 1'b0;
      reg_error_q <= 1'b0;
      read_q      <= '0;
      tps_pop_q   <= 1'b0;
    end else begin
      reg_ready_q <= capture && (decode.kind != REG_TABLE);
      reg_error_q <= capture && (decode.kind != REG_TABLE) && refused(decode.kind, pwrite);
      tps_pop_q   <= capture && !pwrite && (decode.kind == REG_TPS_FIFO) && tps_word[DATA_W-1];
      if (capture) begin
        read_q <= read_value;
      end
    end
  end

  assign pready  = reg_ready_q || tbl_finished;
  assign pslverr = reg_error_q || (tbl_finished && tbl_error);
  assign prdata  = (access_q.kind == REG_TABLE) ? DATA_W'(tbl_rdata) : read_q;
  assign tps_pop = tps_pop_q;

  // Control, configuration and interrupts
  logic                  commit_write;
  logic                  resync_write;
  logic [NUM_EVENTS-2:0] irq_set;
  logic [NUM_EVENTS-2:0] irq_clear;

  assign commit_write = reg_write && (access_q.kind == REG_CTRL) && pstrb[0] && pwdata[1];
  assign resync_write = reg_write && (access_q.kind == REG_CTRL) && pstrb[0] && pwdata[2];

  always_comb begin
    irq_set = '0;
    irq_set[0] = (ctrl_status.locked && !locked_q) || events.lock;
    irq_set[1] = (!ctrl_status.locked && locked_q) || events.loss;
    irq_set[2] = events.overrun;
    irq_set[3] = events.gap;
    irq_set[4] = events.cell_count;
    irq_set[5] = events.outbuf_drop;
    irq_set[6] = events.mon_drop;
    irq_set[7] = events.tps_overflow;
  end

  assign irq_clear = (reg_write && (access_q.kind == REG_IRQ_STATUS))
                   ? pwdata[NUM_EVENTS-2:0] & strobe_mask[NUM_EVENTS-2:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q     <= 1'b0;
      resync_q     <= 1'b0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      locked_q     <= 1'b0;
      irq_q        <= 1'b0;
    end else begin
      if (reg_write && (access_q.kind == REG_CTRL) && pstrb[0]) begin
        enable_q <= pwdata[0];
      end
      resync_q <= resync_write;

      if (reg_write && (access_q.kind == REG_IRQ_ENABLE)) begin
        irq_enable_q <= (irq_enable_q & ~strobe_mask[NUM_EVENTS-1:0])
                      | (pwdata[NUM_EVENTS-1:0] & strobe_mask[NUM_EVENTS-1:0]);
      end

      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      locked_q     <= ctrl_status.locked;
      irq_q        <= |({events.tps_avail, irq_status_q} & irq_enable_q);
    end
  end

  assign irq = irq_q && alive_q;

  assign rx_enable = enable_q;
  assign resync    = resync_q && enable_q;

  // Configuration copies
  scv_regs_config u_config (
      .clk           (clk),
      .rst_n         (rst_n),
      .write         (reg_write && (access_q.kind == REG_SHADOW)),
      .word          (access_q.word),
      .wdata         (pwdata),
      .strobe_mask   (strobe_mask),
      .commit_write  (commit_write),
      .boundary      (boundary),
      .shadow        (shadow),
      .active        (cfg),
      .commit_pending(commit_pending)
  );

  // Statistics and monitor values
  scv_regs_stats u_stats (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (reg_write && (access_q.kind == REG_STAT)),
      .clear_index     (access_q.stat),
      .clip            (clip),
      .events          (events),
      .mer             (mer),
      .chest_result    (chest_result),
      .sym_cycles      (sym_cycles),
      .sym_cycles_valid(sym_cycles_valid),
      .sym_delivered   (sym_delivered),
      .stat            (stat),
      .mer_value       (mer_value),
      .mer_symbol      (mer_symbol),
      .spread          (spread),
      .fi_set          (fi_set)
  );

  // Table access
  assign tbl_start = access_phase && (access_q.kind == REG_TABLE) && tbl_idle;

  scv_regs_table #(
      .tbl_req_t(tbl_req_t),
      .tbl_rsp_t(tbl_rsp_t)
  ) u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (tbl_start),
      .write           (pwrite),
      .sel             (access_q.sel),
      .region          (access_q.region),
      .entry           (access_q.entry),
      .wdata           (pwdata[TBL_DATA_W-1:0]),
      .strobes_full    (wstrb_full_q),
      .idle            (tbl_idle),
      .done            (tbl_finished),
      .error           (tbl_error),
      .rdata           (tbl_rdata),
      .enabled         (enable_q),
      .blind           (cfg.blind),
      .mode            (cfg.mode),
      .busy_modes      (busy_modes),
      .ps_tbl_req_valid(ps_tbl_req_valid),
      .ps_tbl_req_ready(ps_tbl_req_ready),
      .ps_tbl_req      (ps_tbl_req),
      .ps_tbl_rsp_valid(ps_tbl_rsp_valid),
      .ps_tbl_rsp      (ps_tbl_rsp),
      .di_tbl_req_valid(di_tbl_req_valid),
      .di_tbl_req_ready(di_tbl_req_ready),
      .di_tbl_req      (di_tbl_req),
      .di_tbl_rsp_valid(di_tbl_rsp_valid),
      .di_tbl_rsp      (di_tbl_rsp)
  );

`ifndef SYNTHESIS
  // Assertion helpers
  logic [WAIT_W-1:0] apb_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_wait_q <= '0;
    end else begin
      apb_wait_q <= (access_phase && !pready) ? apb_wait_q + 1'b1 : '0;
    end
  end

  a_pready_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    access_phase && !pready |-> 32'(apb_wait_q) < APB_WAIT_MAX - 1);

  a_no_pready_in_reset_window :
  assert property (@(posedge clk) disable iff (!rst_n) !alive_q |-> !pready && !irq && !rx_enable);

  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  a_answer_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    (reg_ready_q == reg_done) && (!tbl_finished || access_phase));

  a_tps_pop_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    tps_pop |-> reg_read && (access_q.kind == REG_TPS_FIFO));

  a_tps_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tps_pop |-> tps_word[DATA_W-1]);
`endif

endmodule
