// Vectoring CORDIC, one iteration per cycle, angle in turns x 2^PHASE_W
module scv_presync_cordic
  import scv_pkg::*;
#(
    parameter int unsigned IN_W = 16
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic signed [   IN_W-1:0] in_re,
    input  logic signed [   IN_W-1:0] in_im,
    output logic                      busy,
    output logic                      done,
    output logic signed [PHASE_W-1:0] angle
);

  localparam int unsigned ITERATIONS = 14;
  localparam int unsigned XY_W = IN_W + 3;
  localparam int unsigned COUNT_W = $clog2(ITERATIONS + 1);

  // atan(2^-i) in turns x 2^16
  localparam logic [ITERATIONS-1:0][15:0] ATAN_TABLE = {
    16'd1,
    16'd3,
    16'd5,
    16'd10,
    16'd20,
    16'd41,
    16'd81,
    16'd163,
    16'd326,
    16'd651,
    16'd1297,
    16'd2555,
    16'd4836,
    16'd8192
  };

  logic signed [   XY_W-1:0] x;
  logic signed [   XY_W-1:0] y;
  logic signed [PHASE_W-1:0] z;
  logic        [COUNT_W-1:0] step;
  logic signed [   XY_W-1:0] x_shifted;
  logic signed [   XY_W-1:0] y_shifted;
  logic signed [PHASE_W-1:0] atan_step;

  assign x_shifted = x >>> step;
  assign y_shifted = y >>> step;
  assign atan_step = PHASE_W'(ATAN_TABLE[step]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x    <= '0;
      y    <= '0;
      z    <= '0;
      step <= '0;
      busy <= 1'b0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        // Left half plane: rotate by half a turn first
        busy <= 1'b1;
        step <= '0;
        if (in_re < 0) begin
          x <= -XY_W'(in_re);
          y <= -XY_W'(in_im);
          z <= {1'b1, {(PHASE_W - 1) {1'b0}}};
        end else begin
          x <= XY_W'(in_re);
          y <= XY_W'(in_im);
          z <= '0;
        end
      end else if (busy) begin
        if (y >= 0) begin
          x <= x + y_shifted;
          y <= y - x_shifted;
          z <= z + atan_step;
        end else begin
          x <= x - y_shifted;
          y <= y + x_shifted;
          z <= z - atan_step;
        end
        if (step == COUNT_W'(ITERATIONS - 1)) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
        step <= step + 1'b1;
      end
    end
  end

  // Valid while done is high
  assign angle = z;

`ifndef SYNTHESIS
  logic checks_on;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on <= 1'b0;
    end else begin
      checks_on <= 1'b1;
    end
  end

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!checks_on) start |-> !busy)
  else $error("scv_presync_cordic: start while busy");
`endif

endmodule
