// Functional coverage of the top-level bench, sampled from the ports

`timescale 1ps / 1ps

module scv_tb_cov
  import scv_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  input logic                    psel,
  input logic                    penable,
  input logic                    pwrite,
  input logic [APB_ADDR_W-1:0]   paddr,
  input logic [APB_DATA_W/8-1:0] pstrb,
  input logic                    pready,
  input logic [APB_DATA_W-1:0]   prdata,
  input logic [APB_DATA_W-1:0]   pwdata,
  input logic                    pslverr,
  input logic                    hp_tvalid,
  input logic                    hp_tready,
  input logic                    hp_tlast,
  input logic [31:0]             hp_tdata,
  input logic [31:0]             hp_tuser,
  input logic                    mon_tvalid,
  input logic                    mon_tready,
  input logic [31:0]             mon_tuser
);
  // Register map
  localparam int unsigned CTRL         = 32'h004;
  localparam int unsigned STATUS       = 32'h008;
  localparam int unsigned IRQ_STATUS   = 32'h00C;
  localparam int unsigned ACQ          = 32'h02C;
  localparam int unsigned OVERRUNS     = 32'h048;
  localparam int unsigned OUTBUF_DROPS = 32'h04C;
  localparam int unsigned CELL_ERRORS  = 32'h050;
  localparam int unsigned MON_DROPS    = 32'h054;
  localparam int unsigned CFG_MODE     = 32'h100;
  localparam int unsigned CFG_DEMAP    = 32'h104;
  localparam int unsigned CFG_CELLS    = 32'h10C;
  localparam int unsigned ACTIVE_DELTA = 32'h080;
  localparam int unsigned TABLE_BASE   = 32'h8000;
  localparam int unsigned DEMAP_RESET  = 32'h12;
  localparam int unsigned CELLS_RESET  = 32'h17A0_05E8;

  localparam int unsigned IRQ_LOSS        = 32'h02;
  localparam int unsigned IRQ_OVERRUN     = 32'h04;
  localparam int unsigned IRQ_CELL_COUNT  = 32'h10;
  localparam int unsigned IRQ_OUTBUF_DROP = 32'h20;
  localparam int unsigned IRQ_MON_DROP    = 32'h40;

  typedef enum int {
    OUTCOME_FOUND,
    OUTCOME_RETRY,
    OUTCOME_LOSS,
    OUTCOME_RELOCK
  } outcome_e;

  typedef enum int {
    DROP_OUTBUF,
    DROP_OVERRUN,
    DROP_CELL_COUNT,
    DROP_MONITOR
  } drop_e;

  typedef enum int {
    APB_TABLE_REFUSED,
    APB_TABLE_STROBES,
    APB_READ_ONLY,
    APB_UNALIGNED,
    APB_UNMAPPED
  } apb_error_e;

  // Sampled values
  int        cov_mode;
  int        cov_guard;
  int        cov_constel;
  int        cov_soft4;
  int        cov_blind;
  outcome_e  cov_outcome;
  drop_e     cov_drop;
  bit        cov_flagged;
  apb_error_e cov_apb;

  covergroup cg_format;
    cp_mode : coverpoint cov_mode {bins mode_2k = {0}; bins mode_8k = {1};}
    cp_guard : coverpoint cov_guard {
      bins g32 = {0};
      bins g16 = {1};
      bins g8 = {2};
      bins g4 = {3};
    }
    // constellation and alpha in one point, because crosses cannot exclude
    // the hierarchical QPSK combinations
    cp_constel : coverpoint cov_constel {
      bins qpsk = {0};
      bins qam16 = {1};
      bins qam64 = {2};
      bins qam16_a1 = {5};
      bins qam16_a2 = {9};
      bins qam16_a4 = {13};
      bins qam64_a1 = {6};
      bins qam64_a2 = {10};
      bins qam64_a4 = {14};
    }
    cp_soft : coverpoint cov_soft4 {bins soft3 = {0}; bins soft4 = {1};}
    x_format : cross cp_mode, cp_guard, cp_constel, cp_soft;
  endgroup

  covergroup cg_acquisition;
    cp_outcome : coverpoint cov_outcome {
      bins found = {OUTCOME_FOUND};
      bins retry = {OUTCOME_RETRY};
      bins loss = {OUTCOME_LOSS};
      bins relock = {OUTCOME_RELOCK};
    }
    cp_blind : coverpoint cov_blind {bins known = {0}; bins blind = {1};}
    cp_mode : coverpoint cov_mode {bins mode_2k = {0}; bins mode_8k = {1};}
    x_outcome : cross cp_outcome, cp_mode;
  endgroup

  covergroup cg_drop;
    cp_cause : coverpoint cov_drop {
      bins outbuf = {DROP_OUTBUF};
      bins overrun = {DROP_OVERRUN};
      bins cell_count = {DROP_CELL_COUNT};
      bins monitor = {DROP_MONITOR};
    }
  endgroup

  covergroup cg_drop_flag;
    cp_flag : coverpoint cov_flagged {bins drop_flag = {1};}
  endgroup

  covergroup cg_apb_error;
    cp_error : coverpoint cov_apb {
      bins table_refused = {APB_TABLE_REFUSED};
      bins table_strobes = {APB_TABLE_STROBES};
      bins read_only = {APB_READ_ONLY};
      bins unaligned = {APB_UNALIGNED};
      bins unmapped = {APB_UNMAPPED};
    }
  endgroup

  cg_format      format_cov      = new;
  cg_acquisition acquisition_cov = new;
  cg_drop        drop_cov        = new;
  cg_drop_flag   drop_flag_cov   = new;
  cg_apb_error   apb_cov         = new;

  // Register space
  function automatic bit is_mapped(int unsigned address);
    if (address <= 32'h014) return 1;
    if (address >= 32'h020 && address <= 32'h060) return 1;
    if (address >= CFG_MODE && address <= 32'h124) return 1;
    if (address >= CFG_MODE + ACTIVE_DELTA && address <= 32'h1A4) return 1;
    return 0;
  endfunction

  function automatic bit is_read_only(int unsigned address);
    if (address == 32'h000 || address == STATUS || address == 32'h014) return 1;
    if (address >= 32'h020 && address <= 32'h038) return 1;
    if (address == 32'h060) return 1;
    return address >= CFG_MODE + ACTIVE_DELTA;
  endfunction

  function automatic int unsigned data_cells(int unsigned cells, int mode);
    return (mode != 0) ? (cells >> 16) & 32'h1FFF : cells & 32'h1FFF;
  endfunction

  function automatic int unsigned hp_beats(int unsigned demap, int unsigned cells, int mode);
    int unsigned constel = demap & 3;
    int unsigned alpha = (demap >> 2) & 3;
    return (alpha != 0) ? data_cells(cells, mode) : data_cells(cells, mode) * (constel + 1);
  endfunction

  // Configuration as firmware committed it
  int unsigned shadow_demap;
  int unsigned shadow_cells;
  int unsigned shadow_blind;
  int unsigned active_demap;
  int unsigned active_cells;
  int unsigned pending_demap;
  int unsigned pending_cells;
  bit          pending;
  int          guard_in_use;
  int          mode_in_use;

  // Acquisition state seen through the registers
  bit          enabled;
  bit          locked;
  bit          loss_since_lock;
  int unsigned irq_seen;

  // HP packet in progress
  int          packet_beats;
  bit          packet_soft4;
  int unsigned unmatched;

  function automatic void reset_state();
    shadow_demap    = DEMAP_RESET;
    shadow_cells    = CELLS_RESET;
    shadow_blind    = 0;
    active_demap    = DEMAP_RESET;
    active_cells    = CELLS_RESET;
    pending         = 0;
    guard_in_use    = 3;
    mode_in_use     = 0;
    enabled         = 0;
    locked          = 0;
    loss_since_lock = 0;
    irq_seen        = 0;
    packet_beats    = 0;
  endfunction

  initial begin
    reset_state();
    unmatched = 0;
  end

  function automatic void sample_outcome(outcome_e outcome);
    cov_outcome = outcome;
    cov_blind   = int'(shadow_blind);
    cov_mode    = mode_in_use;
    acquisition_cov.sample();
  endfunction

  function automatic void sample_drop(drop_e cause);
    cov_drop = cause;
    drop_cov.sample();
  endfunction

  function automatic void sample_apb_error(apb_error_e kind);
    cov_apb = kind;
    apb_cov.sample();
  endfunction

  // Events raised by a read, whether firmware polls the register or reads it once
  function automatic void observe_irq(int unsigned value);
    int unsigned rising = value & ~irq_seen;
    // Disabling a locked receiver also sets LOSS, which is no loss of signal
    if ((rising & IRQ_LOSS) != 0 && enabled) begin
      sample_outcome(OUTCOME_LOSS);
      loss_since_lock = 1;
    end
    if ((rising & IRQ_OVERRUN) != 0) sample_drop(DROP_OVERRUN);
    if ((rising & IRQ_CELL_COUNT) != 0) sample_drop(DROP_CELL_COUNT);
    if ((rising & IRQ_OUTBUF_DROP) != 0) sample_drop(DROP_OUTBUF);
    if ((rising & IRQ_MON_DROP) != 0) sample_drop(DROP_MONITOR);
    irq_seen = value;
  endfunction

  function automatic void observe_read(int unsigned address, int unsigned value);
    case (address)
      STATUS: begin
        mode_in_use  = int'((value >> 5) & 1);
        guard_in_use = int'((value >> 6) & 3);
        if ((value & 32'hF) == 9) sample_outcome(OUTCOME_RETRY);
        if ((value & 32'h10) != 0 && !locked)
          sample_outcome(loss_since_lock ? OUTCOME_RELOCK : OUTCOME_FOUND);
        if ((value & 32'h10) != 0) loss_since_lock = 0;
        locked = (value & 32'h10) != 0;
        if (pending && (value & 32'h200) == 0) begin
          active_demap = pending_demap;
          active_cells = pending_cells;
          pending      = 0;
        end
      end
      IRQ_STATUS: observe_irq(value);
      ACQ: begin
        if (((value >> 8) & 32'hFF) != 0) sample_outcome(OUTCOME_RETRY);
        if ((value >> 16) != 0) sample_outcome(OUTCOME_RELOCK);
      end
      OUTBUF_DROPS: if (value != 0) sample_drop(DROP_OUTBUF);
      OVERRUNS: if (value != 0) sample_drop(DROP_OVERRUN);
      CELL_ERRORS: if (value != 0) sample_drop(DROP_CELL_COUNT);
      MON_DROPS: if (value != 0) sample_drop(DROP_MONITOR);
      CFG_DEMAP + ACTIVE_DELTA: active_demap = value;
      CFG_CELLS + ACTIVE_DELTA: active_cells = value;
      default: ;
    endcase
  endfunction

  function automatic void observe_write(int unsigned address, int unsigned value);
    case (address)
      CTRL: begin
        if ((value & 2) != 0) begin
          pending_demap = shadow_demap;
          pending_cells = shadow_cells;
          pending       = 1;
        end
        if ((value & 1) != 0 && !enabled) begin
          locked          = 0;
          loss_since_lock = 0;
        end
        enabled = (value & 1) != 0;
      end
      CFG_MODE: shadow_blind = value & 1;
      CFG_DEMAP: shadow_demap = value;
      CFG_CELLS: shadow_cells = value;
      default: ;
    endcase
  endfunction

  function automatic void observe_error(int unsigned address, bit write, int unsigned strobes);
    if (address >= TABLE_BASE && write)
      sample_apb_error(strobes == 32'hF ? APB_TABLE_REFUSED : APB_TABLE_STROBES);
    else if ((address & 3) != 0) sample_apb_error(APB_UNALIGNED);
    else if (address < TABLE_BASE && is_mapped(address) && write && is_read_only(address))
      sample_apb_error(APB_READ_ONLY);
    else if (address >= TABLE_BASE || !is_mapped(address)) sample_apb_error(APB_UNMAPPED);
  endfunction

  // A delivered symbol takes its alpha from the committed configuration that
  // explains its beat count. An alpha change alone keeps the count, so the
  // symbols framed just before such a commit may be counted with the new alpha.
  function automatic void close_symbol();
    int unsigned demap;
    int          mode = -1;
    for (int m = 0; m < 2; m++)
      if (hp_beats(active_demap, active_cells, m) == packet_beats) mode = m;
    if (mode < 0 && pending) begin
      for (int m = 0; m < 2; m++)
        if (hp_beats(pending_demap, pending_cells, m) == packet_beats) mode = m;
      if (mode >= 0) begin
        active_demap = pending_demap;
        active_cells = pending_cells;
        pending      = 0;
      end
    end
    if (mode < 0) begin
      unmatched++;
      return;
    end
    demap       = active_demap;
    cov_mode    = mode;
    cov_guard   = guard_in_use;
    cov_constel = int'((demap & 3) | (((demap >> 2) & 3) << 2));
    cov_soft4   = int'(packet_soft4);
    format_cov.sample();
  endfunction

  // Processing-domain reset returns the registers to their reset values
  always @(negedge rst_n) reset_state();

  // Blocking assignments on purpose: each sample() must see the values set before it
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (rst_n && psel && penable && pready) begin
      if (pslverr) observe_error(int'(paddr), pwrite, int'(pstrb));
      else if (pwrite) observe_write(int'(paddr), pwdata);
      else observe_read(int'(paddr), prdata);
    end

    if (rst_n && hp_tvalid && hp_tready) begin
      if (packet_beats == 0) begin
        packet_soft4 = 0;
        if (hp_tuser[16]) begin
          cov_flagged = 1;
          drop_flag_cov.sample();
        end
      end
      packet_beats++;
      for (int i = 0; i < 2; i++)
        if ($signed(hp_tdata[4*i+:4]) > 3 || $signed(hp_tdata[4*i+:4]) < -3) packet_soft4 = 1;
      if (hp_tlast) begin
        close_symbol();
        packet_beats = 0;
      end
    end

    if (rst_n && mon_tvalid && mon_tready && mon_tuser[29]) sample_drop(DROP_MONITOR);
  end
  /* verilator lint_on BLKSEQ */

  final
    if (unmatched != 0)
      $display("functional coverage: %0d HP symbols match no committed configuration", unmatched);
endmodule

bind scv_tb_top scv_tb_cov u_cov (
  .clk       (clk),
  .rst_n     (apb_if.rst_n),
  .psel      (apb_if.psel),
  .penable   (apb_if.penable),
  .pwrite    (apb_if.pwrite),
  .paddr     (apb_if.paddr),
  .pstrb     (apb_if.pstrb),
  .pready    (apb_if.pready),
  .prdata    (apb_if.prdata),
  .pwdata    (apb_if.pwdata),
  .pslverr   (apb_if.pslverr),
  .hp_tvalid (hp_if.tvalid),
  .hp_tready (hp_if.tready),
  .hp_tlast  (hp_if.tlast),
  .hp_tdata  (hp_if.tdata),
  .hp_tuser  (hp_if.tuser),
  .mon_tvalid(mon_if.tvalid),
  .mon_tready(mon_if.tready),
  .mon_tuser (mon_if.tuser)
);
