// Pilot store: the last two scattered pilots of every grid carrier and
// branch, with the low bits of their symbol counts, and the linear temporal
// interpolation between them. A carrier without both pilots of its span holds
// its newest pilot for at most HOLD_MAX symbols either way and is reported as
// held. Every command to the RAM is registered, so in each four-cycle beat the
// port sees the interpolation read in cycle 1, the update read in cycle 2 and
// the write of the previous beat's update in cycle 3.
module scv_ch_pilot_store
  import scv_pkg::*;
#(
    parameter  int unsigned DEPTH   = (CARRIERS_8K + 2) / 3,
    localparam int unsigned INDEX_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input  logic                             update_valid,
    input  logic          [     INDEX_W-1:0] update_index,
    input  logic                             update_pilot,
    input  logic                             update_restart,
    input  logic                             update_ref_bit,
    input  logic          [             7:0] update_time,
    input  scv_cell_val_t [NUM_BRANCHES-1:0] update_y,
    output logic                             update_done,

    input  logic                             read_valid,
    input  logic          [     INDEX_W-1:0] read_index,
    input  logic          [             7:0] read_time,
    output logic                             grid_valid,
    output logic                             grid_held,
    output scv_chan_val_t [NUM_BRANCHES-1:0] grid_h
);

  // One missing pilot leaves a hold of at most three symbols, and two in a
  // row at most seven
  localparam int unsigned HOLD_MAX = 7;
  localparam int unsigned STORE_GAP_MAX = 8;
  // Reads lag updates by the three-symbol data delay
  localparam int unsigned EXPIRE_AGE = HOLD_MAX + 3;


  typedef struct packed {
    logic                             older_valid;
    logic                             newer_valid;
    logic [7:0]                       older_time;
    logic [7:0]                       newer_time;
    scv_chan_val_t [NUM_BRANCHES-1:0] older;
    scv_chan_val_t [NUM_BRANCHES-1:0] newer;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // Pilot value is 4/3 (1 - 2 ref), so h = 3 y / 4 with the sign of the reference
  function automatic logic signed [CHAN_W-1:0] pilot_to_h(logic signed [CELL_W-1:0] y,
                                                          logic ref_bit);
    logic signed [CELL_W+2:0] triple;
    // 3/4 of a cell value always fits the channel width
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [CELL_W+2:0] quarter;
    /* verilator lint_on UNUSEDSIGNAL */
    triple  = (CELL_W + 3)'(y) + ((CELL_W + 3)'(y) <<< 1) + (CELL_W + 3)'(2);
    quarter = triple >>> 2;
    return ref_bit ? -CHAN_W'(quarter) : CHAN_W'(quarter);
  endfunction

  // Update: read, then write in the next beat
  localparam int unsigned UPDATE_LAT = 6;

  logic          [  UPDATE_LAT-1:0] update_pipe;
  logic          [     INDEX_W-1:0] update_index_q;
  logic                             update_pilot_q;
  logic                             update_restart_q;
  logic          [             7:0] update_time_q;
  scv_chan_val_t [NUM_BRANCHES-1:0] update_h_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_pipe <= '0;
    end else begin
      update_pipe <= {update_pipe[UPDATE_LAT-2:0], update_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (update_valid) begin
      update_index_q   <= update_index;
      update_pilot_q   <= update_pilot;
      update_restart_q <= update_restart;
      update_time_q    <= update_time;
      for (int b = 0; b < NUM_BRANCHES; b++) begin
        update_h_q[b].re <= pilot_to_h(update_y[b].re, update_ref_bit);
        update_h_q[b].im <= pilot_to_h(update_y[b].im, update_ref_bit);
      end
    end
  end

  entry_t               ram_rdata;
  entry_t               new_entry;
  entry_t               write_entry_q;
  logic   [INDEX_W-1:0] write_index_q;
  logic                 write_needed_q;

  // Every grid carrier is read at every stored symbol, so an entry past the
  // hold limit is cleared there. Stamps are therefore never more than a few
  // symbols old and the 8-bit counts cannot alias, as long as the stored
  // symbols come at most STORE_GAP_MAX counts apart. Chest restarts the fill
  // after a longer gap.
  logic [7:0] update_age;
  logic       expired;

  assign update_age = update_time_q - ram_rdata.newer_time;
  assign expired = ram_rdata.newer_valid && (update_age > 8'(EXPIRE_AGE));

  always_comb begin
    new_entry = ram_rdata;
    if (update_pilot_q) begin
      new_entry.older_valid = ram_rdata.newer_valid;
      new_entry.older_time  = ram_rdata.newer_time;
      new_entry.older       = ram_rdata.newer;
      new_entry.newer_valid = 1'b1;
      new_entry.newer_time  = update_time_q;
      new_entry.newer       = update_h_q;
    end else if (expired || update_restart_q) begin
      new_entry.newer_valid = 1'b0;
      new_entry.older_valid = 1'b0;
    end
    if (update_restart_q) begin
      new_entry.older_valid = 1'b0;
    end
  end

  // The read data of an update arrives as the next update is taken, so the
  // request moves to its own write registers there
  always_ff @(posedge clk) begin
    if (update_pipe[3]) begin
      write_entry_q  <= new_entry;
      write_index_q  <= update_index_q;
      write_needed_q <= update_pilot_q || update_restart_q || expired;
    end
  end

  // RAM commands. Entries past the first 2048 go to a tail RAM of their own,
  // so the 8K store fills three 2048-deep macros and a row of 256-deep ones
  // instead of a second, nearly empty row of 2048-deep macros.
  localparam int unsigned MAIN_DEPTH = (DEPTH > 2048) ? 2048 : DEPTH;
  localparam int unsigned TAIL_DEPTH = DEPTH - MAIN_DEPTH;
  localparam int unsigned MAIN_AW = (MAIN_DEPTH > 1) ? $clog2(MAIN_DEPTH) : 1;

  logic                 next_en;
  logic                 next_we;
  logic   [INDEX_W-1:0] next_addr;
  logic                 next_tail;
  logic                 main_en_q;
  logic                 tail_en_q;
  logic                 ram_we_q;
  logic   [MAIN_AW-1:0] ram_addr_q;
  logic   [        1:0] tail_pipe;
  entry_t               main_rdata;
  entry_t               tail_rdata;

  always_comb begin
    next_en   = read_valid || update_pipe[0] || (update_pipe[UPDATE_LAT-1] && write_needed_q);
    next_we   = !read_valid && !update_pipe[0] && update_pipe[UPDATE_LAT-1] && write_needed_q;
    next_addr = write_index_q;
    if (read_valid) begin
      next_addr = read_index;
    end else if (update_pipe[0]) begin
      next_addr = update_index_q;
    end
    next_tail = (TAIL_DEPTH != 0) && (32'(next_addr) >= MAIN_DEPTH);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_en_q <= 1'b0;
      tail_en_q <= 1'b0;
      ram_we_q  <= 1'b0;
    end else begin
      main_en_q <= next_en && !next_tail;
      tail_en_q <= next_en && next_tail;
      ram_we_q  <= next_we;
    end
  end

  always_ff @(posedge clk) begin
    ram_addr_q <= MAIN_AW'(next_tail ? next_addr - INDEX_W'(MAIN_DEPTH) : next_addr);
    tail_pipe  <= {tail_pipe[0], tail_en_q};
  end

  scv_ram_sp #(
      .DEPTH(MAIN_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_store (
      .clk  (clk),
      .en   (main_en_q),
      .we   (ram_we_q),
      .addr (ram_addr_q),
      .wdata(write_entry_q),
      .rdata(main_rdata)
  );

  if (TAIL_DEPTH != 0) begin : g_tail
    localparam int unsigned TAIL_AW = (TAIL_DEPTH > 1) ? $clog2(TAIL_DEPTH) : 1;

    scv_ram_sp #(
        .DEPTH(TAIL_DEPTH),
        .WIDTH(ENTRY_W)
    ) u_tail (
        .clk  (clk),
        .en   (tail_en_q),
        .we   (ram_we_q),
        .addr (TAIL_AW'(ram_addr_q)),
        .wdata(write_entry_q),
        .rdata(tail_rdata)
    );
  end else begin : g_no_tail
    assign tail_rdata = '0;
  end

  assign ram_rdata   = tail_pipe[1] ? tail_rdata : main_rdata;

  assign update_done = update_pipe[UPDATE_LAT-1];

  // Interpolation: weights (4 - d, d) in quarters between the two pilots
  localparam int unsigned READ_LAT = 3;

  logic [READ_LAT-1:0] read_pipe;
  logic [         7:0] read_time_q[READ_LAT];
  logic                use_linear;
  logic                use_newer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe <= '0;
    end else begin
      read_pipe <= {read_pipe[READ_LAT-2:0], read_valid};
    end
  end

  always_ff @(posedge clk) begin
    read_time_q[0] <= read_time;
    for (int i = 1; i < READ_LAT; i++) begin
      read_time_q[i] <= read_time_q[i-1];
    end
  end

  logic        [7:0] since_older;
  logic        [7:0] span;
  logic signed [7:0] since_newer;
  logic              use_exact;

  always_comb begin
    since_older = read_time_q[READ_LAT-1] - ram_rdata.older_time;
    since_newer = read_time_q[READ_LAT-1] - ram_rdata.newer_time;
    span = ram_rdata.newer_time - ram_rdata.older_time;
    use_linear  = ram_rdata.older_valid && ram_rdata.newer_valid && (span == 8'd4)
                && (since_older <= 8'd4);
    use_exact = ram_rdata.newer_valid && (since_newer == '0);
    use_newer = ram_rdata.newer_valid && (since_newer <= $signed(8'(HOLD_MAX)))
              && (since_newer >= -$signed(8'(HOLD_MAX)));
  end

  logic                             mix_valid;
  logic                             mix_held;
  logic                             mix_linear;
  logic                             mix_newer;
  logic          [             2:0] mix_weight;
  scv_chan_val_t [NUM_BRANCHES-1:0] mix_older;
  scv_chan_val_t [NUM_BRANCHES-1:0] mix_newer_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mix_valid <= 1'b0;
    end else begin
      mix_valid <= read_pipe[READ_LAT-1];
    end
  end

  always_ff @(posedge clk) begin
    mix_linear      <= use_linear;
    mix_held        <= !use_linear && !use_exact;
    mix_newer       <= use_newer;
    mix_weight      <= since_older[2:0];
    mix_older       <= ram_rdata.older;
    mix_newer_value <= ram_rdata.newer;
  end


  function automatic logic signed [CHAN_W-1:0] blend(
      logic signed [CHAN_W-1:0] older, logic signed [CHAN_W-1:0] newer, logic [2:0] newer_weight);
    logic signed [CHAN_W+3:0] sum;
    logic signed [CHAN_W+3:0] older_part;
    logic signed [CHAN_W+3:0] newer_part;
    unique case (newer_weight)
      3'd0: begin
        older_part = (CHAN_W + 4)'(older) <<< 2;
        newer_part = '0;
      end
      3'd1: begin
        older_part = ((CHAN_W + 4)'(older) <<< 1) + (CHAN_W + 4)'(older);
        newer_part = (CHAN_W + 4)'(newer);
      end
      3'd2: begin
        older_part = (CHAN_W + 4)'(older) <<< 1;
        newer_part = (CHAN_W + 4)'(newer) <<< 1;
      end
      3'd3: begin
        older_part = (CHAN_W + 4)'(older);
        newer_part = ((CHAN_W + 4)'(newer) <<< 1) + (CHAN_W + 4)'(newer);
      end
      default: begin
        older_part = '0;
        newer_part = (CHAN_W + 4)'(newer) <<< 2;
      end
    endcase
    sum = older_part + newer_part + (CHAN_W + 4)'(2);
    return CHAN_W'(sum >>> 2);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_valid <= 1'b0;
    end else begin
      grid_valid <= mix_valid;
    end
  end

  always_ff @(posedge clk) begin
    grid_held <= mix_held;
    for (int b = 0; b < NUM_BRANCHES; b++) begin
      if (mix_linear) begin
        grid_h[b].re <= blend(mix_older[b].re, mix_newer_value[b].re, mix_weight);
        grid_h[b].im <= blend(mix_older[b].im, mix_newer_value[b].im, mix_weight);
      end else if (mix_newer) begin
        grid_h[b] <= mix_newer_value[b];
      end else begin
        grid_h[b] <= '0;
      end
    end
  end

`ifndef SYNTHESIS
  a_no_port_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(read_valid && update_pipe[0])
    && !((read_valid || update_pipe[0]) && update_pipe[UPDATE_LAT-1] && write_needed_q));

  a_stamp_young :
  assert property (@(posedge clk) disable iff (!rst_n)
    (update_pipe[3] && ram_rdata.newer_valid && !update_restart_q) |-> (update_age <= 8'(EXPIRE_AGE + STORE_GAP_MAX)));

  a_update_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) update_valid |=> !update_valid [* 3]);
`endif

endmodule
