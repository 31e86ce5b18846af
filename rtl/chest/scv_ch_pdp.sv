// Power-delay profile of the CIR. Each new power sample is averaged into its
// bin by a read-modify-write. A scan walks the circular profile from a base
// bin and streams every value out, and it can also find the threshold
// crossings and the strongest window of one guard length that begins at a
// counted path, reading two bins per step (the one entering the window and
// the one leaving it). Two bins share a RAM word, so the profile fills one
// macro width.
module scv_ch_pdp
  import scv_pkg::*;
#(
    parameter  int unsigned PDP_DEPTH = MAX_FFT_SIZE / 2,
    parameter  int unsigned PDP_W     = 16,
    localparam int unsigned PDP_AW    = $clog2(PDP_DEPTH),
    localparam int unsigned BIN_W     = $clog2(PDP_DEPTH) + 1,
    localparam int unsigned SUM_W     = PDP_W + PDP_AW
) (
    input logic clk,
    input logic rst_n,

    // Averaging
    input  logic              fresh,
    input  logic              power_valid,
    input  logic [ PDP_W-1:0] power,
    input  logic [PDP_AW-1:0] power_index,
    output logic              write_done,
    output logic [ PDP_W-1:0] write_value,

    // Scan
    input  logic             scan_clear,
    input  logic             scan_read,
    input  logic             scan_lag_read,
    input  logic [BIN_W-1:0] scan_base,
    input  logic [BIN_W-1:0] scan_mask,
    input  logic [BIN_W-1:0] scan_index,
    input  logic [BIN_W-1:0] window_bins,
    input  logic [PDP_W-1:0] threshold,
    output logic             scan_idle,
    output logic             value_valid,
    output logic [PDP_W-1:0] value,
    output logic [BIN_W-1:0] value_index,
    output logic             found,
    output logic [BIN_W-1:0] first_bin,
    output logic [BIN_W-1:0] last_bin,
    output logic [BIN_W-1:0] best_end
);

  // Commands reach the RAM one cycle after they are decided, and read data
  // two cycles after that
  localparam int unsigned READ_LAT = 3;

  logic [ 2*PDP_W-1:0] word;
  logic [   PDP_W-1:0] rdata;
  logic [READ_LAT-2:0] half_pipe;
  logic [ 2*PDP_W-1:0] write_word;
  logic                ram_en_q;
  logic                ram_we_q;
  logic [  PDP_AW-1:0] ram_addr_q;

  // Read-modify-write
  logic [  READ_LAT:0] rmw_pipe;
  logic [   PDP_W-1:0] rmw_power  [  READ_LAT];
  logic [  PDP_AW-1:0] rmw_addr   [READ_LAT+1];
  logic                write_now;

  assign write_now = rmw_pipe[READ_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_pipe <= '0;
    end else begin
      rmw_pipe <= {rmw_pipe[READ_LAT-1:0], power_valid};
    end
  end

  // Half of the word that each read asked for
  always_ff @(posedge clk) begin
    half_pipe <= {half_pipe[READ_LAT-3:0], ram_addr_q[0]};
  end

  assign rdata = half_pipe[READ_LAT-2] ? word[2*PDP_W-1:PDP_W] : word[PDP_W-1:0];

  always_ff @(posedge clk) begin
    rmw_power[0] <= power;
    rmw_addr[0]  <= power_index;
    for (int i = 1; i < READ_LAT; i++) begin
      rmw_power[i] <= rmw_power[i-1];
    end
    for (int i = 1; i <= READ_LAT; i++) begin
      rmw_addr[i] <= rmw_addr[i-1];
    end
    if (rmw_pipe[READ_LAT-1]) begin
      write_word <= word;
      if (fresh) begin
        write_value <= rmw_power[READ_LAT-1];
      end else begin
        // Weight 1/2, so a path that fades out drops under 1/32 of the
        // strongest within five symbols and the set can narrow during a fade
        write_value <= (rdata >> 1) + (rmw_power[READ_LAT-1] >> 1);
      end
    end
  end

  logic [2*PDP_W-1:0] merged_word;

  always_comb begin
    merged_word = write_word;
    if (rmw_addr[READ_LAT][0]) begin
      merged_word[2*PDP_W-1:PDP_W] = write_value;
    end else begin
      merged_word[PDP_W-1:0] = write_value;
    end
  end

  assign write_done = write_now;

  // RAM commands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_en_q <= 1'b0;
      ram_we_q <= 1'b0;
    end else begin
      ram_en_q <= power_valid || write_now || scan_read || scan_lag_read;
      ram_we_q <= write_now;
    end
  end

  always_ff @(posedge clk) begin
    if (write_now) begin
      ram_addr_q <= rmw_addr[READ_LAT];
    end else if (power_valid) begin
      ram_addr_q <= power_index;
    end else if (scan_read) begin
      ram_addr_q <= PDP_AW'((scan_base + scan_index) & scan_mask);
    end else begin
      // The leaving read comes with the index already stepped
      ram_addr_q <= PDP_AW'((scan_base + scan_index - window_bins - 1'b1) & scan_mask);
    end
  end

  // The merged word is registered here so the macro sees write data from a flop
  logic [2*PDP_W-1:0] ram_wdata_q;

  always_ff @(posedge clk) begin
    ram_wdata_q <= merged_word;
  end

  scv_ram_sp #(
      .DEPTH(PDP_DEPTH / 2),
      .WIDTH(2 * PDP_W)
  ) u_pdp (
      .clk  (clk),
      .en   (ram_en_q),
      .we   (ram_we_q),
      .addr (ram_addr_q[PDP_AW-1:1]),
      .wdata(ram_wdata_q),
      .rdata(word)
  );

  // Scan: threshold crossings and the strongest guard-length window
  logic [READ_LAT-1:0] scan_pipe;
  logic [READ_LAT-1:0] lag_pipe;
  logic [   BIN_W-1:0] scan_at          [READ_LAT];
  logic [   PDP_W-1:0] scan_value;
  logic                scan_value_valid;
  logic [   BIN_W-1:0] scan_value_index;
  logic [   SUM_W-1:0] window_sum;
  logic                window_updated;
  logic [   BIN_W-1:0] window_index;
  logic [   SUM_W-1:0] best_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_pipe <= '0;
      lag_pipe  <= '0;
    end else begin
      scan_pipe <= {scan_pipe[READ_LAT-2:0], scan_read};
      lag_pipe  <= {lag_pipe[READ_LAT-2:0], scan_lag_read};
    end
  end

  always_ff @(posedge clk) begin
    scan_at[0] <= scan_index;
    for (int i = 1; i < READ_LAT; i++) begin
      scan_at[i] <= scan_at[i-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_value       <= '0;
      scan_value_valid <= 1'b0;
      scan_value_index <= '0;
      window_sum       <= '0;
      window_updated   <= 1'b0;
      window_index     <= '0;
      best_sum         <= '0;
      best_end         <= '0;
      first_bin        <= '0;
      last_bin         <= '0;
      found            <= 1'b0;
    end else if (scan_clear) begin
      scan_value_valid <= 1'b0;
      window_updated   <= 1'b0;
      window_sum       <= '0;
      best_sum         <= '0;
      best_end         <= '0;
      found            <= 1'b0;
    end else begin
      scan_value_valid <= 1'b0;
      window_updated   <= 1'b0;
      if (scan_pipe[READ_LAT-1]) begin
        scan_value       <= rdata;
        scan_value_index <= scan_at[READ_LAT-1];
        scan_value_valid <= 1'b1;
        if (rdata >= threshold) begin
          if (!found) begin
            first_bin <= scan_at[READ_LAT-1];
          end
          found    <= 1'b1;
          last_bin <= scan_at[READ_LAT-1];
        end
      end
      // The bin leaving the window arrives one cycle after the one entering it
      if (scan_value_valid) begin
        window_sum <= window_sum + SUM_W'(scan_value) - (lag_pipe[READ_LAT-1] ? SUM_W'(rdata) : '0);
        window_updated <= 1'b1;
        window_index <= scan_value_index;
      end
      // A window counts only when it begins at a counted path. Its first bin
      // is the one leaving on the next step, so we judge the held sum then
      if (lag_pipe[READ_LAT-1] && (rdata >= threshold) && (window_sum > best_sum)) begin
        best_sum <= window_sum;
        best_end <= window_index;
      end
    end
  end

  assign value_valid = scan_value_valid;
  assign value = scan_value;
  assign value_index = scan_value_index;

  assign scan_idle = (scan_pipe == '0) && (lag_pipe == '0) && !scan_value_valid && !window_updated;

`ifndef SYNTHESIS
  a_pdp_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    write_now |-> !(power_valid || scan_read || scan_lag_read));

  a_scan_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(scan_read && scan_lag_read));
`endif

endmodule
