// Shared widths, configuration, symbol tag and inter-unit stream types
package scv_pkg;

  // Build sizes
`ifdef SCV_SMALL
  localparam int unsigned MAX_FFT_LOG2 = 6;
  localparam int unsigned FFT_LOG2_2K = 4;
  localparam int unsigned FFT_LOG2_8K = 6;
  localparam int unsigned CARRIERS_2K = 5;
  localparam int unsigned CARRIERS_8K = 16;
  localparam int unsigned CP_LIST_2K = 2;
  localparam int unsigned CP_LIST_8K = 4;
  localparam int unsigned SYM_PERM_2K = 3;
  localparam int unsigned SYM_PERM_8K = 12;
`else
  localparam int unsigned MAX_FFT_LOG2 = 13;
  localparam int unsigned FFT_LOG2_2K = 11;
  localparam int unsigned FFT_LOG2_8K = 13;
  localparam int unsigned CARRIERS_2K = 1705;
  localparam int unsigned CARRIERS_8K = 6817;
  localparam int unsigned CP_LIST_2K = 64;
  localparam int unsigned CP_LIST_8K = 256;
  localparam int unsigned SYM_PERM_2K = 1512;
  localparam int unsigned SYM_PERM_8K = 6048;
`endif

  localparam int unsigned MAX_FFT_SIZE = 1 << MAX_FFT_LOG2;
  localparam int unsigned NUM_BRANCHES = 2;
  localparam int unsigned BRANCH_W = (NUM_BRANCHES > 1) ? $clog2(NUM_BRANCHES) : 1;

  // Clocking of the frequency domain
  localparam int unsigned CELL_CYCLES = 4;
  localparam int unsigned CYCLES_PER_SAMPLE = 46;

  // Datapath widths
  localparam int unsigned ADC_W = 12;
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned RSI_W = 32;
  localparam int unsigned FFT_W = 18;
  localparam int unsigned EXP_W = 5;
  localparam int unsigned CELL_W = 12;
  localparam int unsigned CHAN_W = 12;
  localparam int unsigned EQ_W = 12;
  localparam int unsigned EQ_FRAC = 9;
  localparam int unsigned CSI_W = 8;
  localparam int unsigned SOFT_W = 4;
  localparam int unsigned BITS_PER_CELL = 6;
  localparam int unsigned CARRIER_W = MAX_FFT_LOG2;
  localparam int unsigned SYM_CNT_W = 16;
  localparam int unsigned NCO_W = 24;
  localparam int unsigned PHASE_W = 16;
  localparam int unsigned RATE_W = 32;
  localparam int unsigned WIN_OFS_W = 16;
  localparam int unsigned INT_OFS_W = 9;
  localparam int unsigned BLANK_CNT_W = 10;
  localparam int unsigned GAIN_W = 12;
  localparam int unsigned METRIC_W = 24;
  localparam int unsigned SPREAD_W = 12;

  // Impulse refill and notch report
  localparam int unsigned REFILL_MAX = 64;
  localparam int unsigned BLANK_FRAC_W = 6;
  localparam int unsigned BLANK_POS_W = MAX_FFT_LOG2 + BLANK_FRAC_W;
  localparam int unsigned NUM_NOTCHES = 3;
  localparam int unsigned NOTCH_RADIUS_W = 16;
  localparam int unsigned BLANK_SLOTS = 4;

  // Tables and APB
  localparam int unsigned APB_ADDR_W = 18;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned TBL_ADDR_W = 14;
  localparam int unsigned TBL_DATA_W = 16;
  localparam int unsigned TBL_WAIT_MAX = 8;
  localparam int unsigned BIT_PERM_LEN = 126;
  localparam int unsigned BIT_PERM_W = 7;

  // Output streams
  localparam int unsigned AXIS_SOFT_W = 8;
  localparam int unsigned AXIS_SOFT_USER_W = 17;
  localparam int unsigned AXIS_MON_W = 32;
  localparam int unsigned AXIS_MON_USER_W = 32;
  localparam int unsigned MON_FIFO_DEPTH = 16;
  localparam int unsigned TPS_FIFO_DEPTH = 16;
  localparam int unsigned AFIFO_DEPTH = 16;

  // Delivery verdicts from ctrl, indexed by the low symbol-count bits
  localparam int unsigned VERDICT_W = 4;
  localparam int unsigned NUM_VERDICTS = 1 << VERDICT_W;

  typedef enum logic {
    MODE_2K = 1'b0,
    MODE_8K = 1'b1
  } scv_mode_e;

  typedef enum logic [1:0] {
    GUARD_1_32 = 2'd0,
    GUARD_1_16 = 2'd1,
    GUARD_1_8  = 2'd2,
    GUARD_1_4  = 2'd3
  } scv_guard_e;

  typedef enum logic [1:0] {
    CONST_QPSK  = 2'd0,
    CONST_QAM16 = 2'd1,
    CONST_QAM64 = 2'd2
  } scv_const_e;

  typedef enum logic [1:0] {
    ALPHA_NONE = 2'd0,
    ALPHA_1    = 2'd1,
    ALPHA_2    = 2'd2,
    ALPHA_4    = 2'd3
  } scv_alpha_e;

  // The one configuration struct, held as shadow and active copy in scv_regs
  typedef struct packed {
    logic                 blind;
    logic                 parity;
    scv_mode_e            mode;
    scv_guard_e           guard;
    logic                 input_zif;
    logic                 afc_tuner;
    scv_const_e           constel;
    scv_alpha_e           alpha;
    logic                 soft4;
    logic                 iq_enable;
    logic                 blank_enable;
    logic [3:0]           blank_factor;
    logic [2:0]           blank_pre;
    logic [2:0]           blank_post;
    logic                 notch_enable;
    logic [3:0]           notch_lock_shift;
    logic [3:0]           notch_release_shift;
    logic [11:0]          level_target;
    logic [7:0]           agc_target;
    logic [3:0]           agc_shift;
    logic [2:0]           dc_trim;
    logic [CARRIER_W-1:0] data_cells_2k;
    logic [CARRIER_W-1:0] data_cells_8k;
    logic                 fi_auto;
    logic [1:0]           fi_set;
    logic [3:0]           noise_shift;
    logic [SPREAD_W-1:0]  spread_thr0;
    logic [SPREAD_W-1:0]  spread_thr1;
    logic [SPREAD_W-1:0]  spread_thr2;
    logic [3:0]           afc_kp;
    logic [3:0]           afc_ki;
    logic [3:0]           tim_kp;
    logic [3:0]           tim_ki;
    logic [15:0]          tuner_settle;
    logic [15:0]          starve_timeout;
    logic [3:0]           lock_symbols;
    logic [3:0]           loss_symbols;
  } scv_cfg_t;

  // Per-symbol configuration snapshot taken by the framer at the window start
  typedef struct packed {
    scv_mode_e            mode;
    scv_guard_e           guard;
    scv_const_e           constel;
    scv_alpha_e           alpha;
    logic                 soft4;
    logic                 odd;
    logic [CARRIER_W-1:0] data_cells;
    logic                 fi_auto;
    logic [1:0]           fi_set;
  } scv_sym_cfg_t;

  typedef struct packed {
    logic overrun;    // an earlier symbol was dropped at the framer
    logic gap;        // the sample stream broke before this symbol
    logic transient;  // keep out of the pilot store
    logic restart;    // first symbol of a new pilot-store fill
    logic deliver;    // soft bits of this symbol are valid for the FEC
  } scv_sym_flags_t;

  typedef struct packed {
    logic [SYM_CNT_W-1:0]        count;
    logic [1:0]                  sp_phase;
    logic signed [WIN_OFS_W-1:0] win_offset;
    logic [RSI_W-1:0]            win_start;
    logic signed [INT_OFS_W-1:0] int_offset;
    logic [BLANK_CNT_W-1:0]      blank_count;
    scv_sym_cfg_t                cfg;
    scv_sym_flags_t              flags;
  } scv_tag_t;

  // Time-domain samples
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] re;
    logic signed [SAMPLE_W-1:0] im;
  } scv_cplx_t;

  // ADC-rate sample; phase is the r2c mixing phase of the instant, 2^PHASE_W a turn
  typedef struct packed {
    scv_cplx_t                 value;
    logic                      blank;
    logic signed [PHASE_W-1:0] phase;
  } scv_sample_t;

  typedef struct packed {
    logic [ADC_W-1:0] i;
    logic [ADC_W-1:0] q;
  } scv_adc_word_t;

  typedef struct packed {
    scv_adc_word_t [NUM_BRANCHES-1:0] branch;
    logic [NUM_BRANCHES-1:0]          clip;
  } scv_afifo_word_t;

  // Blanked ADC-rate instants that fall to one resampled sample. Slot s is the
  // input 2x sample s places after the Farrow base tap, and phase holds its total
  // mixing phase (r2c NCO plus derotator). frac is the Farrow fraction of the
  // sample rounded up to 1/32 of an input sample (0 to 32).
  typedef struct packed {
    logic [BLANK_SLOTS-1:0]                     hit;
    logic [BLANK_FRAC_W-1:0]                    frac;
    logic signed [BLANK_SLOTS-1:0][PHASE_W-1:0] phase;
  } scv_blank_slots_t;

  typedef struct packed {
    scv_cplx_t        value;
    logic             blank;     // either tap next to the interpolation instant blanked
    scv_blank_slots_t instants;
  } scv_rbranch_t;

  // Resampled stream, both branches at one sample index
  typedef struct packed {
    logic [RSI_W-1:0]                index;
    scv_rbranch_t [NUM_BRANCHES-1:0] branch;
  } scv_rsample_t;

  // FFT words and buffer reads
  typedef struct packed {
    logic signed [FFT_W-1:0] re;
    logic signed [FFT_W-1:0] im;
  } scv_fft_word_t;

  typedef struct packed {logic [CARRIER_W-1:0] bin;} scv_buf_req_t;

  typedef struct packed {scv_fft_word_t [NUM_BRANCHES-1:0] branch;} scv_buf_rsp_t;

  typedef struct packed {
    scv_tag_t                           tag;
    logic [NUM_BRANCHES-1:0][EXP_W-1:0] exponent;
  } scv_sym_ready_t;

  // Inverse transform for the channel impulse response
  typedef struct packed {
    logic                 write;
    logic [CARRIER_W-1:0] addr;
    scv_fft_word_t        data;
  } scv_aux_req_t;

  typedef struct packed {scv_fft_word_t data;} scv_aux_rsp_t;

  typedef struct packed {logic [3:0] log2_size;} scv_cir_start_t;

  // Carrier map entry, one per carrier index and mode
  typedef struct packed {
    logic [3:0] sp;
    logic       cp;
    logic       tps;
    logic       ref_bit;
    logic       active;
  } scv_map_entry_t;

  typedef enum logic [2:0] {
    CELL_DATA = 3'd0,
    CELL_SP   = 3'd1,
    CELL_CP   = 3'd2,
    CELL_TPS  = 3'd3,
    CELL_NULL = 3'd4
  } scv_cell_type_e;

  typedef struct packed {
    logic signed [CELL_W-1:0] re;
    logic signed [CELL_W-1:0] im;
  } scv_cell_val_t;

  typedef struct packed {
    scv_tag_t             tag;
    logic [CARRIER_W-1:0] carrier;
    scv_cell_type_e       kind;
    logic                 ref_bit;
    logic                 grid;       // carrier lies on the every-third-carrier pilot grid
    logic                 first;
    logic                 last;
    logic                 last_data;  // last data cell of the symbol
  } scv_cell_hdr_t;

  // postsync to chest
  typedef struct packed {
    scv_cell_hdr_t                    hdr;
    scv_cell_val_t [NUM_BRANCHES-1:0] y;
  } scv_cell_t;

  typedef struct packed {
    logic signed [CHAN_W-1:0] re;
    logic signed [CHAN_W-1:0] im;
  } scv_chan_val_t;

  // chest to eq
  typedef struct packed {
    scv_cell_hdr_t                    hdr;
    scv_cell_val_t [NUM_BRANCHES-1:0] y;
    scv_chan_val_t [NUM_BRANCHES-1:0] h;
  } scv_chcell_t;

  typedef struct packed {
    logic signed [EQ_W-1:0] re;
    logic signed [EQ_W-1:0] im;
  } scv_eq_val_t;

  // eq to demap and the monitor stream
  typedef struct packed {
    scv_cell_hdr_t    hdr;
    scv_eq_val_t      x;
    logic [CSI_W-1:0] csi;
  } scv_eqcell_t;

  // demap to deint, data cells only
  typedef struct packed {
    scv_tag_t                                    tag;
    logic [CARRIER_W-1:0]                        index;
    logic signed [BITS_PER_CELL-1:0][SOFT_W-1:0] soft_bits;
    logic                                        first;
    logic                                        last;
  } scv_softcell_t;

  // Table access from scv_regs to the owning unit
  typedef enum logic [1:0] {
    TBL_CMAP    = 2'd0,
    TBL_CPLIST  = 2'd1,
    TBL_SYMPERM = 2'd2,
    TBL_BITPERM = 2'd3
  } scv_tbl_sel_e;

  typedef struct packed {
    logic                  write;
    scv_tbl_sel_e          sel;
    scv_mode_e             region;
    logic [TBL_ADDR_W-1:0] addr;
    logic [TBL_DATA_W-1:0] wdata;
  } scv_tbl_req_t;

  typedef struct packed {logic [TBL_DATA_W-1:0] rdata;} scv_tbl_rsp_t;

  // Synchronization results and commands
  typedef struct packed {
    logic found;
    scv_mode_e mode;
    scv_guard_e guard;
    logic [RSI_W-1:0] start;  // index of the first useful sample after the peak guard
    logic signed [PHASE_W-1:0] frac_freq;  // carrier spacings, full scale +-0.5
    logic [METRIC_W-1:0] metric;
    logic [RSI_W-1:0] plateau_edge;  // leading edge of the guard-correlation plateau
    logic [RSI_W-1:0] plateau_trail;  // trailing edge
  } scv_presync_result_t;

  typedef struct packed {
    logic       search;
    logic       blind;
    scv_mode_e  mode;
    scv_guard_e guard;
    logic       wide;    // retry: peak repeat tolerance doubled
  } scv_presync_cmd_t;

  typedef struct packed {
    logic                        run;
    scv_mode_e                   mode;
    scv_guard_e                  guard;
    logic [RSI_W-1:0]            start;
    logic signed [INT_OFS_W-1:0] int_offset;
    logic [1:0]                  sp_offset;
    scv_sym_flags_t              flags;
  } scv_framer_cmd_t;

  typedef struct packed {
    logic valid;
    logic [SYM_CNT_W-1:0] count;
    logic signed [NUM_BRANCHES-1:0][PHASE_W-1:0] cpe;
    logic signed [PHASE_W-1:0] cpe_combined;  // angle of the branches' weighted pilot product sum
    logic signed [PHASE_W-1:0] slope;
    logic signed [PHASE_W-1:0] drift;  // timing drift from the slope, 2^-14 sample per symbol
    logic slope_valid;  // previous symbol read at the same offset
    logic jumped;  // combined CPE jumped against the previous symbols, kept out of the pilot store
    logic int_valid;
    logic signed [INT_OFS_W-1:0] int_offset;
    logic [METRIC_W-1:0] int_metric;
    logic sp_valid;
    logic [1:0] sp_phase;
    logic [METRIC_W-1:0] cp_metric;
  } scv_postsync_result_t;

  typedef struct packed {
    logic                       valid;
    logic [SYM_CNT_W-1:0]       count;
    logic signed [METRIC_W-1:0] value;
    logic                       last;
  } scv_tps_cell_t;

  typedef struct packed {
    logic                        valid;
    logic signed [WIN_OFS_W-1:0] target;
    logic [SPREAD_W-1:0]         spread;
    logic [1:0]                  fi_set;
  } scv_chest_result_t;

  typedef struct packed {
    logic                 valid;
    logic [SYM_CNT_W-1:0] count;
    logic [31:0]          signal;
    logic [31:0]          error;
    logic [15:0]          mer_db;
  } scv_mer_result_t;

  // Blanked ADC-rate instant of a framed window, framer to refill. Every
  // window sends its list closed by a record with last set, and a window
  // without blanked instants sends that record alone with instant clear.
  typedef struct packed {
    logic [SYM_CNT_W-1:0]      count;
    logic                      instant;
    logic [NUM_BRANCHES-1:0]   branches;  // branches blanked at the instant
    logic [BLANK_POS_W-1:0]    position;  // from the window start, in 1/64 resampled samples
    logic signed [PHASE_W-1:0] phase;     // total mixing phase at the instant, low IF only
    logic                      overflow;  // on the last record: more than REFILL_MAX instants
    logic                      last;
  } scv_blank_rec_t;

  // Locked notch of one branch, r2c to chest
  typedef struct packed {
    logic                      locked;
    logic signed [NCO_W-1:0]   freq;    // at the resampled rate, 2^NCO_W is one sample rate
    logic [NOTCH_RADIUS_W-1:0] radius;  // pole radius, unsigned fraction
  } scv_notch_rep_t;

  // Additive bias of the carrier on the ADC's 0 Hz at zero IF, eq to chest
  typedef struct packed {
    logic                             valid;
    logic [CARRIER_W-1:0]             carrier;
    scv_cell_val_t [NUM_BRANCHES-1:0] bias;
  } scv_dc_bias_t;

  // Sequencer status and events towards scv_regs
  typedef enum logic [3:0] {
    SEQ_IDLE      = 4'd0,
    SEQ_AGC       = 4'd1,
    SEQ_SEARCH    = 4'd2,
    SEQ_COARSE    = 4'd3,
    SEQ_FFT_START = 4'd4,
    SEQ_INT_FREQ  = 4'd5,
    SEQ_FILL      = 4'd6,
    SEQ_TRACK     = 4'd7,
    SEQ_SETTLE    = 4'd8,
    SEQ_RETRY     = 4'd9
  } scv_seq_state_e;

  typedef struct packed {
    scv_seq_state_e              state;
    logic                        locked;
    scv_mode_e                   mode;
    scv_guard_e                  guard;
    logic signed [INT_OFS_W-1:0] int_offset;
    logic signed [NCO_W-1:0]     freq;
    logic signed [RATE_W-1:0]    rate_offset;
    logic [7:0]                  acq_symbols;
    logic [1:0]                  attempts;
    logic [15:0]                 relocks;
    logic                        tps_empty;
    logic                        tps_overflow;
  } scv_ctrl_status_t;

  typedef struct packed {
    logic tps_avail;
    logic tps_overflow;
    logic mon_drop;
    logic outbuf_drop;
    logic cell_count;
    logic gap;
    logic overrun;
    logic loss;
    logic lock;
  } scv_events_t;

  localparam int unsigned NUM_EVENTS = $bits(scv_events_t);

  // Helpers
  function automatic int unsigned fft_log2(scv_mode_e mode);
    return (mode == MODE_8K) ? FFT_LOG2_8K : FFT_LOG2_2K;
  endfunction

  function automatic int unsigned carriers(scv_mode_e mode);
    return (mode == MODE_8K) ? CARRIERS_8K : CARRIERS_2K;
  endfunction

  function automatic int unsigned guard_len(scv_mode_e mode, scv_guard_e guard);
    return (1 << fft_log2(mode)) >> (5 - int'(guard));
  endfunction

  // Inner level alpha of a constellation, 1 without hierarchy and for QPSK
  function automatic logic [2:0] alpha_value(scv_const_e constel, scv_alpha_e alpha);
    if (constel == CONST_QPSK) begin
      return 3'd1;
    end
    case (alpha)
      ALPHA_2: return 3'd2;
      ALPHA_4: return 3'd4;
      default: return 3'd1;
    endcase
  endfunction

endpackage
