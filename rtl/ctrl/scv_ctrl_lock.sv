// Lock and loss detection in tracking
//
// Each postsync result from the first pilot-store window on is judged good
// when the pilot correlation holds a quarter of its running reference and,
// once locked, presync has not missed the guard peak twice in a row. A run of
// good symbols reports lock, a run of bad ones (or no result for two symbol
// periods) reports loss, and so does a lock under which no symbol has been
// delivered for sixteen periods. A good symbol whose combined CPE jumped (a
// frequency step) counts for neither, while a bad one always counts towards
// loss, so noise windows with random phases still end the lock. Results of
// windows framed before the fill are not judged, because their pilots were
// taken before the integer offset was known. The first two windows of a fill
// are judged once more against the result after them, because either can
// pair with a window without signal. The delivery verdict takes the pilot
// correlation alone, because presync's reports drift against the results,
// and a single missed pair would withdraw seven symbols.
module scv_ctrl_lock
  import scv_pkg::*;
#(
    parameter int unsigned TIMER_W = 28
) (
    input logic clk,
    // rst_n also feeds the assertions' disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic                                 track,
    input logic                                 locked,
    input logic                                 start,
    input logic                 [SYM_CNT_W-1:0] start_count,
    input logic                 [          3:0] lock_symbols,
    input logic                 [          3:0] loss_symbols,
    input logic                 [  TIMER_W-1:0] result_limit,
    input logic                 [  TIMER_W-1:0] delivery_limit,
    input logic                 [  TIMER_W-1:0] period,
    input logic                                 presync_match,
    // The sequencer stepped the NCO, the tuner word or the resampler rate
    input logic                                 own_step,
    input logic                                 delivered,
    // Only the validity and the pilot metric are judged here
    /* verilator lint_off UNUSEDSIGNAL */
    input scv_postsync_result_t                 result,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic measure,
    output logic pilots_good,
    // The previous result failed the pilot test after the fact
    output logic prior_bad,
    output logic lock_ready,
    output logic loss
);

  localparam int unsigned COUNT_W = 4;

  logic [  COUNT_W-1:0] good_q;
  logic [  COUNT_W-1:0] bad_q;
  logic [SYM_CNT_W-1:0] first_q;
  logic [          1:0] guard_miss_q;
  logic [  TIMER_W-1:0] excuse_limit_q;
  logic [  TIMER_W-1:0] excuse_timer_q;
  logic                 excused_q;
  logic [ METRIC_W-1:0] cp_ref_q;
  logic                 cp_ref_valid_q;
  logic [  TIMER_W-1:0] result_timer_q;
  logic [  TIMER_W-1:0] quiet_timer_q;
  logic                 quiet_over_q;
  logic [ METRIC_W-1:0] prior_metric_q;
  logic [SYM_CNT_W-1:0] prior_count_q;
  logic                 prior_open_q;

  function automatic logic [COUNT_W-1:0] count_up(logic [COUNT_W-1:0] value);
    return (&value) ? value : value + 1'b1;
  endfunction

  // Judgement of one symbol
  logic [ METRIC_W-1:0] cp_threshold;
  logic                 cp_good;
  logic                 symbol_good;
  logic [SYM_CNT_W-1:0] age;
  logic                 counted;
  logic [  COUNT_W-1:0] lock_count;
  logic [  COUNT_W-1:0] loss_count;
  logic                 stalled;

  logic [  COUNT_W-1:0] good_run;

  assign age = result.count - first_q;
  assign lock_count = (lock_symbols == '0) ? COUNT_W'(1) : lock_symbols;
  assign loss_count = (loss_symbols == '0) ? COUNT_W'(1) : loss_symbols;
  assign measure = track && result.valid && !age[SYM_CNT_W-1];

  // Look-back over the start of a fill
  // The first two results of a fill pair with the window before the fill and
  // with the fill's first window. When that window holds no signal, its noise
  // sets a reference that later noise passes, so we judge both results again
  // against the next one, and one below a quarter of it fails after the fact.
  assign prior_bad = measure && prior_open_q && result.count == prior_count_q + 1'b1
                   && prior_metric_q < (result.cp_metric >> 2);

  assign cp_threshold = cp_ref_q >> 2;
  assign cp_good = !cp_ref_valid_q || prior_bad || (result.cp_metric >= cp_threshold);
  assign symbol_good = cp_good && (!locked || guard_miss_q < 2'd2);
  assign counted = measure && !(symbol_good && result.jumped);
  assign pilots_good = cp_good;
  assign stalled = locked && quiet_over_q;
  assign good_run = prior_bad ? COUNT_W'(1) : count_up(good_q);
  assign lock_ready = counted && symbol_good && good_run >= lock_count && !stalled;
  assign loss = track && ((measure && !symbol_good && count_up(
      bad_q
  ) >= loss_count) || (!result.valid && result_timer_q >= result_limit) || stalled);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_q         <= '0;
      bad_q          <= '0;
      first_q        <= '0;
      guard_miss_q   <= '0;
      excuse_limit_q <= '0;
      excuse_timer_q <= '0;
      excused_q      <= 1'b0;
      cp_ref_q       <= '0;
      cp_ref_valid_q <= 1'b0;
      result_timer_q <= '0;
      quiet_timer_q  <= '0;
      quiet_over_q   <= 1'b0;
      prior_metric_q <= '0;
      prior_count_q  <= '0;
      prior_open_q   <= 1'b0;
    end else begin
      result_timer_q <= result.valid ? '0 : ((&result_timer_q) ? result_timer_q
                                                               : result_timer_q + 1'b1);

      // Lock without delivery
      // Symbols that pass the pilot test but are all refused (jumped, vetoed,
      // failing the entry test) count towards no other loss, so the lock ends
      // when none has been delivered for the limit. The time runs from the
      // lock or the last delivered symbol, in tracking only.
      if (!locked || delivered) begin
        quiet_timer_q <= '0;
        quiet_over_q  <= 1'b0;
      end else if (track) begin
        quiet_timer_q <= (&quiet_timer_q) ? quiet_timer_q : quiet_timer_q + 1'b1;
        quiet_over_q  <= quiet_timer_q >= delivery_limit;
      end

      // Own steps excuse the guard peak
      // A step of our own spoils the guard correlation of the window that
      // holds it, and the next window cannot be confirmed against that one.
      // Their reports come up to two and a half periods after the step, so a
      // result whose interval touches the three periods after a step counts
      // no miss.
      excuse_limit_q <= period + (period << 1);
      if (own_step) begin
        excuse_timer_q <= excuse_limit_q;
      end else if (excuse_timer_q != '0) begin
        excuse_timer_q <= excuse_timer_q - 1'b1;
      end
      if (result.valid) begin
        excused_q <= own_step || (excuse_timer_q != '0);
      end else if (own_step || excuse_timer_q != '0) begin
        excused_q <= 1'b1;
      end

      // Guard correlation watch, misses counted only while locked
      if (presync_match) begin
        guard_miss_q <= '0;
      end
      if (track && result.valid && locked && !presync_match && !excused_q) begin
        guard_miss_q <= (guard_miss_q == 2'd3) ? 2'd3 : guard_miss_q + 1'b1;
      end
      if (!locked) begin
        guard_miss_q <= '0;
      end

      // Pilot correlation against its running reference
      if (counted) begin
        if (symbol_good) begin
          good_q <= good_run;
          bad_q <= '0;
          cp_ref_valid_q <= 1'b1;
          cp_ref_q       <= cp_ref_valid_q
                          ? cp_ref_q - (cp_ref_q >> 3) + (result.cp_metric >> 3)
                          : result.cp_metric;
        end else begin
          good_q <= '0;
          bad_q  <= count_up(bad_q);
        end
      end else if (prior_bad) begin
        good_q <= '0;
      end
      if (prior_bad) begin
        cp_ref_valid_q <= 1'b1;
        cp_ref_q       <= result.cp_metric;
      end

      // Results of the first two windows wait for the next one
      if (measure) begin
        prior_metric_q <= result.cp_metric;
        prior_count_q  <= result.count;
        prior_open_q   <= cp_good && age < SYM_CNT_W'(2);
      end

      // Fresh start with the first window of the pilot-store fill
      if (start) begin
        good_q         <= '0;
        bad_q          <= '0;
        guard_miss_q   <= '0;
        cp_ref_valid_q <= 1'b0;
        prior_open_q   <= 1'b0;
        first_q        <= start_count;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_lock_not_loss :
  assert property (@(posedge clk) disable iff (!rst_n) !(lock_ready && loss));

  a_prior_bad_young :
  assert property (@(posedge clk) disable iff (!rst_n)
    prior_bad |-> age == SYM_CNT_W'(1) || age == SYM_CNT_W'(2));

  a_measure_in_track :
  assert property (@(posedge clk) disable iff (!rst_n) measure |-> track && result.valid);

  a_no_miss_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) !locked |=> guard_miss_q == '0);

  a_delivery_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    locked |-> quiet_timer_q <= delivery_limit + 1'b1);

  a_excused_no_miss :
  assert property (@(posedge clk) disable iff (!rst_n) excused_q |=> guard_miss_q <= $past(
      guard_miss_q
  ));
`endif

endmodule
