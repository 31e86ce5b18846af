// Random traffic through scv_ram_1r1w in flop and macro shapes, checked against an array
module tb_ram_1r1w;

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  scv_tb_harness #(
      .WATCHDOG_DEFAULT(100_000)
  ) harness (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  // Flops, one 128x64 macro, 3 x 2 tiles of 128x64, one 64x64, two 32x46 side by side
  localparam int SHAPES = 5;
  localparam int unsigned DEPTHS[SHAPES] = '{16, 96, 300, 40, 20};
  localparam int unsigned WIDTHS[SHAPES] = '{8, 33, 70, 30, 60};
  localparam int unsigned CYCLES = 20_000;

  int unsigned reads   [SHAPES];
  int unsigned errors  [SHAPES];
  logic        running;

  for (genvar s = 0; s < SHAPES; s++) begin : g_shape
    localparam int unsigned DEPTH = DEPTHS[s];
    localparam int unsigned WIDTH = WIDTHS[s];
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    logic              we;
    logic [ADDR_W-1:0] waddr;
    logic [ WIDTH-1:0] wdata;
    logic              re;
    logic [ADDR_W-1:0] raddr;
    logic [ WIDTH-1:0] rdata;
    logic [ WIDTH-1:0] model      [DEPTH];
    logic [ DEPTH-1:0] written;
    logic [ WIDTH-1:0] expected   [    2];
    logic [       1:0] pending;
    logic              next_we;
    logic              next_re;
    logic [ADDR_W-1:0] next_waddr;
    logic [ADDR_W-1:0] next_raddr;

    scv_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) dut (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );

    function automatic logic [WIDTH-1:0] random_word();
      return WIDTH'({$urandom(), $urandom(), $urandom()});
    endfunction

    initial begin
      written = '0;
      pending = '0;
      we      = 1'b0;
      re      = 1'b0;
      waddr   = '0;
      raddr   = '0;
      wdata   = '0;
    end

    // Read data is checked in the second cycle after re, against the array before the write
    always @(posedge clk) begin
      if (pending[1]) begin
        reads[s]++;
        if (rdata !== expected[1]) begin
          errors[s]++;
          if (errors[s] <= 5) begin
            $display("tb_ram_1r1w: %0d x %0d cycle %0d read %h expected %h", DEPTH, WIDTH, cycle,
                     rdata, expected[1]);
          end
        end
      end
      pending     <= {pending[0], re && written[raddr]};
      expected[1] <= expected[0];
      expected[0] <= model[raddr];
      if (we) begin
        model[waddr]   <= wdata;
        written[waddr] <= 1'b1;
      end

      // Next access, never a read of the address written in the same cycle
      next_we    = running && ($urandom_range(0, 2) != 0);
      next_waddr = ADDR_W'($urandom_range(0, DEPTH - 1));
      next_raddr = ADDR_W'($urandom_range(0, DEPTH - 1));
      next_re    = running && ($urandom_range(0, 3) != 0) && !(next_we && next_waddr == next_raddr);
      we    <= next_we;
      waddr <= next_waddr;
      wdata <= random_word();
      raddr <= next_raddr;
      re    <= next_re;
    end
  end

  initial begin
    running = 1'b0;
    reads   = '{default: 0};
    errors  = '{default: 0};
    @(posedge rst_n);
    @(posedge clk);
    running <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    running <= 1'b0;
    repeat (4) @(posedge clk);
    for (int s = 0; s < SHAPES; s++) begin
      $display("tb_ram_1r1w: %0d x %0d, %0d reads, %0d errors", DEPTHS[s], WIDTHS[s], reads[s],
               errors[s]);
      if (errors[s] != 0 || reads[s] < CYCLES / 4) begin
        $fatal(1, "tb_ram_1r1w: FAIL");
      end
    end
    $display("tb_ram_1r1w: PASS");
    $finish;
  end

endmodule
