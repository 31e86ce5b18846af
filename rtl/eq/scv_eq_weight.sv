// Branch weights of one cell from its noise states
//
// Each branch's weight is 2^-(r / 128), with r taken in two stages from the
// carrier's states, its measurement count and the branch levels frozen at the
// symbol start. The first stage takes how far each state stands from its own
// branch level and compares the branches beyond the dead zone of the count,
// so the scatter of states that hold few measurements stays out of the
// weights. The second adds the largest of these to the branch offset and
// weighs a state far above the lower level down on its own.
module scv_eq_weight
  import scv_pkg::*;
  import scv_eq_noise_pkg::*;
#(
    parameter  int unsigned STATE_W = 12,
    localparam int unsigned INT_W   = STATE_W - NOISE_FRAC
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic [              3:0]                   noise_shift,
    // States and count, two cycles after the lookup
    input  logic                                       state_valid,
    input  logic [ NUM_BRANCHES-1:0][     STATE_W-1:0] state,
    input  logic [NOISE_COUNT_W-1:0]                   count,
    // Branch levels, offsets and floor of the symbol
    input  logic [ NUM_BRANCHES-1:0][     STATE_W-1:0] level,
    input  logic [ NUM_BRANCHES-1:0][     STATE_W-1:0] offset,
    input  logic [      STATE_W-1:0]                   floor_level,
    // A symbol that starts afresh takes the fresh offsets alone
    input  logic                                       weigh_valid,
    input  logic                                       weigh_init,
    input  logic [ NUM_BRANCHES-1:0][     STATE_W-1:0] fresh_offset,
    output logic [ NUM_BRANCHES-1:0][NOISE_GAIN_W-1:0] gain,
    output logic [ NUM_BRANCHES-1:0][       INT_W-1:0] shift
);

  // Candidates span the difference of two state-sized differences
  localparam int unsigned CAND_W = STATE_W + 4;
  localparam int signed STATE_MAX = (1 << STATE_W) - 1;
  // With the other branch's level this far above, the whole difference would
  // lower the CSI on the scatter of a branch that adds little to the sum.
  localparam int unsigned DEEP_SPAN = 2 << NOISE_FRAC;

  typedef logic signed [CAND_W-1:0] cand_t;

  function automatic cand_t widen(input logic [STATE_W-1:0] value);
    return cand_t'({1'b0, value});
  endfunction

  // Dead zone of the count
  logic [NOISE_DEAD_W-1:0] dead;
  logic                    deep_ok;

  assign dead = NOISE_DEAD[noise_shift][count];
  assign deep_ok = count >= NOISE_COUNT_W'(NOISE_DEEP_COUNT)
      && offset[0] < STATE_W'(DEEP_SPAN) && offset[1] < STATE_W'(DEEP_SPAN);

  // Distance from the own level, and the candidates
  // rise is floored at 0 and compared beyond the dead zone, and apart takes
  // the whole difference beyond twice the dead zone once the states have
  // averaged enough.
  logic  [NUM_BRANCHES-1:0][STATE_W-1:0] rise;
  cand_t                                 from_level[NUM_BRANCHES];
  cand_t                                 step_3    [NUM_BRANCHES];
  cand_t                                 apart_3   [NUM_BRANCHES];
  cand_t                                 over_3    [NUM_BRANCHES];

  always_comb begin
    for (int b = 0; b < int'(NUM_BRANCHES); b++) begin
      rise[b] = (state[b] > level[b]) ? state[b] - level[b] : '0;
      from_level[b] = widen(state[b]) - widen(level[b]);
    end
  end

  always_ff @(posedge clk) begin
    if (state_valid) begin
      for (int b = 0; b < int'(NUM_BRANCHES); b++) begin
        step_3[b]  <= widen(rise[b]) - widen(rise[1-b]) - cand_t'(dead);
        apart_3[b] <= deep_ok ? from_level[b] - from_level[1-b] - (cand_t'(dead) <<< 1) : '0;
        over_3[b]  <= widen(state[b]) - widen(floor_level);
      end
    end
  end

  // Largest excess of each branch
  always_ff @(posedge clk) begin
    if (weigh_valid) begin
      for (int b = 0; b < int'(NUM_BRANCHES); b++) begin
        cand_t               beyond;
        cand_t               excess;
        logic  [STATE_W-1:0] value;
        beyond = (step_3[b] > apart_3[b]) ? step_3[b] : apart_3[b];
        if (beyond < 0) begin
          beyond = '0;
        end
        excess = widen(offset[b]) + beyond;
        if (over_3[b] > excess) begin
          excess = over_3[b];
        end
        if (weigh_init) begin
          value = fresh_offset[b];
        end else if (excess > cand_t'(STATE_MAX)) begin
          value = STATE_W'(STATE_MAX);
        end else begin
          value = STATE_W'(excess);
        end
        gain[b]  <= NOISE_GAIN[value[NOISE_FRAC-1:0]];
        shift[b] <= value[STATE_W-1:NOISE_FRAC];
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_dead_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_valid |-> dead >= NOISE_DEAD_W'(NOISE_DEAD_FLOOR) && dead <= NOISE_DEAD_W'(NOISE_DEAD_FRESH));

  a_stage_order :
  assert property (@(posedge clk) disable iff (!rst_n) state_valid |=> weigh_valid);
`endif

endmodule
