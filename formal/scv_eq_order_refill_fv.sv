// Proof harness: refill hands on every cell header once and in order
module scv_eq_order_refill_fv
  import scv_pkg::*;
#(
    parameter bit          FREE_VALUES = 1'b0,
    parameter int unsigned COUNT_W     = 6
) (
    input logic           clk,
    input logic           rst_n,
    input scv_cfg_t       cfg,
    input logic           flush,
    input logic           blank_valid,
    input scv_blank_rec_t blank_rec,
    input logic           in_valid,
    input scv_chcell_t    in_cell_free,
    input logic           out_ready,
    input logic           watch_pick
);

  logic              blank_ready;
  logic              in_ready;
  scv_chcell_t       in_cell;
  logic              out_valid;
  scv_chcell_t       out_cell;
  logic        [1:0] busy_modes;

  // With FREE_VALUES clear the cell values are tied to zero, so the
  // correction datapath folds away and the runs stay short. The lookup and
  // the pass timing do not depend on the values.
  always_comb begin
    in_cell = in_cell_free;
    if (!FREE_VALUES) begin
      in_cell.y = '0;
      in_cell.h = '0;
    end
  end

  scv_refill dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .flush      (flush),
      .blank_valid(blank_valid),
      .blank_ready(blank_ready),
      .blank_rec  (blank_rec),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_cell    (in_cell),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_cell   (out_cell),
      .busy_modes (busy_modes)
  );

  // Start in reset, configuration fixed, upstream holds a beat until taken
  logic           started_q = 1'b0;
  scv_cfg_t       cfg_q;
  logic           held_q;
  scv_chcell_t    held_cell_q;
  logic           blank_held_q;
  scv_blank_rec_t blank_rec_q;

  always_ff @(posedge clk) begin
    started_q    <= 1'b1;
    cfg_q        <= cfg;
    held_q       <= rst_n && in_valid && !in_ready;
    held_cell_q  <= in_cell;
    blank_held_q <= rst_n && blank_valid && !blank_ready;
    blank_rec_q  <= blank_rec;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (cfg == cfg_q);
    end
    if (held_q && rst_n) begin
      assume (in_valid && in_cell == held_cell_q);
    end
    if (blank_held_q && rst_n) begin
      assume (blank_valid && blank_rec == blank_rec_q);
    end
  end

  // Input stream as chest delivers it: whole symbols of the mode's carriers from 0, one tag each
  logic                     open_q;
  logic     [CARRIER_W-1:0] carrier_q;
  scv_tag_t                 tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q    <= 1'b0;
      carrier_q <= '0;
      tag_q     <= '0;
    end else if (rst_n && in_valid && in_ready) begin
      open_q    <= !in_cell.hdr.last;
      carrier_q <= in_cell.hdr.carrier;
      tag_q     <= in_cell.hdr.tag;
    end
  end

  always_comb begin
    if (in_valid) begin
      assume (in_cell.hdr.first == !open_q);
      assume (in_cell.hdr.carrier == (open_q ? carrier_q + 1'b1 : '0));
      assume (in_cell.hdr.last == (32'(in_cell.hdr.carrier) == 32'(carriers(
          in_cell.hdr.tag.cfg.mode
      )) - 1));
      assume (32'(in_cell.hdr.kind) <= 32'(CELL_NULL));
      if (open_q) begin
        assume (in_cell.hdr.tag == tag_q);
      end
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

  // Eq assumes that a beat stays put until it is taken, so we prove it here
  logic        out_held_q;
  scv_chcell_t out_cell_q;

  always_ff @(posedge clk) begin
    out_held_q <= rst_n && out_valid && !out_ready;
    out_cell_q <= out_cell;
  end

  // Properties
  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      assert (!out_held_q || (out_valid && out_cell == out_cell_q));
      assert (!out_fire || occupancy != '0);
      assert (!(armed && out_fire && ahead == '0) || out_cell.hdr == watch_hdr);
      assert (32'(occupancy) <= 2 * CARRIERS_8K);
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (done && occupancy == '0);
      cover (armed && 32'(ahead) >= 4);
    end
  end

endmodule
