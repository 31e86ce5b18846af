// Timeouts of the sequencer states, in clk cycles
module scv_ctrl_limits
  import scv_pkg::*;
#(
    parameter int unsigned TIMER_W = 28,
    // Divides every cycle timeout by 2^TIMEOUT_SHIFT, for proofs only
    parameter int unsigned TIMEOUT_SHIFT = 0
) (
    input scv_seq_state_e        state,
    input scv_mode_e             mode,
    input scv_guard_e            guard,
    input logic           [15:0] tuner_settle,

    output logic [TIMER_W-1:0] state_limit,
    output logic [TIMER_W-1:0] settle_limit,
    output logic [TIMER_W-1:0] result_limit,
    output logic [TIMER_W-1:0] delivery_limit,
    output logic [TIMER_W-1:0] period_now,
    output logic [TIMER_W-1:0] excursion_limit,
    output logic [TIMER_W-1:0] agc_limit
);

  // Cycle counts
  function automatic int unsigned scaled(int unsigned cycles);
    int unsigned value;
    value = cycles >> TIMEOUT_SHIFT;
    return (value == 0) ? 1 : value;
  endfunction

  function automatic int unsigned period_samples(scv_mode_e format_mode, scv_guard_e format_guard);
    return (1 << fft_log2(format_mode)) + guard_len(format_mode, format_guard);
  endfunction

  function automatic logic [TIMER_W-1:0] period_cycles(
      scv_mode_e format_mode, scv_guard_e format_guard, int unsigned symbols);
    return
        TIMER_W'(scaled(symbols * period_samples(format_mode, format_guard) * CYCLES_PER_SAMPLE));
  endfunction

  // Symbol periods by {mode, guard}, so no multiplier is built
  localparam int unsigned NUM_FORMATS = 8;

  function automatic logic [NUM_FORMATS-1:0][TIMER_W-1:0] period_table(int unsigned symbols);
    logic [NUM_FORMATS-1:0][TIMER_W-1:0] table_value;
    for (int i = 0; i < NUM_FORMATS; i++) begin
      table_value[i] = period_cycles(scv_mode_e'(i >> 2), scv_guard_e'(i & 3), symbols);
    end
    return table_value;
  endfunction

  localparam int unsigned FFT_SYMBOLS = 3;
  localparam int unsigned FILL_SYMBOLS = 2;
  localparam int unsigned RESULT_SYMBOLS = 2;
  localparam int unsigned DELIVERY_SYMBOLS = 16;
  localparam logic [NUM_FORMATS-1:0][TIMER_W-1:0] PERIOD_1 = period_table(1);
  localparam logic [NUM_FORMATS-1:0][TIMER_W-1:0] PERIOD_FFT = period_table(FFT_SYMBOLS);
  localparam logic [NUM_FORMATS-1:0][TIMER_W-1:0] PERIOD_FILL = period_table(FILL_SYMBOLS);
  localparam logic [NUM_FORMATS-1:0][TIMER_W-1:0] PERIOD_RESULT = period_table(RESULT_SYMBOLS);
  localparam logic [NUM_FORMATS-1:0][TIMER_W-1:0] PERIOD_DELIVERY = period_table(DELIVERY_SYMBOLS);

  localparam int unsigned MAX_PERIOD = period_samples(MODE_8K, GUARD_1_4) * CYCLES_PER_SAMPLE;
  localparam int unsigned BOUND_CYCLES = scaled(4 * MAX_PERIOD);
  localparam logic [TIMER_W-1:0] EXCURSION_LIMIT = TIMER_W'((BOUND_CYCLES > 8) ? BOUND_CYCLES - 4 : 4);
  localparam logic [TIMER_W-1:0] SEARCH_LIMIT = TIMER_W'(BOUND_CYCLES);
  localparam int unsigned AGC_CYCLES = ((1 << FFT_LOG2_2K) / 2) * CYCLES_PER_SAMPLE;
  localparam logic [TIMER_W-1:0] AGC_LIMIT = TIMER_W'(scaled(AGC_CYCLES));
  localparam logic [TIMER_W-1:0] RETRY_LIMIT = TIMER_W'(scaled(16));

  logic [2:0] format_index;
  assign format_index    = {mode, guard};

  assign excursion_limit = EXCURSION_LIMIT;
  assign agc_limit       = AGC_LIMIT;

  always_comb begin
    settle_limit = TIMER_W'(({12'b0, tuner_settle} << 10) >> TIMEOUT_SHIFT);
    result_limit = PERIOD_RESULT[format_index];
    delivery_limit = PERIOD_DELIVERY[format_index];
    period_now = PERIOD_1[format_index];
    case (state)
      SEQ_AGC:       state_limit = AGC_LIMIT;
      SEQ_SEARCH:    state_limit = SEARCH_LIMIT;
      SEQ_FFT_START: state_limit = PERIOD_FFT[format_index];
      SEQ_INT_FREQ:  state_limit = PERIOD_RESULT[format_index];
      SEQ_FILL:      state_limit = PERIOD_FILL[format_index];
      SEQ_RETRY:     state_limit = RETRY_LIMIT;
      SEQ_SETTLE:    state_limit = settle_limit;
      default:       state_limit = '1;
    endcase
  end

endmodule
