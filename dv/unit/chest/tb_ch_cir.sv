// Window placement when the paths span more than the guard
`timescale 1ns / 100ps
module tb_ch_cir;
  import scv_pkg::*;

  localparam int FFT_SIZE = 2048;
  localparam int GUARD = FFT_SIZE / 4;
  localparam int CIR_SIZE = 1024;
  localparam int GRID_VALUES = 16;
  localparam int READ_LATENCY = 2;

  // Two paths a whole grid period (N/3 samples) less one bin apart, so no
  // guard-length window holds both. Delays are in thirds of a sample.
  localparam int STRONG_DELAY_3 = -512;
  localparam int WEAK_DELAY_3 = 1534;
  localparam int STRONG_LEVEL = 30000;
  localparam int WEAK_LEVEL = 20000;

  // Path delays in thirds of a sample for this run
  int                                 strong_3;
  int                                 weak_3;

  logic                               clk;
  logic                               rst_n;
  longint unsigned                    cycle;
  logic                               capture_start;
  logic                               grid_valid;
  scv_chan_val_t                      grid_h;
  logic                               cir_start_valid;
  logic                               cir_start_ready;
  scv_cir_start_t                     cir_start;
  logic                               aux_req_valid;
  logic                               aux_req_ready;
  scv_aux_req_t                       aux_req;
  logic                               aux_rsp_valid;
  scv_aux_rsp_t                       aux_rsp;
  logic                               cir_done;
  scv_chest_result_t                  result;
  logic              [           1:0] auto_set;
  logic signed       [ WIN_OFS_W-1:0] centre;
  logic              [READ_LATENCY:1] read_pipe;
  logic              [ CARRIER_W-1:0] read_addr       [READ_LATENCY+1];

  scv_tb_harness #(
      .RESET_CYCLES    (4),
      .WATCHDOG_DEFAULT(200_000)
  ) u_harness (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  scv_ch_cir u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .spread_thr     ({SPREAD_W'(400), SPREAD_W'(100), SPREAD_W'(20)}),
      .abort          (1'b0),
      .capture_start  (capture_start),
      .capture_mode   (MODE_2K),
      .capture_guard  (GUARD_1_4),
      .capture_count  ($bits(u_dut.capture_count)'(GRID_VALUES)),
      .capture_offset ('0),
      .capture_index  (WINDOW_INDEX),
      .capture_edge   (edge_index),
      .grid_valid     (grid_valid),
      .grid_h         (grid_h),
      .cir_start_valid(cir_start_valid),
      .cir_start_ready(cir_start_ready),
      .cir_start      (cir_start),
      .aux_req_valid  (aux_req_valid),
      .aux_req_ready  (aux_req_ready),
      .aux_req        (aux_req),
      .aux_rsp_valid  (aux_rsp_valid),
      .aux_rsp        (aux_rsp),
      .cir_done       (cir_done),
      .cir_exponent   ('0),
      .result         (result),
      .auto_set       (auto_set),
      .centre         (centre)
  );

  // CIR bin of a delay: 2/3 sample per bin, modulo the transform size
  function automatic int bin_of(int delay_3);
    return ((delay_3 / 2) % CIR_SIZE + CIR_SIZE) % CIR_SIZE;
  endfunction

  // Aux port: writes are taken and dropped, reads return the two paths
  assign aux_req_ready = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe <= '0;
    end else begin
      read_pipe <= {read_pipe[READ_LATENCY-1:1], aux_req_valid && !aux_req.write};
    end
  end

  always_ff @(posedge clk) begin
    read_addr[1] <= aux_req.addr;
    for (int i = 2; i <= READ_LATENCY; i++) begin
      read_addr[i] <= read_addr[i-1];
    end
  end

  always_comb begin
    aux_rsp_valid = read_pipe[READ_LATENCY];
    aux_rsp       = '0;
    if (int'(read_addr[READ_LATENCY]) == bin_of(strong_3)) begin
      aux_rsp.data.re = FFT_W'(STRONG_LEVEL);
    end else if (int'(read_addr[READ_LATENCY]) == bin_of(weak_3)) begin
      aux_rsp.data.re = FFT_W'(WEAK_LEVEL);
    end
  end

  // The transform finishes +done_delay cycles after it is started. Runs with
  // an even and an odd delay start the profile scan on either cycle of the
  // free-running read pair.
  int unsigned done_delay;

  // The plateau edge is reported some periods after the window. With
  // +edge_shift the paths and the edge move together by that many samples, so
  // the target must move with them. Anchored on the window start instead, the
  // weak path would fold onto the strong one. The window index sits just below
  // the wrap of the sample index.
  localparam logic [RSI_W-1:0] WINDOW_INDEX = RSI_W'(32'hffff_f000);
  localparam int PERIOD = FFT_SIZE + GUARD;

  int               edge_shift;
  logic [RSI_W-1:0] edge_index;

  initial begin
    if (!$value$plusargs("edge_shift=%d", edge_shift)) edge_shift = 0;
    edge_index = WINDOW_INDEX + RSI_W'(5 * PERIOD + edge_shift);
    strong_3   = STRONG_DELAY_3 + 3 * edge_shift;
    weak_3     = WEAK_DELAY_3 + 3 * edge_shift;
  end

  initial begin
    if (!$value$plusargs("done_delay=%d", done_delay)) done_delay = 21;
    cir_start_ready = 1'b0;
    cir_done        = 1'b0;
    forever begin
      @(posedge clk);
      cir_done        <= 1'b0;
      cir_start_ready <= 1'b1;
      if (cir_start_valid && cir_start_ready) begin
        cir_start_ready <= 1'b0;
        repeat (done_delay) @(posedge clk);
        cir_done <= 1'b1;
      end
    end
  end

  initial begin
    automatic int errors = 0;
    automatic logic signed [WIN_OFS_W-1:0] target;
    automatic int start_3;
    capture_start = 1'b0;
    grid_valid    = 1'b0;
    grid_h        = '0;
    // Reset is high for a moment at time zero, so wait for its release later
    wait ($time > 0 && rst_n === 1'b1);
    @(posedge clk);

    capture_start <= 1'b1;
    @(posedge clk);
    capture_start <= 1'b0;
    for (int g = 0; g < GRID_VALUES; g++) begin
      grid_valid <= 1'b1;
      grid_h.re  <= CELL_W'(100 + g);
      @(posedge clk);
      grid_valid <= 1'b0;
      repeat (3) @(posedge clk);
    end

    // A missing result ends the run at the harness watchdog
    while (!result.valid) @(posedge clk);

    // The strongest guard-length window must hold the strong path and not the weak one
    target  = result.target;
    start_3 = 3 * int'(target);
    $display("tb_ch_cir: target %0d samples, spread %0d", target, result.spread);
    if (!(start_3 <= strong_3 + 3 && strong_3 - 3 < start_3 + 3 * GUARD)) begin
      $display("ERROR: window at %0d samples misses the strong path at %0d/3", target, strong_3);
      errors++;
    end
    // Both paths must be read at their own delays, not folded onto each other
    if (int'(result.spread) < (weak_3 - strong_3) / 3 - 1
        || int'(result.spread) > (weak_3 - strong_3) / 3 + 1) begin
      $display("ERROR: spread %0d samples, paths %0d/3 apart", result.spread, weak_3 - strong_3);
      errors++;
    end
    if (start_3 <= weak_3 && weak_3 < start_3 + 3 * GUARD) begin
      $display("ERROR: window at %0d samples holds the weak path at %0d/3", target, weak_3);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "tb_ch_cir: FAIL");
    end
    $display("tb_ch_cir: PASS");
    $finish;
  end

endmodule
