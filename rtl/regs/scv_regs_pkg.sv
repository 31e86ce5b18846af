// Register map, configuration word layout and address decode types of scv_regs
package scv_regs_pkg;
  import scv_pkg::*;

  localparam int unsigned DATA_W = APB_DATA_W;
  localparam logic [DATA_W-1:0] ID_VALUE = 32'h5C0F_0100;

  // Longest table access, in cycles from the start of the access phase
  localparam int unsigned APB_WAIT_MAX = 16;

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
  localparam int unsigned CFG_R2C = 10;
  localparam int unsigned NUM_CFG_WORDS = 11;
  localparam int unsigned CFG_IDX_W = $clog2(NUM_CFG_WORDS);

  localparam logic [NUM_CFG_WORDS-1:0][DATA_W-1:0] CFG_RESET_WORDS = {
    32'h0054_0CC4,
    32'h0000_0042,
    32'h0400_0000,
    32'h0000_8484,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0036,
    32'h17A0_05E8,
    32'h5506_4020,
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
  localparam logic [APB_ADDR_W-1:0] TABLE_SPACE = BASE_CPLIST_2K;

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
        w[22:20] = c.dc_trim;
        w[26:24] = c.blank_pre;
        w[30:28] = c.blank_post;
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
      CFG_R2C: begin
        w[11:0]  = c.level_target;
        w[19:16] = c.notch_lock_shift;
        w[23:20] = c.notch_release_shift;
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
        n.dc_trim      = w[22:20];
        n.blank_pre    = w[26:24];
        n.blank_post   = w[30:28];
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
      CFG_R2C: begin
        n.level_target        = w[11:0];
        n.notch_lock_shift    = w[19:16];
        n.notch_release_shift = w[23:20];
      end
      default:     n = c;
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

  // Registers whose write is refused; a write to a statistic clears it instead
  function automatic logic read_only_register(logic [APB_ADDR_W-1:0] addr);
    return (addr inside {ADDR_ID, ADDR_STATUS, ADDR_TPS_FIFO, ADDR_FREQ, ADDR_RATE,
                         ADDR_INT_OFFSET, ADDR_ACQ, ADDR_MER, ADDR_MER_SYMBOL, ADDR_CYCLES,
                         ADDR_SPREAD}) || in_region(addr, ADDR_ACTIVE, NUM_CFG_WORDS);
  endfunction

endpackage
