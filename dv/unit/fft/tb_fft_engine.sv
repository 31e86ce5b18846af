// numpy.fft comparison of the engine core for every size and direction
interface fft_engine_if (
    input logic clk
);
  import scv_pkg::*;
  import scv_fft_pkg::*;

  logic                       rst_n;
  logic                       start;
  logic          [LOG2_W-1:0] log2_size;
  logic                       inverse;
  logic                       busy;
  logic                       done;
  logic          [ EXP_W-1:0] exponent;
  logic                       host_write;
  logic                       host_read;
  fft_addr_t                  host_addr;
  scv_fft_word_t              host_wdata;
  logic                       host_rvalid;
  scv_fft_word_t              host_rdata;
endinterface

package tb_fft_engine_pkg;
  import scv_pkg::*;
  import scv_fft_pkg::*;

  localparam real SQNR_MIN_DB = 60.0;
  localparam string KIND_NAMES[4] = '{"random", "full", "tone", "impulse"};

  class fft_case;
    int unsigned log2_size;
    bit          inverse;
    int unsigned kind;
    int          in_re     [];
    int          in_im     [];
    real         exp_re    [];
    real         exp_im    [];

    function int unsigned size();
      return 1 << log2_size;
    endfunction

    function bit read(int fd);
      int count;
      count = $fscanf(fd, "%d %d %d\n", log2_size, inverse, kind);
      if (count != 3) return 0;
      in_re  = new[size()];
      in_im  = new[size()];
      exp_re = new[size()];
      exp_im = new[size()];
      for (int n = 0; n < size(); n++) begin
        count = $fscanf(fd, "%d %d\n", in_re[n], in_im[n]);
        if (count != 2) return 0;
      end
      for (int n = 0; n < size(); n++) begin
        count = $fscanf(fd, "%f %f\n", exp_re[n], exp_im[n]);
        if (count != 2) return 0;
      end
      return 1;
    endfunction
  endclass

  class engine_driver;
    virtual fft_engine_if vif;

    function new(virtual fft_engine_if vif);
      this.vif = vif;
    endfunction

    task automatic idle();
      vif.start      <= 1'b0;
      vif.host_write <= 1'b0;
      vif.host_read  <= 1'b0;
    endtask

    task automatic load(fft_case item);
      for (int n = 0; n < item.size(); n++) begin
        @(posedge vif.clk);
        vif.host_write    <= 1'b1;
        vif.host_addr     <= fft_addr_t'(n);
        vif.host_wdata.re <= FFT_W'(item.in_re[n]);
        vif.host_wdata.im <= FFT_W'(item.in_im[n]);
      end
      @(posedge vif.clk);
      vif.host_write <= 1'b0;
    endtask

    task automatic run(fft_case item, output int unsigned cycles, output int unsigned exponent);
      @(posedge vif.clk);
      vif.start     <= 1'b1;
      vif.log2_size <= LOG2_W'(item.log2_size);
      vif.inverse   <= item.inverse;
      @(posedge vif.clk);
      vif.start <= 1'b0;
      cycles = 1;
      while (!vif.done) begin
        @(posedge vif.clk);
        cycles++;
      end
      exponent = vif.exponent;
    endtask

    // Read bins in natural order; the engine leaves them digit-reversed
    task automatic unload(fft_case item, ref int out_re[], ref int out_im[]);
      int received;
      out_re   = new[item.size()];
      out_im   = new[item.size()];
      received = 0;
      for (int k = 0; k < item.size() + 4; k++) begin
        @(posedge vif.clk);
        if (k < item.size()) begin
          vif.host_read <= 1'b1;
          vif.host_addr <= digit_reverse(fft_addr_t'(k), LOG2_W'(item.log2_size));
        end else begin
          vif.host_read <= 1'b0;
        end
        if (vif.host_rvalid) begin
          out_re[received] = int'(vif.host_rdata.re);
          out_im[received] = int'(vif.host_rdata.im);
          received++;
        end
      end
      if (received != item.size())
        $fatal(1, "unload: %0d words back, expected %0d", received, item.size());
    endtask
  endclass

  class sqnr_checker;
    int failures;

    function real measure(fft_case item, int out_re[], int out_im[], int unsigned exponent);
      real scale;
      real signal;
      real noise;
      scale  = 2.0 ** exponent;
      signal = 0.0;
      noise  = 0.0;
      for (int n = 0; n < item.size(); n++) begin
        real err_re;
        real err_im;
        err_re = out_re[n] * scale - item.exp_re[n];
        err_im = out_im[n] * scale - item.exp_im[n];
        signal += item.exp_re[n] ** 2 + item.exp_im[n] ** 2;
        noise += err_re ** 2 + err_im ** 2;
      end
      if (noise == 0.0) return 200.0;
      return 10.0 * $log10(signal / noise);
    endfunction

    function void check(fft_case item, real sqnr, int unsigned cycles, int unsigned exponent);
      string verdict;
      verdict = (sqnr >= SQNR_MIN_DB) ? "pass" : "FAIL";
      if (sqnr < SQNR_MIN_DB) failures++;
      $display("engine N=%5d %s %-8s exponent %2d cycles %6d SQNR %6.1f dB %s", item.size(),
               item.inverse ? "inverse" : "forward", KIND_NAMES[item.kind], exponent, cycles, sqnr,
               verdict);
    endfunction
  endclass

  class engine_test;
    engine_driver driver;
    sqnr_checker  scoreboard;
    string        path;
    int           max_cycles[int unsigned];

    function new(virtual fft_engine_if vif, string path);
      driver = new(vif);
      scoreboard = new();
      this.path = path;
    endfunction

    task automatic run();
      int fd;
      int total;
      int count;
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      count = $fscanf(fd, "%d\n", total);
      if (count != 1) $fatal(1, "bad header in %s", path);
      for (int c = 0; c < total; c++) begin
        fft_case     item;
        int          out_re   [];
        int          out_im   [];
        int unsigned cycles;
        int unsigned exponent;
        real         sqnr;
        item = new();
        if (!item.read(fd)) $fatal(1, "short case %0d in %s", c, path);
        driver.load(item);
        driver.run(item, cycles, exponent);
        driver.unload(item, out_re, out_im);
        sqnr = scoreboard.measure(item, out_re, out_im, exponent);
        scoreboard.check(item, sqnr, cycles, exponent);
        if (!max_cycles.exists(item.log2_size) || cycles > max_cycles[item.log2_size]) begin
          max_cycles[item.log2_size] = cycles;
        end
      end
      $fclose(fd);
    endtask
  endclass
endpackage

module tb_fft_engine;
  import scv_pkg::*;
  import tb_fft_engine_pkg::*;

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  scv_tb_harness #(
      .HALF_PERIOD     (1),
      .RESET_CYCLES    (5),
      .WATCHDOG_DEFAULT(4_000_000)
  ) u_harness (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  fft_engine_if vif (.clk(clk));

  assign vif.rst_n = rst_n;

  fft_engine_harness u_dut (
      .clk        (clk),
      .rst_n      (vif.rst_n),
      .start      (vif.start),
      .log2_size  (vif.log2_size),
      .inverse    (vif.inverse),
      .busy       (vif.busy),
      .done       (vif.done),
      .exponent   (vif.exponent),
      .host_write (vif.host_write),
      .host_read  (vif.host_read),
      .host_addr  (vif.host_addr),
      .host_wdata (vif.host_wdata),
      .host_rvalid(vif.host_rvalid),
      .host_rdata (vif.host_rdata)
  );

  initial begin
    engine_test  test;
    string       path;
    // Expected 8K cycle count: 7 passes of 4096 cycles plus pipeline flushes
    int unsigned limit[int unsigned] = '{13: 29_000, 12: 12_500};

    if (!$value$plusargs("cases=%s", path)) $fatal(1, "missing +cases=FILE");
    test = new(vif, path);
    test.driver.idle();
    wait (rst_n === 1'b1);
    repeat (2) @(posedge clk);
    test.run();

    foreach (test.max_cycles[log2_size]) begin
      $display("engine cycles N=%5d: %0d", 1 << log2_size, test.max_cycles[log2_size]);
      if (limit.exists(log2_size) && test.max_cycles[log2_size] > limit[log2_size]) begin
        $display("FAIL: N=%0d takes %0d cycles, budget %0d", 1 << log2_size,
                 test.max_cycles[log2_size], limit[log2_size]);
        test.scoreboard.failures++;
      end
    end
    if (test.scoreboard.failures != 0)
      $fatal(1, "tb_fft_engine: %0d failures", test.scoreboard.failures);
    $display("tb_fft_engine: PASS");
    $finish;
  end

endmodule
