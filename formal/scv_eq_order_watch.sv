// Helper counters that follow one watched symbol and its successor through chest and eq
module scv_eq_order_watch
  import scv_pkg::*;
#(
    parameter  int unsigned SYM_W = 5,
    localparam int unsigned IDX_W = $clog2(CARRIERS_8K + 1),
    localparam int unsigned POS_W = $clog2(CARRIERS_8K)
) (
    input logic clk,
    input logic rst_n,

    input logic     [IDX_W-1:0] watch_index,
    input scv_tag_t             watch_tag,
    input scv_tag_t             next_tag,

    input logic          in_fire,
    input scv_cell_hdr_t in_hdr,
    input logic          flush,
    input logic          out_fire,
    input scv_cell_hdr_t out_hdr,

    output logic          [SYM_W-1:0] symbols_in,
    output logic                      watch_out_now,
    output logic                      next_out_now,
    output logic          [IDX_W-1:0] watch_in,
    output logic          [IDX_W-1:0] watch_out,
    output logic                      watch_closed,
    output logic                      watch_flushed,
    output logic                      watch_recorded,
    output scv_cell_hdr_t             watch_hdr,
    output scv_cell_hdr_t             watch_hdrs    [CARRIERS_8K],
    output logic                      next_seen
);

  logic watch_in_now;
  logic watch_inside;

  assign watch_in_now = in_fire && (in_hdr.tag == watch_tag);
  assign watch_out_now = out_fire && (out_hdr.tag == watch_tag);
  assign next_out_now = out_fire && (out_hdr.tag == next_tag);

  // A flush counts against the watched symbol from its first cell in to its last cell out
  assign watch_inside  = (watch_in != '0 || watch_in_now) && !(watch_closed && watch_out == watch_in);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbols_in     <= '0;
      watch_in       <= '0;
      watch_out      <= '0;
      watch_closed   <= 1'b0;
      watch_flushed  <= 1'b0;
      watch_recorded <= 1'b0;
      watch_hdr      <= '0;
      for (int i = 0; i < CARRIERS_8K; i++) watch_hdrs[i] <= '0;
      next_seen <= 1'b0;
    end else begin
      if (in_fire && in_hdr.first && !(&symbols_in)) begin
        symbols_in <= symbols_in + 1'b1;
      end

      if (watch_in_now) begin
        watch_in <= watch_in + 1'b1;
        if (in_hdr.last) begin
          watch_closed <= 1'b1;
        end
        if (32'(watch_in) < CARRIERS_8K) begin
          watch_hdrs[watch_in[POS_W-1:0]] <= in_hdr;
        end
        if (watch_in == watch_index) begin
          watch_hdr      <= in_hdr;
          watch_recorded <= 1'b1;
        end
      end

      if (watch_out_now) begin
        watch_out <= watch_out + 1'b1;
      end

      if (flush && watch_inside) begin
        watch_flushed <= 1'b1;
      end

      if (next_out_now) begin
        next_seen <= 1'b1;
      end
    end
  end

endmodule
