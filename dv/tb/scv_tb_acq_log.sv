// Postsync results inside scv_demod, logged with +acq_log

module scv_tb_acq_log
  import scv_pkg::*;
(
  input logic                 clk,
  input scv_postsync_result_t postsync_result
);
  longint cycle;
  int     result_fd;
  string  dir;

  // Same cycle count as the testbench interfaces, so the logs line up
  initial begin
    cycle     = 0;
    result_fd = 0;
    if ($test$plusargs("acq_log") && $value$plusargs("case_dir=%s", dir)) begin
      result_fd = $fopen({dir, "/postsync_results.txt"}, "w");
      if (result_fd == 0) $error("cannot write %s/postsync_results.txt", dir);
    end
  end

  // Every field goes through a variable of its own width, because Verilator
  // prints a member of this struct port with the bits of its neighbour above it
  function automatic string result_line(scv_postsync_result_t result);
    logic [15:0] count  = result.count;
    shortint     slope  = result.slope;
    shortint     cpe    = result.cpe_combined;
    logic [23:0] metric = result.cp_metric;
    return $sformatf("%0d %0d %0d %0d %0d %0d", count, result.slope_valid, slope, cpe, result.jumped, metric);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (result_fd != 0 && postsync_result.valid === 1'b1) begin
      $fdisplay(result_fd, "%0d %s", cycle, result_line(postsync_result));
      $fflush(result_fd);
    end
  end
endmodule

bind scv_demod scv_tb_acq_log u_tb_acq_log (
  .clk            (clk),
  .postsync_result(postsync_result)
);
