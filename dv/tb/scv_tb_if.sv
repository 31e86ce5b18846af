// Testbench interfaces of the scv_demod top level

`timescale 1ps / 1ps

// These signals are driven by the testbench classes through virtual interfaces,
// which lint cannot see, and the resets are sampled by the assertions as well.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off SYNCASYNCNET */

interface scv_adc_if
  import scv_pkg::*;
(
  input logic clk_adc
);
  logic                               rst_n;
  logic [NUM_BRANCHES-1:0][ADC_W-1:0] adc_i;
  logic [NUM_BRANCHES-1:0][ADC_W-1:0] adc_q;

  // Tuner words, read by the tuner model at every ADC sample
  logic [NUM_BRANCHES-1:0][GAIN_W-1:0] agc_word;
  logic signed [NCO_W-1:0]             afc_word;
endinterface

interface scv_apb_if
  import scv_pkg::*;
(
  input logic clk
);
  logic                    rst_n;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [APB_ADDR_W-1:0]   paddr;
  logic [APB_DATA_W-1:0]   pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [2:0]              pprot;
  logic                    pready;
  logic [APB_DATA_W-1:0]   prdata;
  logic                    pslverr;
  logic                    irq;

  // Requester rules
  property p_setup_before_access;
    @(posedge clk) disable iff (!rst_n) penable |-> psel;
  endproperty
  a_setup_before_access : assert property (p_setup_before_access)
    else $error("APB: penable without psel");

  property p_hold_until_ready;
    @(posedge clk) disable iff (!rst_n)
      psel && !(penable && pready) |=> psel && $stable(paddr) && $stable(pwrite) && $stable(pwdata);
  endproperty
  a_hold_until_ready : assert property (p_hold_until_ready)
    else $error("APB: request changed before completion");

  // Completer rules
  property p_known_response;
    @(posedge clk) disable iff (!rst_n)
      psel && penable && pready |-> !$isunknown(pslverr) && (pwrite || !$isunknown(prdata));
  endproperty
  a_known_response : assert property (p_known_response)
    else $error("APB: unknown prdata or pslverr at completion");

  property p_known_ready;
    @(posedge clk) disable iff (!rst_n) psel |-> !$isunknown(pready);
  endproperty
  a_known_ready : assert property (p_known_ready)
    else $error("APB: pready unknown during a transfer");
endinterface

// Soft-bit and monitor ports share this interface, with tdata and tuser
// zero-extended to 32 bits.
interface scv_axis_if (
  input logic clk
);
  logic        rst_n;
  logic        tvalid;
  logic        tready;
  logic [31:0] tdata;
  logic [31:0] tuser;
  logic        tlast;

  // Accepted beats with their cycle, collected here and drained by the monitor
  // class in batches. Class threads that wait on interface events are
  // re-evaluated on every Verilator eval, so the bench avoids them.
  typedef struct packed {
    logic [63:0] cycle;
    logic        tlast;
    logic [31:0] tuser;
    logic [31:0] tdata;
  } beat_t;

  longint cycle;
  beat_t  accepted[$];

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (tvalid && tready) accepted.push_back('{cycle, tlast, tuser, tdata});
  end

  property p_known_valid;
    @(posedge clk) disable iff (!rst_n) !$isunknown(tvalid);
  endproperty
  a_known_valid : assert property (p_known_valid)
    else $error("AXIS: tvalid unknown");

  property p_known_payload;
    @(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown({tdata, tuser, tlast});
  endproperty
  a_known_payload : assert property (p_known_payload)
    else $error("AXIS: payload unknown while tvalid");

  property p_hold_while_stalled;
    @(posedge clk) disable iff (!rst_n)
      tvalid && !tready |=> tvalid && $stable(tdata) && $stable(tuser) && $stable(tlast);
  endproperty
  a_hold_while_stalled : assert property (p_hold_while_stalled)
    else $error("AXIS: beat withdrawn or changed while tready was low");
endinterface
