// Proof harness: eq hands on every cell header once and in order, so the chest order carries through
module scv_eq_order_eq_fv
  import scv_pkg::*;
#(
    parameter int unsigned COUNT_W = 6
) (
    input logic        clk,
    input logic        rst_n,
    input logic        in_valid,
    input scv_chcell_t in_cell,
    input logic        out_ready,
    input logic        mon_ready,
    input logic        watch_pick
);

  logic                              in_ready;
  logic                              out_valid;
  scv_eqcell_t                       out_cell;
  logic                              mon_valid;
  logic        [     AXIS_MON_W-1:0] mon_data;
  logic        [AXIS_MON_USER_W-1:0] mon_user;
  logic                              mon_last;
  logic                              mon_drop;
  logic        [                1:0] busy_modes;

  scv_eq #(
      .chcell_t(scv_chcell_t),
      .eqcell_t(scv_eqcell_t)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (in_valid),
      .in_ready         (in_ready),
      .in_cell          (in_cell),
      .out_valid        (out_valid),
      .out_ready        (out_ready),
      .out_cell         (out_cell),
      .m_axis_mon_tvalid(mon_valid),
      .m_axis_mon_tready(mon_ready),
      .m_axis_mon_tdata (mon_data),
      .m_axis_mon_tuser (mon_user),
      .m_axis_mon_tlast (mon_last),
      .mon_drop         (mon_drop),
      .busy_modes       (busy_modes),
      .cfg              (scv_cfg_t'(0))
  );

  // Start in reset, upstream holds a beat until it is taken
  logic        started_q = 1'b0;
  logic        held_q;
  scv_chcell_t held_cell_q;

  always_ff @(posedge clk) begin
    started_q   <= 1'b1;
    held_q      <= rst_n && in_valid && !in_ready;
    held_cell_q <= in_cell;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (held_q && rst_n) begin
      assume (in_valid && in_cell == held_cell_q);
    end
  end

  // One watched cell, picked freely, and the cells still ahead of it
  logic                        in_fire;
  logic                        out_fire;
  logic                        pick_now;
  logic          [COUNT_W-1:0] occupancy;
  logic          [COUNT_W-1:0] ahead;
  logic                        armed;
  logic                        done;
  scv_cell_hdr_t               watch_hdr;

  assign in_fire  = rst_n && in_valid && in_ready;
  assign out_fire = rst_n && out_valid && out_ready;
  assign pick_now = in_fire && watch_pick && !armed && !done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy <= '0;
      ahead     <= '0;
      armed     <= 1'b0;
      done      <= 1'b0;
      watch_hdr <= '0;
    end else begin
      occupancy <= occupancy + COUNT_W'(in_fire) - COUNT_W'(out_fire);
      if (pick_now) begin
        armed     <= 1'b1;
        ahead     <= occupancy - COUNT_W'(out_fire);
        watch_hdr <= in_cell.hdr;
      end else if (armed && out_fire) begin
        if (ahead == '0) begin
          armed <= 1'b0;
          done  <= 1'b1;
        end else begin
          ahead <= ahead - 1'b1;
        end
      end
    end
  end

  // Where the watched cell sits inside eq: the output FIFO from its head, then
  // the pipeline from the last stage back. These internal invariants make the
  // proof inductive. They name eq internals and its latency, so a change
  // there fails the proof rather than passing it unseen.
  localparam int unsigned STAGES = 21;
  localparam int unsigned FIFO_DEPTH = 8;

  scv_cell_hdr_t               watched_now;
  logic                        watched_found;
  logic          [COUNT_W-1:0] stage_cells;

  always_comb begin
    logic [COUNT_W-1:0] seen;
    watched_now   = '0;
    watched_found = 1'b0;
    stage_cells   = '0;
    for (int s = 1; s <= int'(STAGES); s++) begin
      stage_cells = stage_cells + COUNT_W'(dut.valid_q[s]);
    end
    if (ahead < COUNT_W'(dut.u_out_fifo.count)) begin
      watched_now = dut.u_out_fifo.entries[(32'(dut.u_out_fifo.read_ptr) + 32'(ahead)) % FIFO_DEPTH].hdr;
      watched_found = 1'b1;
    end else begin
      seen = COUNT_W'(dut.u_out_fifo.count);
      for (int s = int'(STAGES); s >= 1; s--) begin
        if (dut.valid_q[s]) begin
          if (seen == ahead && !watched_found) begin
            watched_now   = dut.hdr_q[s];
            watched_found = 1'b1;
          end
          seen = seen + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      assert (occupancy == COUNT_W'(dut.occupancy));
      assert (occupancy == stage_cells + COUNT_W'(dut.u_out_fifo.count));
      assert (32'(dut.u_out_fifo.count) <= FIFO_DEPTH);
      assert ((32'(dut.u_out_fifo.write_ptr) + FIFO_DEPTH - 32'(dut.u_out_fifo.read_ptr)) % FIFO_DEPTH
              == 32'(dut.u_out_fifo.count) % FIFO_DEPTH);
      assert (!armed || (watched_found && watched_now == watch_hdr));
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      // nothing leaves that did not come in
      assert (!out_fire || occupancy != '0);
      // the watched cell leaves with its header exactly when the cells ahead are gone
      assert (!(armed && out_fire && ahead == '0) || out_cell.hdr == watch_hdr);
      // the count of cells occupancy stays within the credits
      assert (32'(occupancy) <= FIFO_DEPTH);
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (done && occupancy == '0);
      cover (armed && 32'(ahead) >= 6);
    end
  end

endmodule
