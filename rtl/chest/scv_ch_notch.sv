// Notch response in the channel estimate. The pilot grid of the leaving
// symbol is divided by the response of r2c's locked notches before the
// frequency interpolator, and every estimate is multiplied by it afterwards,
// so eq sees the channel times the notches. Both factors come from the notch
// state taken at the symbol's start and wait in queues that run ahead of the
// reads, which are held back while their factor is missing. A symbol without
// a locked notch passes straight through.
module scv_ch_notch
  import scv_pkg::*;
#(
    parameter type chcell_t = scv_chcell_t
) (
    input logic clk,
    input logic rst_n,

    input logic                                               start,
    input scv_mode_e                                          mode,
    input scv_notch_rep_t [NUM_BRANCHES-1:0][NUM_NOTCHES-1:0] notch_rep,
    input logic signed    [       NCO_W-1:0]                  derot_freq,

    input  logic                             grid_read,
    output logic                             grid_ready,
    input  logic                             grid_valid,
    input  scv_chan_val_t [NUM_BRANCHES-1:0] grid_h,
    output logic                             grid_out_valid,
    output scv_chan_val_t [NUM_BRANCHES-1:0] grid_out_h,

    input  logic    cell_read,
    output logic    cell_ready,
    input  logic    cell_valid,
    input  chcell_t cell_in,
    output logic    cell_out_valid,
    output chcell_t cell_out
);

  localparam int unsigned FACTOR_W = 24;
  localparam int unsigned GRID_FRAC = 12;
  localparam int unsigned CELL_FRAC = 16;
  localparam int unsigned GRID_DEPTH = 8;
  localparam int unsigned CELL_DEPTH = 16;
  // The grid keeps its slot in chest's four-cycle beat, which it shares with
  // the rotation back of the estimates
  localparam int unsigned GRID_LAT = 4;
  localparam int unsigned PROD_W = CHAN_W + FACTOR_W;
  localparam logic signed [CHAN_W-1:0] CHAN_MAX = {1'b0, {(CHAN_W - 1) {1'b1}}};
  localparam logic signed [CHAN_W-1:0] CHAN_MIN = {1'b1, {(CHAN_W - 1) {1'b0}}};

  function automatic logic signed [CHAN_W-1:0] round_saturate(logic signed [PROD_W:0] sum,
                                                              int unsigned frac);
    logic signed [PROD_W:0] rounded;
    rounded = (sum + ((PROD_W + 1)'(1) <<< (frac - 1))) >>> frac;
    if (rounded > (PROD_W + 1)'(CHAN_MAX)) begin
      return CHAN_MAX;
    end else if (rounded < (PROD_W + 1)'(CHAN_MIN)) begin
      return CHAN_MIN;
    end
    return CHAN_W'(rounded);
  endfunction

  // Without a locked notch the factors are one, so a symbol passes straight
  // through with the timing it would have without this unit
  logic bypass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass <= 1'b1;
    end else if (start) begin
      bypass <= 1'b1;
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        for (int n = 0; n < NUM_NOTCHES; n++) begin
          if (notch_rep[b][n].locked) begin
            bypass <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pilot grid
  // ---------------------------------------------------------------------------
  logic                                                      grid_pop;
  logic        [$clog2(GRID_DEPTH+1)-1:0]                    grid_count;
  logic signed [        NUM_BRANCHES-1:0][1:0][FACTOR_W-1:0] grid_factor;
  logic        [$clog2(GRID_DEPTH+1)-1:0]                    grid_open;

  scv_ch_notch_gen #(
      .RESPONSE    (1'b0),
      .CARRIER_STEP(3),
      .DEPTH       (GRID_DEPTH)
  ) u_grid_gen (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .mode       (mode),
      .notch_rep  (notch_rep),
      .derot_freq (derot_freq),
      .pop        (grid_pop),
      .count      (grid_count),
      .head_factor(grid_factor)
  );

  // Reads in flight each own one queued factor
  assign grid_pop   = grid_valid && !bypass;
  assign grid_ready = bypass || (grid_count > grid_open);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_open <= '0;
    end else if (start) begin
      grid_open <= '0;
    end else begin
      grid_open <= grid_open + $bits(grid_open)'(grid_read && !bypass) -
          $bits(grid_open)'(grid_pop);
    end
  end

  logic          [    GRID_LAT-1:0]                    grid_pipe;
  scv_chan_val_t [NUM_BRANCHES-1:0]                    grid_in_q;
  logic signed   [NUM_BRANCHES-1:0][1:0][FACTOR_W-1:0] grid_factor_q;
  logic signed   [      PROD_W-1:0]                    grid_prod     [NUM_BRANCHES][4];
  scv_chan_val_t [NUM_BRANCHES-1:0]                    grid_fixed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_pipe <= '0;
    end else begin
      grid_pipe <= {grid_pipe[GRID_LAT-2:0], grid_pop};
    end
  end

  // Products
  always_ff @(posedge clk) begin
    grid_in_q     <= grid_h;
    grid_factor_q <= grid_factor;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      grid_prod[b][0] <= $signed(grid_in_q[b].re) * $signed(grid_factor_q[b][0]);
      grid_prod[b][1] <= $signed(grid_in_q[b].im) * $signed(grid_factor_q[b][1]);
      grid_prod[b][2] <= $signed(grid_in_q[b].re) * $signed(grid_factor_q[b][1]);
      grid_prod[b][3] <= $signed(grid_in_q[b].im) * $signed(grid_factor_q[b][0]);
    end
  end

  // Sums
  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      grid_fixed[b].re <= round_saturate(
          (PROD_W + 1)'(grid_prod[b][0]) - (PROD_W + 1)'(grid_prod[b][1]), GRID_FRAC
      );
      grid_fixed[b].im <= round_saturate(
          (PROD_W + 1)'(grid_prod[b][2]) + (PROD_W + 1)'(grid_prod[b][3]), GRID_FRAC
      );
    end
  end

  scv_chan_val_t [NUM_BRANCHES-1:0] grid_fixed_q;

  always_ff @(posedge clk) begin
    grid_fixed_q <= grid_fixed;
  end

  assign grid_out_valid = bypass ? grid_valid : grid_pipe[GRID_LAT-1];
  assign grid_out_h     = bypass ? grid_h : grid_fixed_q;

  // ---------------------------------------------------------------------------
  // Estimates
  // ---------------------------------------------------------------------------
  logic                                                      cell_pop;
  logic        [$clog2(CELL_DEPTH+1)-1:0]                    cell_count;
  logic signed [        NUM_BRANCHES-1:0][1:0][FACTOR_W-1:0] cell_factor;
  logic        [$clog2(CELL_DEPTH+1)-1:0]                    cell_open;

  scv_ch_notch_gen #(
      .RESPONSE    (1'b1),
      .CARRIER_STEP(1),
      .DEPTH       (CELL_DEPTH)
  ) u_cell_gen (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .mode       (mode),
      .notch_rep  (notch_rep),
      .derot_freq (derot_freq),
      .pop        (cell_pop),
      .count      (cell_count),
      .head_factor(cell_factor)
  );

  assign cell_pop   = cell_valid && !bypass;
  assign cell_ready = bypass || (cell_count > cell_open);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_open <= '0;
    end else if (start) begin
      cell_open <= '0;
    end else begin
      cell_open <= cell_open + $bits(cell_open)'(cell_read && !bypass) -
          $bits(cell_open)'(cell_pop);
    end
  end

  logic        [             1:0]                    cell_pipe;
  logic                                              cell_fixed_valid;
  chcell_t                                           cell_fixed;
  chcell_t                                           cell_q;
  chcell_t                                           cell_p;
  logic signed [NUM_BRANCHES-1:0][1:0][FACTOR_W-1:0] cell_factor_q;
  logic signed [      PROD_W-1:0]                    cell_prod        [NUM_BRANCHES][4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_pipe        <= '0;
      cell_fixed_valid <= 1'b0;
    end else begin
      cell_pipe        <= {cell_pipe[0], cell_pop};
      cell_fixed_valid <= cell_pipe[1];
    end
  end

  always_ff @(posedge clk) begin
    cell_q        <= cell_in;
    cell_factor_q <= cell_factor;
    cell_p        <= cell_q;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      cell_prod[b][0] <= $signed(cell_q.h[b].re) * $signed(cell_factor_q[b][0]);
      cell_prod[b][1] <= $signed(cell_q.h[b].im) * $signed(cell_factor_q[b][1]);
      cell_prod[b][2] <= $signed(cell_q.h[b].re) * $signed(cell_factor_q[b][1]);
      cell_prod[b][3] <= $signed(cell_q.h[b].im) * $signed(cell_factor_q[b][0]);
    end
  end

  always_ff @(posedge clk) begin
    cell_fixed <= cell_p;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      cell_fixed.h[b].re <= round_saturate(
          (PROD_W + 1)'(cell_prod[b][0]) - (PROD_W + 1)'(cell_prod[b][1]), CELL_FRAC
      );
      cell_fixed.h[b].im <= round_saturate(
          (PROD_W + 1)'(cell_prod[b][2]) + (PROD_W + 1)'(cell_prod[b][3]), CELL_FRAC
      );
    end
  end

  assign cell_out_valid = bypass ? cell_valid : cell_fixed_valid;
  assign cell_out       = bypass ? cell_in : cell_fixed;

`ifndef SYNTHESIS
  a_grid_factor :
  assert property (@(posedge clk) disable iff (!rst_n) grid_pop |-> (grid_count != '0));

  a_cell_factor :
  assert property (@(posedge clk) disable iff (!rst_n) cell_pop |-> (cell_count != '0));

  a_bypass_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    bypass |-> ((grid_pipe == '0) && (cell_pipe == '0) && !cell_fixed_valid));

  a_grid_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) grid_valid |=> !grid_valid [* GRID_LAT - 1]);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> ((grid_open == '0) && (cell_open == '0) && !grid_valid && !cell_valid));
`endif

endmodule
