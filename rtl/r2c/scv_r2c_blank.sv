// Blank flag and mixing phase of each sample, delayed to the r2c output.
//
// The filters are linear phase, so output m of the channel filter is centred on
// mixer sample m - DELAY. We keep the flag and phase of every mixer sample in a
// small line and hand out entry m - DELAY with output m, the first DELAY outputs
// taking a clear flag because their centre lies before the enable.
module scv_r2c_blank
  import scv_pkg::*;
#(
    parameter int unsigned DELAY = 110,
    parameter int unsigned DEPTH = 128
) (
    input  logic                      clk,
    // The reset also disables the concurrent assertions, which Verilator sees
    // as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                      enable,
    input  logic                      in_valid,
    input  logic                      in_blank,
    input  logic signed [PHASE_W-1:0] in_phase,
    input  logic                      out_taken,
    output logic                      out_blank,
    output logic signed [PHASE_W-1:0] out_phase
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned WORD_W = 1 + PHASE_W;
  localparam int unsigned LEAD_W = $clog2(DELAY + 1);

  // Write side
  logic [ADDR_W-1:0] write_ptr;
  logic              line_we;
  logic [ADDR_W-1:0] line_waddr;
  logic [WORD_W-1:0] line_wdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      line_we   <= 1'b0;
    end else if (!enable) begin
      write_ptr <= '0;
      line_we   <= 1'b0;
    end else begin
      line_we <= in_valid;
      if (in_valid) begin
        write_ptr <= write_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    line_waddr <= write_ptr;
    line_wdata <= {in_blank, in_phase};
  end

  // Read side: fetch the next output's entry as soon as an output is taken
  logic [LEAD_W-1:0] lead;
  logic [ADDR_W-1:0] read_ptr;
  logic              fetch;
  logic              line_re;
  logic [ADDR_W-1:0] line_raddr;
  logic [       1:0] read_wait;
  logic [WORD_W-1:0] line_rdata;

  assign fetch = out_taken && (lead <= LEAD_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead      <= LEAD_W'(DELAY);
      read_ptr  <= '0;
      line_re   <= 1'b0;
      read_wait <= '0;
    end else if (!enable) begin
      lead      <= LEAD_W'(DELAY);
      read_ptr  <= '0;
      line_re   <= 1'b0;
      read_wait <= '0;
    end else begin
      line_re   <= fetch;
      read_wait <= {read_wait[0], line_re};
      if (out_taken && lead != '0) begin
        lead <= lead - 1'b1;
      end
      if (fetch) begin
        read_ptr <= read_ptr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    line_raddr <= read_ptr;
  end

  scv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_line (
      .clk  (clk),
      .we   (line_we),
      .waddr(line_waddr),
      .wdata(line_wdata),
      .re   (line_re),
      .raddr(line_raddr),
      .rdata(line_rdata)
  );

  // Entry of the next output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_blank <= 1'b0;
      out_phase <= '0;
    end else if (!enable) begin
      out_blank <= 1'b0;
      out_phase <= '0;
    end else if (read_wait[1]) begin
      {out_blank, out_phase} <= line_rdata;
    end
  end

`ifndef SYNTHESIS
  // Entries waiting between the write and the read pointer
  logic [ADDR_W-1:0] held;

  assign held = write_ptr - read_ptr;

  // Outputs are far apart and the entry is written long before it is read
  a_fetch_done :
  assert property (@(posedge clk) disable iff (!rst_n) out_taken |-> (read_wait == '0) && !line_re)
  else $error("scv_r2c_blank: output taken before its entry arrived");

  a_entry_written :
  assert property (@(posedge clk) disable iff (!rst_n) fetch |-> (held != '0))
  else $error("scv_r2c_blank: entry read before the mixer wrote it");

  a_line_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> (32'(held) < DEPTH - 2))
  else $error("scv_r2c_blank: line overrun");
`endif

endmodule
