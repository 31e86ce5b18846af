// Twiddle factor lookup, four cycles from angle to factor
//
// The first-octant table is split into small ROMs, because the flow refuses
// any single memory above 4096 bits and synthesis turns a large constant
// multiplexer back into one.
module scv_fft_twiddle
  import scv_pkg::*;
  import scv_fft_twiddle_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   valid,
    input  logic          [TWIDDLE_ANGLE_LOG2-1:0] angle,
    input  logic                                   inverse,
    output scv_fft_word_t                          factor
);

  localparam int unsigned QUADRANT_LOG2 = TWIDDLE_ANGLE_LOG2 - 2;
  localparam int unsigned OCTANT = 1 << (TWIDDLE_ANGLE_LOG2 - 3);
  localparam int unsigned ROM_ADDR_W = $clog2(TWIDDLE_ENTRIES);
  localparam int unsigned CHUNK_LOG2 = 6;
  localparam int unsigned CHUNK_DEPTH = 1 << CHUNK_LOG2;
  localparam int unsigned CHUNKS = (TWIDDLE_ENTRIES + CHUNK_DEPTH - 1) / CHUNK_DEPTH;
  localparam int unsigned CHUNK_SEL_W = ROM_ADDR_W - CHUNK_LOG2;
  localparam int unsigned ENTRY_W = 2 * TWIDDLE_W;

  // Fold into the first octant
  logic [              1:0] quadrant;
  logic [QUADRANT_LOG2-1:0] offset;
  logic                     reflect;
  logic [QUADRANT_LOG2-1:0] folded;

  assign quadrant = angle[TWIDDLE_ANGLE_LOG2-1-:2];
  assign offset   = angle[QUADRANT_LOG2-1:0];
  assign reflect  = 32'(offset) > OCTANT;
  assign folded   = reflect ? QUADRANT_LOG2'(2 * OCTANT - 32'(offset)) : offset;

  // Quadrant, reflection and sense travel with the lookup
  logic                        valid_q;
  logic [ ROM_ADDR_W-1:0]      rom_addr_q;
  logic [            3:1][1:0] quadrant_q;
  logic [            2:1]      reflect_q;
  logic [            3:1]      inverse_q;
  logic [CHUNK_SEL_W-1:0]      chunk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid;
    end
  end

  always_ff @(posedge clk) begin
    rom_addr_q <= ROM_ADDR_W'(folded);
    quadrant_q <= {quadrant_q[2:1], quadrant};
    reflect_q  <= {reflect_q[1], reflect};
    inverse_q  <= {inverse_q[2:1], inverse};
    chunk_q    <= rom_addr_q[ROM_ADDR_W-1:CHUNK_LOG2];
  end

  // Octant table in chunks
  logic [CHUNKS-1:0][ENTRY_W-1:0] chunk_data;

  for (genvar c = 0; c < CHUNKS; c++) begin : g_chunk
    localparam int unsigned REMAINING = TWIDDLE_ENTRIES - c * CHUNK_DEPTH;
    localparam int unsigned DEPTH = (REMAINING < CHUNK_DEPTH) ? REMAINING : CHUNK_DEPTH;
    localparam int unsigned CHUNK_ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

    scv_rom #(
        .DEPTH   (DEPTH),
        .WIDTH   (ENTRY_W),
        .CONTENTS(TWIDDLE_TABLE[c*CHUNK_DEPTH+:DEPTH])
    ) u_rom (
        .clk  (clk),
        .en   (valid_q && (rom_addr_q[ROM_ADDR_W-1:CHUNK_LOG2] == CHUNK_SEL_W'(c))),
        .addr (CHUNK_ADDR_W'(rom_addr_q)),
        .rdata(chunk_data[c])
    );
  end

  // Pick the chunk and undo the reflection
  logic signed [TWIDDLE_W-1:0] cos_octant_q;
  logic signed [TWIDDLE_W-1:0] sin_octant_q;
  logic        [  ENTRY_W-1:0] entry;

  assign entry = chunk_data[chunk_q];

  always_ff @(posedge clk) begin
    cos_octant_q <= reflect_q[2] ? entry[TWIDDLE_W-1:0] : entry[ENTRY_W-1-:TWIDDLE_W];
    sin_octant_q <= reflect_q[2] ? entry[ENTRY_W-1-:TWIDDLE_W] : entry[TWIDDLE_W-1:0];
  end

  // Unfold to the full circle and pick the rotation sense
  logic signed [TWIDDLE_W-1:0] cos_value;
  logic signed [TWIDDLE_W-1:0] sin_value;
  logic                        cos_negative;
  logic                        sin_negative;
  logic                        im_negative;

  always_comb begin
    cos_value    = quadrant_q[3][0] ? sin_octant_q : cos_octant_q;
    sin_value    = quadrant_q[3][0] ? cos_octant_q : sin_octant_q;
    cos_negative = quadrant_q[3] == 2'd1 || quadrant_q[3] == 2'd2;
    sin_negative = quadrant_q[3][1];
    im_negative  = inverse_q[3] ? sin_negative : !sin_negative;
  end

  always_ff @(posedge clk) begin
    factor.re <= FFT_W'(cos_negative ? -cos_value : cos_value);
    factor.im <= FFT_W'(im_negative ? -sin_value : sin_value);
  end

endmodule
