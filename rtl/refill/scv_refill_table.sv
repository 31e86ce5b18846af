// Twiddle table fill for the refill lanes after reset
//
// Each lane reads its twiddles from a register file that holds the first
// octant of the shared quarter-wave sine table. After every reset this block
// walks the octant from both ends at once, rebuilding each sine from its
// second difference (always -1, 0 or +1), and writes one word of two entries
// every other cycle into all lanes. ready rises once the last word is in.
module scv_refill_table
  import scv_pkg::*;
  import scv_refill_pkg::*;
  import scv_sine_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    output logic                we,
    output logic [TABLE_AW-1:0] waddr,
    output logic [4*SINE_W-1:0] wdata,
    output logic                ready
);

  localparam int unsigned ENTRIES = 1 << SINE_ADDR_W;
  localparam int unsigned STEPS = 1 << OCTANT_W;
  localparam int unsigned SLOPE_W = 8;

  typedef struct packed {
    logic signed [1:0] falling;
    logic signed [1:0] rising;
  } bend_t;

  typedef bend_t [STEPS-1:0] bend_table_t;

  function automatic int entry(int index);
    return int'(SINE_QUARTER[index]);
  endfunction

  // Second differences of the rising walk from entry 0 and of the falling walk
  // from entry ENTRIES - 1, step by step
  function automatic bend_table_t bend_table();
    bend_table_t bends;
    for (int i = 0; i < STEPS; i++) begin
      int k;
      k = ENTRIES - 3 - i;
      bends[i].rising = 2'(entry(i + 2) - 2 * entry(i + 1) + entry(i));
      bends[i].falling = 2'(entry(k + 2) - 2 * entry(k + 1) + entry(k));
    end
    return bends;
  endfunction

  localparam bend_table_t BENDS = bend_table();
  localparam logic [SINE_W-1:0] RISE_START = SINE_QUARTER[0];
  localparam logic [SINE_W-1:0] FALL_START = SINE_QUARTER[ENTRIES-1];
  localparam logic signed [SLOPE_W-1:0] RISE_SLOPE = SLOPE_W'(entry(1) - entry(0));
  localparam logic signed [SLOPE_W-1:0] FALL_SLOPE = SLOPE_W'(entry(
      ENTRIES - 1
  ) - entry(
      ENTRIES - 2
  ));

  logic        [OCTANT_W-1:0] index;
  logic                       walking;
  logic                       last_word;
  logic        [  SINE_W-1:0] rise_value;
  logic        [  SINE_W-1:0] fall_value;
  logic signed [ SLOPE_W-1:0] rise_slope;
  logic signed [ SLOPE_W-1:0] fall_slope;
  logic        [2*SINE_W-1:0] even_entry;
  bend_t                      bend;

  assign bend = BENDS[index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index      <= '0;
      walking    <= 1'b1;
      last_word  <= 1'b0;
      ready      <= 1'b0;
      rise_value <= RISE_START;
      fall_value <= FALL_START;
      rise_slope <= RISE_SLOPE;
      fall_slope <= FALL_SLOPE;
      even_entry <= '0;
      we         <= 1'b0;
      waddr      <= '0;
      wdata      <= '0;
    end else begin
      we <= 1'b0;
      if (walking) begin
        rise_value <= rise_value + SINE_W'(rise_slope);
        fall_value <= fall_value - SINE_W'(fall_slope);
        rise_slope <= rise_slope + SLOPE_W'(bend.rising);
        fall_slope <= fall_slope - SLOPE_W'(bend.falling);
        index      <= index + 1'b1;
        if (index[0]) begin
          we    <= 1'b1;
          waddr <= index[OCTANT_W-1:1];
          wdata <= {rise_value, fall_value, even_entry};
        end else begin
          even_entry <= {rise_value, fall_value};
        end
        if (index == '1) begin
          walking   <= 1'b0;
          last_word <= 1'b1;
        end
      end
      if (last_word) begin
        last_word <= 1'b0;
        ready     <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  function automatic logic [4*SINE_W-1:0] expected_word(logic [TABLE_AW-1:0] address);
    int odd;
    int even;
    odd  = 2 * int'(address) + 1;
    even = 2 * int'(address);
    return {
      SINE_QUARTER[odd],
      SINE_QUARTER[ENTRIES-1-odd],
      SINE_QUARTER[even],
      SINE_QUARTER[ENTRIES-1-even]
    };
  endfunction

  a_word_exact :
  assert property (@(posedge clk) disable iff (!rst_n) we |-> wdata == expected_word(waddr));
  a_ready_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> !walking && !we);
`endif

endmodule
