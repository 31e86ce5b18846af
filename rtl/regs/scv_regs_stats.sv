// Saturating statistics counters and the last MER and delay-spread readings
module scv_regs_stats
  import scv_pkg::*;
  import scv_regs_pkg::*;
(
    input logic clk,
    // rst_n also feeds the assertions' disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic                                 clear,
    input logic              [  STAT_IDX_W-1:0] clear_index,
    input logic              [NUM_BRANCHES-1:0] clip,
    // Only the event strobes are counted here, and MER and chest results carry
    // fields that only other units use
    /* verilator lint_off UNUSEDSIGNAL */
    input scv_events_t                          events,
    input scv_mer_result_t                      mer,
    input scv_chest_result_t                    chest_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              [            31:0] sym_cycles,
    input logic                                 sym_cycles_valid,
    input logic                                 sym_delivered,

    output logic [NUM_STATS-1:0][DATA_W-1:0] stat,
    output logic [         15:0]             mer_value,
    output logic [SYM_CNT_W-1:0]             mer_symbol,
    output logic [ SPREAD_W-1:0]             spread,
    output logic [          1:0]             fi_set
);

  function automatic logic [DATA_W-1:0] sat_inc(logic [DATA_W-1:0] value);
    return (&value) ? value : value + 1'b1;
  endfunction

  logic [NUM_STATS-1:0][DATA_W-1:0] stat_q;
  logic [NUM_STATS-1:0]             stat_event;
  logic [NUM_STATS-1:0]             stat_clear;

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
      stat_clear[i] = clear && (int'(clear_index) == i);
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
          end else if (sym_cycles_valid && sym_cycles > stat_q[i]) begin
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

  // Last readings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mer_value  <= '0;
      mer_symbol <= '0;
      spread     <= '0;
      fi_set     <= '0;
    end else begin
      if (mer.valid) begin
        mer_value  <= mer.mer_db;
        mer_symbol <= mer.count;
      end
      if (chest_result.valid) begin
        spread <= chest_result.spread;
        fi_set <= chest_result.fi_set;
      end
    end
  end

  assign stat = stat_q;

`ifndef SYNTHESIS
  // Counters never wrap
  for (genvar i = 0; i < NUM_STATS; i++) begin : g_stat_sva
    a_stat_saturates :
    assert property (@(posedge clk) disable iff (!rst_n)
      &stat_q[i] && !stat_clear[i] |=> &stat_q[i]);
  end
`endif

endmodule
