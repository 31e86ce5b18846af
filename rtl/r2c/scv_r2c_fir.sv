// Folded symmetric FIR on complex samples, used for the halfband and the channel filter.
//
// The delay line is held in two RAMs, so each step reads both samples of a tap pair,
// adds them and takes one multiply per component, and the last step of a job is the
// centre tap. RAM pins are driven from flops, because the lines sit in register-file
// macros. With TWO_PHASE a second lane pairs the previous first read with the
// current second read, which is the odd polyphase branch of an interpolate-by-2 filter.
module scv_r2c_fir
  import scv_pkg::*;
  import scv_r2c_tables_pkg::COEF_W;
  import scv_r2c_tables_pkg::COEF_FRAC;
#(
    parameter int unsigned STEPS = 13,
    parameter int unsigned SPAN = 46,
    parameter int unsigned STRIDE = 2,
    parameter int unsigned DECIMATE = 2,
    parameter int unsigned DEPTH = 64,
    parameter bit TWO_PHASE = 1'b0,
    parameter int unsigned PHASE_GAP = 16,
    parameter logic signed [STEPS-1:0][COEF_W-1:0] COEF0 = '0,
    parameter logic signed [STEPS-1:0][COEF_W-1:0] COEF1 = '0
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      enable,
    input  logic      in_valid,
    input  scv_cplx_t in_value,
    input  logic      in_blank,
    output logic      out_valid,
    output scv_cplx_t out_value,
    output logic      out_blank
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned STEP_W = $clog2(STEPS);
  localparam int unsigned FILL_W = $clog2(SPAN + 2);
  localparam int unsigned PENDING_W = 3;
  localparam int unsigned WORD_W = 2 * SAMPLE_W + 1;
  localparam int unsigned SUM_W = SAMPLE_W + 1;
  localparam int unsigned PROD_W = SUM_W + COEF_W;
  localparam int unsigned ACC_W = PROD_W + 4;
  localparam int unsigned CENTER = SPAN / 2;
  localparam int unsigned GAP_W = $clog2(PHASE_GAP + 1);
  localparam logic signed [ACC_W-1:0] ROUND = ACC_W'(1) << (COEF_FRAC - 1);
  localparam int unsigned SCALED_W = ACC_W - COEF_FRAC;

  if (DEPTH != (1 << ADDR_W)) begin : g_depth_check
    $error("scv_r2c_fir: DEPTH %0d must be a power of two", DEPTH);
  end

  // Delay line write side
  logic [ADDR_W-1:0] write_addr;
  logic [WORD_W-1:0] write_word;
  logic              decimate_phase;
  logic              job_new;

  assign write_word = {in_blank, in_value.re, in_value.im};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr     <= '0;
      decimate_phase <= 1'b0;
    end else if (!enable) begin
      write_addr     <= '0;
      decimate_phase <= 1'b0;
    end else if (in_valid) begin
      write_addr     <= write_addr + 1'b1;
      decimate_phase <= (DECIMATE == 2) ? !decimate_phase : 1'b0;
    end
  end

  assign job_new = in_valid && ((DECIMATE == 1) || decimate_phase);

  // Job queue: jobs are taken in order, the newest sample of a job is its base
  logic [PENDING_W-1:0] pending;
  logic [   ADDR_W-1:0] job_base;
  logic [   FILL_W-1:0] job_fill;
  logic                 running;
  logic [   STEP_W-1:0] step;
  logic                 step_last;
  logic                 job_start;

  assign step_last = (step == STEP_W'(STEPS - 1));
  assign job_start = (pending != '0) && (!running || step_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending  <= '0;
      job_base <= ADDR_W'(DEPTH - 1);
      job_fill <= '0;
      running  <= 1'b0;
      step     <= '0;
    end else if (!enable) begin
      pending  <= '0;
      job_base <= ADDR_W'(DEPTH - 1);
      job_fill <= '0;
      running  <= 1'b0;
      step     <= '0;
    end else begin
      pending <= pending + PENDING_W'(job_new) - PENDING_W'(job_start);
      if (job_start) begin
        running  <= 1'b1;
        step     <= '0;
        job_base <= job_base + ADDR_W'(DECIMATE);
        if (32'(job_fill) + DECIMATE <= SPAN + 1) begin
          job_fill <= job_fill + FILL_W'(DECIMATE);
        end else begin
          job_fill <= FILL_W'(SPAN + 1);
        end
      end else if (running) begin
        running <= !step_last;
        step    <= step + 1'b1;
      end
    end
  end

  // Tap addresses: pair (STRIDE s, SPAN - STRIDE s), the last step is the centre
  logic [ADDR_W-1:0] offset_a;
  logic [ADDR_W-1:0] offset_b;
  logic [ADDR_W-1:0] read_addr_a;
  logic [ADDR_W-1:0] read_addr_b;
  logic              valid_a;
  logic              valid_b;

  assign offset_a = step_last ? ADDR_W'(CENTER) : ADDR_W'(STRIDE) * ADDR_W'(step);
  assign offset_b    = step_last ? ADDR_W'(SPAN - STRIDE * (STEPS - 1))
                                 : ADDR_W'(SPAN) - ADDR_W'(STRIDE) * ADDR_W'(step);
  assign read_addr_a = job_base - offset_a;
  assign read_addr_b = job_base - offset_b;

  // Taps older than the first sample since enable read as zero
  assign valid_a = (FILL_W + 1)'(offset_a) < (FILL_W + 1)'(job_fill);
  assign valid_b = (FILL_W + 1)'(offset_b) < (FILL_W + 1)'(job_fill);

  // RAM pins
  logic              line_we;
  logic [ADDR_W-1:0] line_waddr;
  logic [WORD_W-1:0] line_wdata;
  logic              line_re;
  logic [ADDR_W-1:0] line_raddr_a;
  logic [ADDR_W-1:0] line_raddr_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_we <= 1'b0;
      line_re <= 1'b0;
    end else begin
      line_we <= in_valid && enable;
      line_re <= running;
    end
  end

  always_ff @(posedge clk) begin
    line_waddr   <= write_addr;
    line_wdata   <= write_word;
    line_raddr_a <= read_addr_a;
    line_raddr_b <= read_addr_b;
  end

  logic [WORD_W-1:0] read_word_a;
  logic [WORD_W-1:0] read_word_b;

  scv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_line_a (
      .clk  (clk),
      .we   (line_we),
      .waddr(line_waddr),
      .wdata(line_wdata),
      .re   (line_re),
      .raddr(line_raddr_a),
      .rdata(read_word_a)
  );

  scv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_line_b (
      .clk  (clk),
      .we   (line_we),
      .waddr(line_waddr),
      .wdata(line_wdata),
      .re   (line_re),
      .raddr(line_raddr_b),
      .rdata(read_word_b)
  );

  // Step tags follow the address register and the two-cycle read
  typedef struct packed {
    logic              active;
    logic              first;
    logic              last;
    logic              valid_a;
    logic              valid_b;
    logic [STEP_W-1:0] step;
  } step_tag_t;

  typedef struct packed {
    logic active;
    logic first;
    logic last;
  } stage_tag_t;

  step_tag_t issue_tag;
  step_tag_t address_tag;
  step_tag_t read_tag;
  step_tag_t data_tag;

  assign issue_tag = '{
          active: running,
          first: running && (step == '0),
          last: running && step_last,
          valid_a: valid_a,
          valid_b: valid_b,
          step: step
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_tag <= '0;
      read_tag    <= '0;
      data_tag    <= '0;
    end else if (!enable) begin
      address_tag <= '0;
      read_tag    <= '0;
      data_tag    <= '0;
    end else begin
      address_tag <= issue_tag;
      read_tag    <= address_tag;
      data_tag    <= read_tag;
    end
  end

  // Unpack the reads, zero the taps not yet written
  logic signed [SAMPLE_W-1:0] tap_a_re;
  logic signed [SAMPLE_W-1:0] tap_a_im;
  logic signed [SAMPLE_W-1:0] tap_b_re;
  logic signed [SAMPLE_W-1:0] tap_b_im;
  logic                       tap_a_blank;
  logic                       tap_b_blank;
  logic signed [SAMPLE_W-1:0] prev_a_re;
  logic signed [SAMPLE_W-1:0] prev_a_im;
  logic                       prev_a_blank;

  assign {tap_a_blank, tap_a_re, tap_a_im} = data_tag.valid_a ? read_word_a : '0;
  assign {tap_b_blank, tap_b_re, tap_b_im} = data_tag.valid_b ? read_word_b : '0;

  always_ff @(posedge clk) begin
    prev_a_re    <= tap_a_re;
    prev_a_im    <= tap_a_im;
    prev_a_blank <= tap_a_blank;
  end

  // Pre-add stage
  logic signed [ SUM_W-1:0] sum0_re;
  logic signed [ SUM_W-1:0] sum0_im;
  logic signed [ SUM_W-1:0] sum1_re;
  logic signed [ SUM_W-1:0] sum1_im;
  logic signed [COEF_W-1:0] coef0;
  logic signed [COEF_W-1:0] coef1;
  logic                     blank0;
  logic                     blank1;
  stage_tag_t               sum_tag;

  always_ff @(posedge clk) begin
    sum0_re <= SUM_W'(tap_a_re) + (data_tag.last ? SUM_W'(0) : SUM_W'(tap_b_re));
    sum0_im <= SUM_W'(tap_a_im) + (data_tag.last ? SUM_W'(0) : SUM_W'(tap_b_im));
    sum1_re <= SUM_W'(prev_a_re) + SUM_W'(tap_b_re);
    sum1_im <= SUM_W'(prev_a_im) + SUM_W'(tap_b_im);
    coef0   <= COEF0[data_tag.step];
    coef1   <= COEF1[data_tag.step];
    blank0  <= tap_a_blank || tap_b_blank;
    blank1  <= prev_a_blank || tap_b_blank;
  end

  // Multiply stage
  logic signed [PROD_W-1:0] prod0_re;
  logic signed [PROD_W-1:0] prod0_im;
  logic signed [PROD_W-1:0] prod1_re;
  logic signed [PROD_W-1:0] prod1_im;
  logic                     prod_blank0;
  logic                     prod_blank1;
  stage_tag_t               prod_tag;

  always_ff @(posedge clk) begin
    prod0_re    <= PROD_W'(sum0_re) * PROD_W'(coef0);
    prod0_im    <= PROD_W'(sum0_im) * PROD_W'(coef0);
    prod1_re    <= PROD_W'(sum1_re) * PROD_W'(coef1);
    prod1_im    <= PROD_W'(sum1_im) * PROD_W'(coef1);
    prod_blank0 <= blank0;
    prod_blank1 <= blank1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_tag  <= '0;
      prod_tag <= '0;
    end else if (!enable) begin
      sum_tag  <= '0;
      prod_tag <= '0;
    end else begin
      sum_tag  <= '{active: data_tag.active, first: data_tag.first, last: data_tag.last};
      prod_tag <= sum_tag;
    end
  end

  // Accumulate stage; phase 1 has no pair in step 0
  logic signed [ACC_W-1:0] acc0_re;
  logic signed [ACC_W-1:0] acc0_im;
  logic signed [ACC_W-1:0] acc1_re;
  logic signed [ACC_W-1:0] acc1_im;
  logic                    acc_blank0;
  logic                    acc_blank1;
  logic                    acc_done;

  always_ff @(posedge clk) begin
    if (prod_tag.active) begin
      acc0_re <= (prod_tag.first ? '0 : acc0_re) + ACC_W'(prod0_re);
      acc0_im <= (prod_tag.first ? '0 : acc0_im) + ACC_W'(prod0_im);
      acc1_re <= prod_tag.first ? '0 : acc1_re + ACC_W'(prod1_re);
      acc1_im <= prod_tag.first ? '0 : acc1_im + ACC_W'(prod1_im);
    end
    if (prod_tag.last) begin
      acc_blank0 <= prod_blank0;
      acc_blank1 <= prod_blank1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_done <= 1'b0;
    end else begin
      acc_done <= prod_tag.last && enable;
    end
  end

  // Round, then saturate to the sample width
  logic signed [SCALED_W-1:0] round0_re;
  logic signed [SCALED_W-1:0] round0_im;
  logic signed [SCALED_W-1:0] round1_re;
  logic signed [SCALED_W-1:0] round1_im;
  logic                       round_done;

  always_ff @(posedge clk) begin
    if (acc_done) begin
      round0_re <= SCALED_W'((acc0_re + ROUND) >>> COEF_FRAC);
      round0_im <= SCALED_W'((acc0_im + ROUND) >>> COEF_FRAC);
      round1_re <= SCALED_W'((acc1_re + ROUND) >>> COEF_FRAC);
      round1_im <= SCALED_W'((acc1_im + ROUND) >>> COEF_FRAC);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_done <= 1'b0;
    end else begin
      round_done <= acc_done && enable;
    end
  end

  // Saturate when the bits above the sample width disagree with its sign
  function automatic logic signed [SAMPLE_W-1:0] saturate(logic [SCALED_W-1:0] scaled);
    if (scaled[SCALED_W-1:SAMPLE_W-1] == '0 || scaled[SCALED_W-1:SAMPLE_W-1] == '1) begin
      return scaled[SAMPLE_W-1:0];
    end
    return scaled[SCALED_W-1] ? {1'b1, {(SAMPLE_W - 1) {1'b0}}} : {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  endfunction

  // Output: phase 0 at once, phase 1 PHASE_GAP cycles later
  scv_cplx_t             held_value;
  logic                  held_blank;
  logic      [GAP_W-1:0] held_wait;
  logic                  held_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      held_valid <= 1'b0;
      held_wait  <= '0;
    end else if (!enable) begin
      out_valid  <= 1'b0;
      held_valid <= 1'b0;
      held_wait  <= '0;
    end else begin
      out_valid <= round_done || (held_valid && held_wait == GAP_W'(1));
      if (round_done && TWO_PHASE) begin
        held_valid <= 1'b1;
        held_wait  <= GAP_W'(PHASE_GAP);
      end else if (held_valid) begin
        held_wait  <= held_wait - 1'b1;
        held_valid <= (held_wait != GAP_W'(1));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (round_done) begin
      out_value.re <= saturate(round0_re);
      out_value.im <= saturate(round0_im);
      out_blank    <= acc_blank0;
      held_value.re <= saturate(round1_re);
      held_value.im <= saturate(round1_im);
      held_blank    <= acc_blank1;
    end else if (held_valid && held_wait == GAP_W'(1)) begin
      out_value <= held_value;
      out_blank <= held_blank;
    end
  end

`ifndef SYNTHESIS
  // Samples written ahead of the running job
  logic [ADDR_W-1:0] line_ahead;

  assign line_ahead = write_addr - job_base;

  // Job queue bounds and output spacing
  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pending <= PENDING_W'(3))
  else $error("scv_r2c_fir: job backlog beyond three");

  a_held_free :
  assert property (@(posedge clk) disable iff (!rst_n) round_done |-> !held_valid)
  else $error("scv_r2c_fir: new result while phase 1 is still held");

  a_line_slack :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> (32'(line_ahead) + SPAN < DEPTH))
  else $error("scv_r2c_fir: delay line overwritten before it was read");
`endif

endmodule
