// Widths and ring items of the impulse refill
package scv_refill_pkg;
  import scv_pkg::*;

  localparam int unsigned NUM_LANES = 3;
  localparam int unsigned SLOTS = (REFILL_MAX + NUM_LANES - 1) / NUM_LANES;
  localparam int unsigned JOB_W = $clog2(REFILL_MAX + 1);
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned TURN_W = 24;
  localparam int unsigned V_W = 16;
  localparam int unsigned R_W = 18;
  localparam int unsigned R_FRAC = 7;
  localparam int unsigned ACC_W = 28;
  localparam int unsigned TW_W = 16;
  localparam int unsigned TERM_W = R_W + 3;
  localparam int unsigned CORR_W = TERM_W + 2 + SLOT_W + 1;

  // Signed element types, so that packed arrays of them index as signed values
  typedef logic signed [V_W-1:0] v_t;
  typedef logic signed [V_W:0] v_sum_t;
  typedef logic signed [R_W-1:0] sample_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [TERM_W-1:0] term_t;

  // Work done by one trip of the ring, one trip per carrier
  typedef enum logic [2:0] {
    TRIP_HOLD   = 3'd0,  // pass unchanged (loading, idle)
    TRIP_SUM    = 3'd1,  // first pass: accumulate H X over the carriers
    TRIP_SCALE  = 3'd2,  // accumulator to sample, phase to the mirror angle
    TRIP_MIRROR = 3'd3,  // add the mirror term, phase back to zero
    TRIP_SPREAD = 3'd4   // second pass: the sample's share of each carrier
  } trip_e;

  // Twiddle table word address of a phase, with what turns the word into the
  // cosine and sine: the table holds the first octant, each sine beside the
  // sine of its mirror index, two entries a word
  localparam int unsigned OCTANT_W = 9;
  localparam int unsigned TABLE_AW = OCTANT_W - 1;

  typedef struct packed {
    logic [1:0]          quadrant;
    logic                mirrored;
    logic [TABLE_AW-1:0] addr;
    logic                half;
  } twiddle_t;

  function automatic twiddle_t twiddle_of(logic [TURN_W-1:0] phase);
    logic [OCTANT_W-1:0] index;
    index = phase[TURN_W-3] ? ~phase[TURN_W-4-:OCTANT_W] : phase[TURN_W-4-:OCTANT_W];
    return
    '{
        quadrant: phase[TURN_W-1-:2],
        mirrored: phase[TURN_W-3],
        addr: index[OCTANT_W-1:1],
        half: index[0]
    }
    ;
  endfunction

  // An instant in the ring, with a sum per branch. In the first pass acc holds
  // the running sum, from the scale trip on it holds the rebuilt sample. The
  // twiddle always follows the phase.
  typedef struct packed {
    logic                    valid;
    logic [NUM_BRANCHES-1:0] branches;
    acc_t [NUM_BRANCHES-1:0] acc_re;
    acc_t [NUM_BRANCHES-1:0] acc_im;
    logic [TURN_W-1:0]       phase;
    logic [TURN_W-1:0]       step;
    logic [PHASE_W-1:0]      mix;
    twiddle_t                twiddle;
  } item_t;

endpackage
