// Protocol checks on the ports of scv_demod, for simulation only
//
// We watch the APB4 completer, the three AXI4-Stream requesters and the reset
// behaviour of every output from outside the block, with the timing promised
// in the interface specification.
module scv_demod_checks
  import scv_pkg::*;
  import scv_regs_pkg::*;
(
    input logic clk,
    // rst_n also feeds the assertions' disable iff, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic [  APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    input logic [             2:0] pprot,
    input logic                    pready,
    input logic [  APB_DATA_W-1:0] prdata,
    input logic                    pslverr,
    input logic                    irq,

    input logic        [NUM_BRANCHES-1:0][GAIN_W-1:0] agc_word,
    input logic signed [       NCO_W-1:0]             afc_word,

    input logic                        m_axis_hp_tvalid,
    input logic                        m_axis_hp_tready,
    input logic [     AXIS_SOFT_W-1:0] m_axis_hp_tdata,
    input logic [AXIS_SOFT_USER_W-1:0] m_axis_hp_tuser,
    input logic                        m_axis_hp_tlast,

    input logic                        m_axis_lp_tvalid,
    input logic                        m_axis_lp_tready,
    input logic [     AXIS_SOFT_W-1:0] m_axis_lp_tdata,
    input logic [AXIS_SOFT_USER_W-1:0] m_axis_lp_tuser,
    input logic                        m_axis_lp_tlast,

    input logic                       m_axis_mon_tvalid,
    input logic                       m_axis_mon_tready,
    input logic [     AXIS_MON_W-1:0] m_axis_mon_tdata,
    input logic [AXIS_MON_USER_W-1:0] m_axis_mon_tuser,
    input logic                       m_axis_mon_tlast
);

`ifndef SYNTHESIS
  localparam int unsigned NUM_STREAMS = 3;
  localparam int unsigned BEAT_W = 1 + AXIS_MON_USER_W + AXIS_MON_W;
  localparam int unsigned RESET_WINDOW = 3;
  localparam int unsigned MON_GAP_BIT = 29;
  localparam logic [GAIN_W-1:0] AGC_WORD_RESET = GAIN_W'(1) << (GAIN_W - 1);

  logic [NUM_STREAMS-1:0]              stream_valid;
  logic [NUM_STREAMS-1:0]              stream_ready;
  logic [NUM_STREAMS-1:0]              stream_last;
  logic [NUM_STREAMS-1:0][ BEAT_W-1:0] stream_beat;
  logic [NUM_STREAMS-1:0][SYM_CNT_W:0] packet_user;
  logic [NUM_STREAMS-1:0]              packet_gap;

  assign stream_valid = {m_axis_mon_tvalid, m_axis_lp_tvalid, m_axis_hp_tvalid};
  assign stream_ready = {m_axis_mon_tready, m_axis_lp_tready, m_axis_hp_tready};
  assign stream_last = {m_axis_mon_tlast, m_axis_lp_tlast, m_axis_hp_tlast};
  assign stream_beat[0] = BEAT_W'({m_axis_hp_tlast, m_axis_hp_tuser, m_axis_hp_tdata});
  assign stream_beat[1] = BEAT_W'({m_axis_lp_tlast, m_axis_lp_tuser, m_axis_lp_tdata});
  assign stream_beat[2] = {m_axis_mon_tlast, m_axis_mon_tuser, m_axis_mon_tdata};

  // Fields that stay fixed over a packet: symbol count and drop flag on the
  // soft-bit ports, symbol count on the monitor
  assign packet_user[0] = m_axis_hp_tuser[SYM_CNT_W:0];
  assign packet_user[1] = m_axis_lp_tuser[SYM_CNT_W:0];
  assign packet_user[2] = {1'b0, m_axis_mon_tuser[SYM_CNT_W-1:0]};

  // A monitor beat after dropped cells may start a new symbol without a tlast
  assign packet_gap = {m_axis_mon_tuser[MON_GAP_BIT], 2'b00};

  // Cycles since rst_n rose, saturating past the reset window
  logic [1:0] release_q;
  logic       reset_window;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
    end else if (32'(release_q) < RESET_WINDOW) begin
      release_q <= release_q + 1'b1;
    end
  end

  assign reset_window = !rst_n || (32'(release_q) < RESET_WINDOW);

  // Mid-packet state per stream
  logic [NUM_STREAMS-1:0]              in_packet_q;
  logic [NUM_STREAMS-1:0][SYM_CNT_W:0] packet_user_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q   <= '0;
      packet_user_q <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (stream_valid[s] && stream_ready[s]) begin
          in_packet_q[s]   <= !stream_last[s];
          packet_user_q[s] <= packet_user[s];
        end
      end
    end
  end

  // APB access-phase wait count, from the first access cycle after the window
  logic [4:0] apb_wait_q;
  logic       apb_setup_late_q;
  logic       apb_done;

  assign apb_done = psel && penable && pready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_wait_q       <= '0;
      apb_setup_late_q <= 1'b0;
    end else begin
      apb_wait_q <= (psel && penable && !pready && !reset_window) ? apb_wait_q + 1'b1 : '0;
      if (psel && !penable) begin
        apb_setup_late_q <= !reset_window;
      end
    end
  end

  // AXI4-Stream: a presented beat holds until taken
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream_sva
    a_axis_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      stream_valid[s] && !stream_ready[s] |=> stream_valid[s] && $stable(
        stream_beat[s]
    ))
    else $error("stream %0d: beat changed or withdrawn before it was taken", s);

    a_axis_packet_user :
    assert property (@(posedge clk) disable iff (!rst_n)
      stream_valid[s] && in_packet_q[s] && !packet_gap[s] |-> packet_user[s] == packet_user_q[s])
    else $error("stream %0d: symbol fields changed inside a packet", s);

    a_axis_quiet_in_reset :
    assert property (@(posedge clk) reset_window |-> !stream_valid[s])
    else $error("stream %0d: tvalid inside the reset window", s);
  end

  // APB4 requester: setup then access, and the access holds until pready
  a_apb_setup_to_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by an access phase");

  a_apb_access_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=> psel && penable && $stable(
      {paddr, pwrite, pwdata, pstrb, pprot}
  ))
  else $error("APB access phase changed before pready");

  a_apb_enable_in_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("APB penable without psel");

  // APB4 completer
  a_apb_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("pready outside an access phase");

  a_apb_register_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && apb_setup_late_q && !reset_window && (paddr < TABLE_SPACE) |-> pready)
  else $error("register access at %05h took a wait state", paddr);

  a_apb_table_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && (32'(apb_wait_q) == APB_WAIT_MAX) |-> pready)
  else $error("table access at %05h waited past %0d cycles", paddr, APB_WAIT_MAX);

  a_apb_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_done && pslverr && !pwrite |-> prdata == '0)
  else $error("failed read at %05h returned %08h", paddr, prdata);

  a_apb_read_only_error :
  assert property (@(posedge clk) disable iff (!rst_n) apb_done && pwrite && read_only_register(
      paddr
  ) |-> pslverr)
  else $error("write to read-only register %05h answered without pslverr", paddr);

  a_apb_misaligned_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_done && (paddr[1:0] != 2'b00) |-> pslverr)
  else $error("access at misaligned address %05h answered without pslverr", paddr);

  a_apb_table_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_done && pwrite && (paddr >= TABLE_SPACE) && !(&pstrb) |-> pslverr)
  else $error("table write at %05h with strobes %b answered without pslverr", paddr, pstrb);

  a_apb_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) apb_done |-> !$isunknown({pslverr, prdata}))
  else $error("APB response unknown");

  // Processing-domain reset: nothing offered or accepted, tuner words at reset
  a_apb_quiet_in_reset :
  assert property (@(posedge clk) reset_window |-> !pready && !irq)
  else $error("pready or irq inside the reset window");

  a_tuner_words_in_reset :
  assert property (@(posedge clk) !rst_n |-> (agc_word == {NUM_BRANCHES{AGC_WORD_RESET}})
    && (afc_word == '0))
  else $error("tuner words away from their reset values during reset");
`endif

endmodule
