// Widths and ring items of the impulse refill
package scv_refill_pkg;
  import scv_pkg::*;

  localparam int unsigned NUM_LANES = 3;
  localparam int unsigned SLOTS = (NUM_BRANCHES * REFILL_MAX + NUM_LANES - 1) / NUM_LANES;
  localparam int unsigned JOB_W = $clog2(NUM_BRANCHES * REFILL_MAX + 1);
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned TURN_W = 24;
  localparam int unsigned V_W = 16;
  localparam int unsigned R_W = 18;
  localparam int unsigned R_FRAC = 7;
  localparam int unsigned ACC_W = 28;
  localparam int unsigned TW_W = 16;
  localparam int unsigned TERM_W = R_W + 3;
  localparam int unsigned CORR_W = TERM_W + 2 + SLOT_W + 1;

  // Work done by one trip of the ring, one trip per carrier
  typedef enum logic [2:0] {
    TRIP_HOLD   = 3'd0,  // pass unchanged (loading, idle)
    TRIP_SUM    = 3'd1,  // first pass: accumulate H X over the carriers
    TRIP_SCALE  = 3'd2,  // accumulator to sample, phase to the mirror angle
    TRIP_MIRROR = 3'd3,  // add the mirror term, phase back to zero
    TRIP_SPREAD = 3'd4   // second pass: the sample's share of each carrier
  } trip_e;

  // An instant in the ring. In the first pass acc holds the running sum, from
  // the scale trip on it holds the rebuilt sample.
  typedef struct packed {
    logic                    valid;
    logic [BRANCH_W-1:0]     branch;
    logic signed [ACC_W-1:0] acc_re;
    logic signed [ACC_W-1:0] acc_im;
    logic [TURN_W-1:0]       phase;
    logic [TURN_W-1:0]       step;
    logic [PHASE_W-1:0]      mix;
  } item_t;

endpackage
