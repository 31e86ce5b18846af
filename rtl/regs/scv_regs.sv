// APB4 registers, table access, shadow configuration and statistics
//
// We decode each APB transfer while it is in its setup phase and answer register
// accesses from that registered decode without wait states. Table accesses go
// through scv_regs_table to the owning unit and complete when the owner has
// taken the write or returned the read word. The active
// configuration copies the shadow only on the framer's boundary strobe.
module scv_regs
  import scv_pkg::*;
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

  localparam int unsigned DATA_W = APB_DATA_W;
  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam logic [DATA_W-1:0] ID_VALUE = 32'h5C0F_0100;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 18'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 18'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 18'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 18'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 18'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_TPS_FIFO = 18'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_FREQ = 18'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_RATE = 18'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_INT_OFFSET = 18'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACQ = 18'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_MER = 18'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_MER_SYMBOL = 18'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_CYCLES = 18'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATS = 18'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SPREAD = 18'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_SHADOW = 18'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_ACTIVE = 18'h180;

  // Statistics, in address order from ADDR_STATS
  localparam int unsigned STAT_CYCLES_MAX = 0;
  localparam int unsigned STAT_CLIP0 = 1;
  localparam int unsigned STAT_CLIP1 = 2;
  localparam int unsigned STAT_OVERRUNS = 3;
  localparam int unsigned STAT_OUTBUF_DROPS = 4;
  localparam int unsigned STAT_CELL_ERRORS = 5;
  localparam int unsigned STAT_MON_DROPS = 6;
  localparam int unsigned STAT_DELIVERED = 7;
  localparam int unsigned STAT_GAPS = 8;
  localparam int unsigned NUM_STATS = 9;
  localparam int unsigned STAT_IDX_W = $clog2(NUM_STATS);

  // Configuration words from CFG_MODE to CFG_LOCK
  localparam int unsigned CFG_MODE = 0;
  localparam int unsigned CFG_DEMAP = 1;
  localparam int unsigned CFG_FRONT = 2;
  localparam int unsigned CFG_CELLS = 3;
  localparam int unsigned CFG_CHEST = 4;
  localparam int unsigned CFG_SPREAD01 = 5;
  localparam int unsigned CFG_SPREAD2 = 6;
  localparam int unsigned CFG_LOOPS = 7;
  localparam int unsigned CFG_TIMING = 8;
  localparam int unsigned CFG_LOCK = 9;
  localparam int unsigned NUM_CFG_WORDS = 10;
  localparam int unsigned CFG_IDX_W = $clog2(NUM_CFG_WORDS);

  localparam logic [NUM_CFG_WORDS-1:0][DATA_W-1:0] CFG_RESET_WORDS = {
    32'h0000_0042,
    32'h0400_0000,
    32'h0000_8484,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0036,
    32'h17A0_05E8,
    32'h0006_4020,
    32'h0000_0012,
    32'h0000_001C
  };

  // Table regions, one word per entry
  localparam logic [APB_ADDR_W-1:0] BASE_CPLIST_2K = 18'h08000;
  localparam logic [APB_ADDR_W-1:0] BASE_CPLIST_8K = 18'h08400;
  localparam logic [APB_ADDR_W-1:0] BASE_BITPERM = 18'h09000;
  localparam logic [APB_ADDR_W-1:0] BASE_CMAP_2K = 18'h10000;
  localparam logic [APB_ADDR_W-1:0] BASE_CMAP_8K = 18'h18000;
  localparam logic [APB_ADDR_W-1:0] BASE_SYMPERM_2K = 18'h20000;
  localparam logic [APB_ADDR_W-1:0] BASE_SYMPERM_8K = 18'h28000;
  localparam int unsigned BITPERM_ENTRIES = 6 * BIT_PERM_LEN;

  localparam int unsigned APB_WAIT_MAX = 16;
  localparam int unsigned WAIT_W = 5;

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_CTRL,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_TPS_FIFO,
    REG_FREQ,
    REG_RATE,
    REG_INT_OFFSET,
    REG_ACQ,
    REG_MER,
    REG_MER_SYMBOL,
    REG_CYCLES,
    REG_STAT,
    REG_SPREAD,
    REG_SHADOW,
    REG_ACTIVE,
    REG_TABLE
  } reg_e;

  typedef struct packed {
    reg_e                  kind;
    logic [STAT_IDX_W-1:0] stat;
    logic [CFG_IDX_W-1:0]  word;
    scv_tbl_sel_e          sel;
    scv_mode_e             region;
    logic [TBL_ADDR_W-1:0] entry;
  } decode_t;

  // Configuration word packing
  function automatic logic [DATA_W-1:0] cfg_word(scv_cfg_t c, logic [CFG_IDX_W-1:0] index);
    logic [DATA_W-1:0] w;
    w = '0;
    case (int'(index))
      CFG_MODE: begin
        w[0]   = c.blind;
        w[1]   = c.mode;
        w[3:2] = c.guard;
        w[4]   = c.input_zif;
        w[5]   = c.afc_tuner;
        w[6]   = c.parity;
      end
      CFG_DEMAP: begin
        w[1:0] = c.constel;
        w[3:2] = c.alpha;
        w[4]   = c.soft4;
      end
      CFG_FRONT: begin
        w[0]     = c.iq_enable;
        w[1]     = c.blank_enable;
        w[5:2]   = c.blank_factor;
        w[6]     = c.notch_enable;
        w[15:8]  = c.agc_target;
        w[19:16] = c.agc_shift;
      end
      CFG_CELLS: begin
        w[12:0]  = 13'(c.data_cells_2k);
        w[28:16] = 13'(c.data_cells_8k);
      end
      CFG_CHEST: begin
        w[0]   = c.fi_auto;
        w[2:1] = c.fi_set;
        w[7:4] = c.noise_shift;
      end
      CFG_SPREAD01: begin
        w[11:0]  = c.spread_thr0;
        w[27:16] = c.spread_thr1;
      end
      CFG_SPREAD2: w[11:0] = c.spread_thr2;
      CFG_LOOPS: begin
        w[3:0]   = c.afc_kp;
        w[7:4]   = c.afc_ki;
        w[11:8]  = c.tim_kp;
        w[15:12] = c.tim_ki;
      end
      CFG_TIMING: begin
        w[15:0]  = c.tuner_settle;
        w[31:16] = c.starve_timeout;
      end
      CFG_LOCK: begin
        w[3:0] = c.lock_symbols;
        w[7:4] = c.loss_symbols;
      end
      default: w = '0;
    endcase
    return w;
  endfunction

  function automatic scv_cfg_t cfg_load(scv_cfg_t c, logic [CFG_IDX_W-1:0] index,
                                        logic [DATA_W-1:0] w);
    scv_cfg_t n;
    n = c;
    case (int'(index))
      CFG_MODE: begin
        n.blind     = w[0];
        n.mode      = scv_mode_e'(w[1]);
        n.guard     = scv_guard_e'(w[3:2]);
        n.input_zif = w[4];
        n.afc_tuner = w[5];
        n.parity    = w[6];
      end
      CFG_DEMAP: begin
        n.constel = scv_const_e'(w[1:0]);
        n.alpha   = scv_alpha_e'(w[3:2]);
        n.soft4   = w[4];
      end
      CFG_FRONT: begin
        n.iq_enable    = w[0];
        n.blank_enable = w[1];
        n.blank_factor = w[5:2];
        n.notch_enable = w[6];
        n.agc_target   = w[15:8];
        n.agc_shift    = w[19:16];
      end
      CFG_CELLS: begin
        n.data_cells_2k = CARRIER_W'(w[12:0]);
        n.data_cells_8k = CARRIER_W'(w[28:16]);
      end
      CFG_CHEST: begin
        n.fi_auto     = w[0];
        n.fi_set      = w[2:1];
        n.noise_shift = w[7:4];
      end
      CFG_SPREAD01: begin
        n.spread_thr0 = w[11:0];
        n.spread_thr1 = w[27:16];
      end
      CFG_SPREAD2: n.spread_thr2 = w[11:0];
      CFG_LOOPS: begin
        n.afc_kp = w[3:0];
        n.afc_ki = w[7:4];
        n.tim_kp = w[11:8];
        n.tim_ki = w[15:12];
      end
      CFG_TIMING: begin
        n.tuner_settle   = w[15:0];
        n.starve_timeout = w[31:16];
      end
      CFG_LOCK: begin
        n.lock_symbols = w[3:0];
        n.loss_symbols = w[7:4];
      end
      default: n = c;
    endcase
    return n;
  endfunction

  function automatic scv_cfg_t cfg_reset_value();
    scv_cfg_t c;
    c = '0;
    for (int i = 0; i < NUM_CFG_WORDS; i++) begin
      c = cfg_load(c, CFG_IDX_W'(i), CFG_RESET_WORDS[i]);
    end
    return c;
  endfunction

  localparam scv_cfg_t CFG_RESET = cfg_reset_value();

  function automatic logic in_region(logic [APB_ADDR_W-1:0] addr, logic [APB_ADDR_W-1:0] base,
                                     int unsigned entries);
    return (addr >= base) && ({1'b0, addr} < ({1'b0, base} + (APB_ADDR_W + 1)'(4 * entries)));
  endfunction

  function automatic logic [DATA_W-1:0] sat_inc(logic [DATA_W-1:0] value);
    return (&value) ? value : value + 1'b1;
  endfunction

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

  always_comb begin
    decode = '0;
    decode.kind = REG_NONE;
    decode.sel = TBL_CMAP;
    decode.region = MODE_2K;
    if (paddr[1:0] == 2'b00) begin
      case (paddr)
        ADDR_ID:         decode.kind = REG_ID;
        ADDR_CTRL:       decode.kind = REG_CTRL;
        ADDR_STATUS:     decode.kind = REG_STATUS;
        ADDR_IRQ_STATUS: decode.kind = REG_IRQ_STATUS;
        ADDR_IRQ_ENABLE: decode.kind = REG_IRQ_ENABLE;
        ADDR_TPS_FIFO:   decode.kind = REG_TPS_FIFO;
        ADDR_FREQ:       decode.kind = REG_FREQ;
        ADDR_RATE:       decode.kind = REG_RATE;
        ADDR_INT_OFFSET: decode.kind = REG_INT_OFFSET;
        ADDR_ACQ:        decode.kind = REG_ACQ;
        ADDR_MER:        decode.kind = REG_MER;
        ADDR_MER_SYMBOL: decode.kind = REG_MER_SYMBOL;
        ADDR_CYCLES:     decode.kind = REG_CYCLES;
        ADDR_SPREAD:     decode.kind = REG_SPREAD;
        default:         decode.kind = REG_NONE;
      endcase

      if (in_region(paddr, ADDR_STATS, NUM_STATS)) begin
        decode.kind = REG_STAT;
        decode.stat = STAT_IDX_W'((paddr - ADDR_STATS) >> 2);
      end
      if (in_region(paddr, ADDR_SHADOW, NUM_CFG_WORDS)) begin
        decode.kind = REG_SHADOW;
        decode.word = CFG_IDX_W'((paddr - ADDR_SHADOW) >> 2);
      end
      if (in_region(paddr, ADDR_ACTIVE, NUM_CFG_WORDS)) begin
        decode.kind = REG_ACTIVE;
        decode.word = CFG_IDX_W'((paddr - ADDR_ACTIVE) >> 2);
      end

      // Tables
      if (in_region(paddr, BASE_CPLIST_2K, CP_LIST_2K)) begin
        decode.kind   = REG_TABLE;
        decode.sel    = TBL_CPLIST;
        decode.region = MODE_2K;
        decode.entry  = TBL_ADDR_W'((paddr - BASE_CPLIST_2K) >> 2);
      end
      if (in_region(paddr, BASE_CPLIST_8K, CP_LIST_8K)) begin
        decode.kind   = REG_TABLE;
        decode.sel    = TBL_CPLIST;
        decode.region = MODE_8K;
        decode.entry  = TBL_ADDR_W'((paddr - BASE_CPLIST_8K) >> 2);
      end
      if (in_region(paddr, BASE_BITPERM, BITPERM_ENTRIES)) begin
        decode.kind   = REG_TABLE;
        decode.sel    = TBL_BITPERM;
        decode.region = MODE_2K;
        decode.entry  = TBL_ADDR_W'((paddr - BASE_BITPERM) >> 2);
      end
      if (in_region(paddr, BASE_CMAP_2K, 1 << FFT_LOG2_2K)) begin
        decode.kind   = REG_TABLE;
        decode.sel    = TBL_CMAP;
        decode.region = MODE_2K;
        decode.entry  = TBL_ADDR_W'((paddr - BASE_CMAP_2K) >> 2);
      end
      if (in_region(paddr, BASE_CMAP_8K, 1 << FFT_LOG2_8K)) begin
        decode.kind   = REG_TABLE;
        decode.sel    = TBL_CMAP;
        decode.region = MODE_8K;
        decode.entry  = TBL_ADDR_W'((paddr - BASE_CMAP_8K) >> 2);
      end
      if (in_region(paddr, BASE_SYMPERM_2K, SYM_PERM_2K)) begin
        decode.kind   = REG_TABLE;
        decode.sel    = TBL_SYMPERM;
        decode.region = MODE_2K;
        decode.entry  = TBL_ADDR_W'((paddr - BASE_SYMPERM_2K) >> 2);
      end
      if (in_region(paddr, BASE_SYMPERM_8K, SYM_PERM_8K)) begin
        decode.kind   = REG_TABLE;
        decode.sel    = TBL_SYMPERM;
        decode.region = MODE_8K;
        decode.entry  = TBL_ADDR_W'((paddr - BASE_SYMPERM_8K) >> 2);
      end
    end
  end

  // Register state
  scv_cfg_t                              shadow_q;
  scv_cfg_t                              active_q;
  logic                                  enable_q;
  logic                                  commit_pending_q;
  logic                                  resync_q;
  logic     [NUM_EVENTS-2:0]             irq_status_q;
  logic     [NUM_EVENTS-1:0]             irq_enable_q;
  logic                                  locked_q;
  logic     [ NUM_STATS-1:0][DATA_W-1:0] stat_q;
  logic     [          15:0]             mer_q;
  logic     [ SYM_CNT_W-1:0]             mer_symbol_q;
  logic     [  SPREAD_W-1:0]             spread_q;
  logic     [           1:0]             fi_set_q;
  logic                                  irq_q;

  // Transfer state
  decode_t                               access_q;
  logic                                  wstrb_full_q;
  logic     [TBL_DATA_W-1:0]             tbl_rdata;
  logic                                  tbl_start;
  logic                                  tbl_idle;
  logic                                  tbl_finished;
  logic                                  tbl_error;

  logic                                  access_phase;
  logic                                  reg_done;
  logic                                  tbl_done;
  logic                                  reg_error;
  logic                                  reg_write;
  logic                                  reg_read;
  logic     [    DATA_W-1:0]             strobe_mask;
  logic     [    DATA_W-1:0]             read_value;
  logic                                  tables_free;

  assign access_phase = alive_q && psel && penable;
  assign reg_done = access_phase && (access_q.kind != REG_TABLE);
  assign tbl_done = access_phase && (access_q.kind == REG_TABLE) && tbl_finished;

  // A write to a statistic clears it, so it is the one read-only write that succeeds
  always_comb begin
    case (access_q.kind)
      REG_NONE: reg_error = 1'b1;
      REG_CTRL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_STAT, REG_SHADOW: reg_error = 1'b0;
      default: reg_error = pwrite;
    endcase
  end

  assign reg_write = reg_done && pwrite && !reg_error;
  assign reg_read = reg_done && !pwrite;

  assign pready = reg_done || tbl_done;
  assign pslverr = (reg_done && reg_error) || (tbl_done && tbl_error);

  for (genvar i = 0; i < STRB_W; i++) begin : g_strobe
    assign strobe_mask[8*i+:8] = {8{pstrb[i]}};
  end

  assign tables_free = !enable_q && (busy_modes == 2'b00);

  // Read value
  always_comb begin
    read_value = '0;
    case (access_q.kind)
      REG_ID:         read_value = ID_VALUE;
      REG_CTRL:       read_value = {30'b0, commit_pending_q, enable_q};
      REG_STATUS: begin
        read_value[3:0]   = ctrl_status.state;
        read_value[4]     = ctrl_status.locked;
        read_value[5]     = ctrl_status.mode;
        read_value[7:6]   = ctrl_status.guard;
        read_value[8]     = adc_in_reset;
        read_value[9]     = commit_pending_q;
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
      REG_ACQ:        read_value = {ctrl_status.relocks, 8'b0, ctrl_status.acq_symbols};
      REG_MER:        read_value = DATA_W'(mer_q);
      REG_MER_SYMBOL: read_value = DATA_W'(mer_symbol_q);
      REG_CYCLES:     read_value = sym_cycles;
      REG_STAT:       read_value = stat_q[access_q.stat];
      REG_SPREAD:     read_value = DATA_W'({fi_set_q, spread_q});
      REG_SHADOW:     read_value = cfg_word(shadow_q, access_q.word);
      REG_ACTIVE:     read_value = cfg_word(active_q, access_q.word);
      default:        read_value = '0;
    endcase
  end

  // Setup-phase capture
  // The decode is also taken in access-phase cycles before alive_q, so a
  // transfer started inside the reset window completes with reset values.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q     <= '0;
      wstrb_full_q <= 1'b0;
    end else if (psel && (!penable || !alive_q)) begin
      access_q     <= decode;
      wstrb_full_q <= &pstrb;
    end
  end

  assign prdata = (access_q.kind == REG_TABLE) ? DATA_W'(tbl_rdata) : read_value;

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

  scv_cfg_t shadow_next;

  always_comb begin
    shadow_next = shadow_q;
    if (reg_write && (access_q.kind == REG_SHADOW)) begin
      shadow_next = cfg_load(
        shadow_q,
        access_q.word,
        (cfg_word(
          shadow_q, access_q.word) & ~strobe_mask) | (pwdata & strobe_mask)
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q         <= CFG_RESET;
      active_q         <= CFG_RESET;
      enable_q         <= 1'b0;
      commit_pending_q <= 1'b0;
      resync_q         <= 1'b0;
      irq_status_q     <= '0;
      irq_enable_q     <= '0;
      locked_q         <= 1'b0;
      irq_q            <= 1'b0;
    end else begin
      shadow_q <= shadow_next;

      if (reg_write && (access_q.kind == REG_CTRL) && pstrb[0]) begin
        enable_q <= pwdata[0];
      end
      resync_q <= resync_write;

      // A commit written in the strobe cycle stays pending for the next strobe,
      // while a shadow write in that cycle joins the pending commit
      if (boundary && commit_pending_q) begin
        active_q <= shadow_next;
      end
      if (commit_write) begin
        commit_pending_q <= 1'b1;
      end else if (boundary) begin
        commit_pending_q <= 1'b0;
      end

      if (reg_write && (access_q.kind == REG_IRQ_ENABLE)) begin
        irq_enable_q <= (irq_enable_q & ~strobe_mask[NUM_EVENTS-1:0])
                      | (pwdata[NUM_EVENTS-1:0] & strobe_mask[NUM_EVENTS-1:0]);
      end

      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      locked_q     <= ctrl_status.locked;
      irq_q        <= |({events.tps_avail, irq_status_q} & irq_enable_q);
    end
  end

  assign cfg = active_q;
  assign irq = irq_q && alive_q;

  assign rx_enable = enable_q;
  assign resync    = resync_q && enable_q;

  // Statistics and monitor values
  logic [NUM_STATS-1:0] stat_event;
  logic [NUM_STATS-1:0] stat_clear;

  always_comb begin
    stat_event = '0;
    stat_event[STAT_CLIP0] = clip[0];
    stat_event[STAT_CLIP1] = clip[1];
    stat_event[STAT_OVERRUNS] = events.overrun;
    stat_event[STAT_OUTBUF_DROPS] = events.outbuf_drop;
    stat_event[STAT_CELL_ERRORS] = events.cell_count;
    stat_event[STAT_MON_DROPS] = events.mon_drop;
    stat_event[STAT_DELIVERED] = sym_delivered;
    stat_event[STAT_GAPS] = events.gap;
    for (int i = 0; i < NUM_STATS; i++) begin
      stat_clear[i] = reg_write && (access_q.kind == REG_STAT) && (int'(access_q.stat) == i);
    end
  end

  // An event in the clearing cycle is counted into the cleared value
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_q <= '0;
    end else begin
      for (int i = 0; i < NUM_STATS; i++) begin
        if (i == STAT_CYCLES_MAX) begin
          if (stat_clear[i]) begin
            stat_q[i] <= '0;
          end else if (sym_cycles > stat_q[i]) begin
            stat_q[i] <= sym_cycles;
          end
        end else if (stat_clear[i]) begin
          stat_q[i] <= DATA_W'(stat_event[i]);
        end else if (stat_event[i]) begin
          stat_q[i] <= sat_inc(stat_q[i]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mer_q        <= '0;
      mer_symbol_q <= '0;
      spread_q     <= '0;
      fi_set_q     <= '0;
    end else begin
      if (mer.valid) begin
        mer_q        <= mer.mer_db;
        mer_symbol_q <= mer.count;
      end
      if (chest_result.valid) begin
        spread_q <= chest_result.spread;
        fi_set_q <= chest_result.fi_set;
      end
    end
  end

  // TPS FIFO pop, only for a word that is read as valid
  assign tps_pop   = reg_read && (access_q.kind == REG_TPS_FIFO) && tps_word[DATA_W-1];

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
      .blind           (active_q.blind),
      .mode            (active_q.mode),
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

  // Configuration changes only on the boundary strobe
  a_cfg_on_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) !boundary |=> $stable(cfg));

  a_pending_applies :
  assert property (@(posedge clk) disable iff (!rst_n)
    boundary && commit_pending_q |=> cfg == $past(
      shadow_next
  ));

  a_pready_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    access_phase && !pready |-> 32'(apb_wait_q) < APB_WAIT_MAX - 1);

  a_no_pready_in_reset_window :
  assert property (@(posedge clk) disable iff (!rst_n) !alive_q |-> !pready && !irq && !rx_enable);

  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  a_tps_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tps_pop |-> tps_word[DATA_W-1]);
`endif

endmodule
