// Crossing FIFO: traffic at the real clock ratio and resets of either side
`timescale 1ps / 1ps

module tb_afifo;

  localparam int unsigned DEPTH = 16;
  localparam int unsigned WR_HALF = 27345;
  localparam int unsigned RD_HALF = 1189;
  localparam int unsigned RD_PER_WR = 2 * WR_HALF / (2 * RD_HALF);
  localparam longint unsigned WATCHDOG_CYCLES = 4_000_000;

  typedef logic [31:0] word_t;

  logic wr_clk;
  logic rd_clk;
  logic wr_rst_raw_n;
  logic rd_rst_raw_n;
  logic wr_rst_n;
  logic rd_rst_n;
  logic wr_valid;
  logic wr_ready;
  word_t wr_data;
  logic rd_valid;
  logic rd_ready;
  word_t rd_data;
  logic rd_restart;
  logic rd_peer_reset;

  longint unsigned wr_cycles;
  longint unsigned rd_cycles;

  // Both clocks with their raw resets and watchdogs
  scv_tb_harness #(
      .HALF_PERIOD     (WR_HALF),
      .RESET_CYCLES    (3),
      .WATCHDOG_DEFAULT(WATCHDOG_CYCLES / RD_PER_WR)
  ) u_wr (
      .clk  (wr_clk),
      .rst_n(wr_rst_raw_n),
      .cycle(wr_cycles)
  );

  scv_tb_harness #(
      .HALF_PERIOD     (RD_HALF),
      .RESET_CYCLES    (3 * RD_PER_WR),
      .WATCHDOG_DEFAULT(WATCHDOG_CYCLES)
  ) u_rd (
      .clk  (rd_clk),
      .rst_n(rd_rst_raw_n),
      .cycle(rd_cycles)
  );

  scv_rst_sync u_wr_rst_sync (
      .clk      (wr_clk),
      .rst_in_n (wr_rst_raw_n),
      .rst_out_n(wr_rst_n)
  );

  scv_rst_sync u_rd_rst_sync (
      .clk      (rd_clk),
      .rst_in_n (rd_rst_raw_n),
      .rst_out_n(rd_rst_n)
  );

  scv_afifo #(
      .word_t(word_t),
      .DEPTH (DEPTH)
  ) u_dut (
      .wr_clk       (wr_clk),
      .wr_rst_n     (wr_rst_n),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_data      (wr_data),
      .rd_clk       (rd_clk),
      .rd_rst_n     (rd_rst_n),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_data      (rd_data),
      .rd_restart   (rd_restart),
      .rd_peer_reset(rd_peer_reset)
  );

  // Expected words in acceptance order, with the restart count at acceptance
  class scoreboard;
    word_t expected [$];
    int    restarts;
    int    accepted;
    int    popped;
    int    flushed;
    int    errors;

    function new();
      restarts = 0;
      accepted = 0;
      popped   = 0;
      flushed  = 0;
      errors   = 0;
    endfunction

    function void push(word_t word);
      expected.push_back(word);
      accepted++;
    endfunction

    // Every word accepted restarts_before the restart was flushed with the FIFO
    function void restart();
      flushed += expected.size();
      expected.delete();
      restarts++;
    endfunction

    function void pop(word_t word);
      popped++;
      if (expected.size() == 0) begin
        $display("ERROR: popped %08x with nothing outstanding (stale word)", word);
        errors++;
      end else begin
        word_t head = expected.pop_front();
        if (head != word) begin
          $display("ERROR: popped %08x, expected %08x", word, head);
          errors++;
        end
      end
    endfunction
  endclass

  // Writes a new word every ADC clock, like the capture stage
  class writer;
    word_t sequence_number;
    bit    enabled;
    int    offered;
    int    refused;

    function new();
      sequence_number = 32'h1000_0000;
      enabled = 1'b1;
      offered = 0;
      refused = 0;
    endfunction
  endclass

  // Pops with a programmable probability, or not at all while stalled. The
  // draw comes from its own xorshift generator, so a seed fixes the run.
  class reader;
    int          ready_percent;
    bit          stalled;
    logic [31:0] state;

    function new(int seed_value);
      ready_percent = 60;
      stalled = 1'b0;
      state = 32'(seed_value) ^ 32'h9E37_79B9;
    endfunction

    function bit next_ready();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      if (stalled) begin
        return 1'b0;
      end
      return (state % 100) < 32'(ready_percent);
    endfunction
  endclass

  scoreboard board;
  writer     write_driver;
  reader     read_driver;
  int        failures;
  logic      rd_rst_n_q;

  // Write side driver and monitor
  always @(posedge wr_clk) begin
    if (wr_valid && wr_ready) begin
      board.push(wr_data);
    end else if (wr_valid) begin
      write_driver.refused++;
    end
    wr_valid <= write_driver.enabled;
    wr_data  <= write_driver.sequence_number;
    if (write_driver.enabled) begin
      write_driver.sequence_number = write_driver.sequence_number + 1;
      write_driver.offered++;
    end
  end

  // Read side driver and monitor
  always @(posedge rd_clk) begin
    rd_rst_n_q <= rd_rst_n;
    if (rd_restart) begin
      board.restart();
    end
    if (rd_valid && rd_ready) begin
      board.pop(rd_data);
    end
    if (rd_rst_n && !rd_rst_n_q && rd_valid) begin
      $display("ERROR: data offered in the first cycle after the read reset");
      board.errors++;
    end
    rd_ready <= read_driver.next_ready();
  end

  task automatic wait_wr(int cycles);
    repeat (cycles) @(posedge wr_clk);
  endtask

  task automatic check(bit condition, string what);
    if (!condition) begin
      $display("ERROR: %s", what);
      failures++;
    end else begin
      $display("  ok: %s", what);
    end
  endtask

  // Fill the FIFO to about `level` words by stalling the reader
  task automatic fill_to(int level);
    read_driver.stalled = 1'b1;
    wait_wr(level + 2);
  endtask

  // Waits for the restart and reports how long after the reset release it came
  task automatic wait_restart(int expected_restarts, string what);
    time released = $time;
    int  waited = 0;
    while (board.restarts < expected_restarts && waited < 4000) begin
      @(posedge rd_clk);
      if (board.restarts == expected_restarts) begin
        $display("  %s: restart %0d ns after the reset was released", what,
                 ($time - released) / 1000);
      end
      waited++;
    end
    check(board.restarts == expected_restarts, {what, ": one restart"});
  endtask

  // Words held by the FIFO when a reset asserts
  task automatic check_fill(int level, string what);
    int held = board.expected.size();
    check(held >= (level < DEPTH ? level : DEPTH), $sformatf(
          "%s: %0d words held at reset", what, held));
  endtask

  // Drain after traffic and check that everything accepted came out
  task automatic drain(string what);
    read_driver.stalled = 1'b0;
    read_driver.ready_percent = 60;
    wait_wr(200);
    write_driver.enabled = 1'b0;
    wait_wr(10);
    check(board.expected.size() == 0, {what, ": all accepted words read"});
    write_driver.enabled = 1'b1;
  endtask

  task automatic reset_write_side(int level, int hold_cycles);
    int restarts_before = board.restarts;
    fill_to(level);
    check_fill(level, $sformatf("ADC reset alone at fill %0d", level));
    u_wr.apply_reset(hold_cycles);
    read_driver.stalled = 1'b0;
    read_driver.ready_percent = 100;
    wait_restart(restarts_before + 1, $sformatf("ADC reset alone at fill %0d", level));
    drain($sformatf("ADC reset alone at fill %0d", level));
  endtask

  task automatic reset_read_side(int level, int hold_cycles);
    int restarts_before = board.restarts;
    fill_to(level);
    check_fill(level, $sformatf("processing reset alone at fill %0d", level));
    u_rd.apply_reset(hold_cycles + 1);
    read_driver.stalled = 1'b0;
    read_driver.ready_percent = 100;
    wait_restart(restarts_before + 1, $sformatf("processing reset alone at fill %0d", level));
    drain($sformatf("processing reset alone at fill %0d", level));
  endtask

  initial begin
    automatic int seed;
    automatic int levels[4] = '{0, 5, 10, 16};
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    board        = new();
    write_driver = new();
    read_driver  = new(seed);
    failures     = 0;
    wr_valid     = 1'b0;
    rd_ready     = 1'b0;

    // Power-up with both resets from the harnesses
    wait_wr(1);
    wait (wr_rst_raw_n === 1'b1 && rd_rst_raw_n === 1'b1);
    wait_restart(1, "power-up");

    // Steady traffic at the real clock ratio
    begin
      automatic int refused_before;
      wait_wr(4);
      refused_before = write_driver.refused;
      read_driver.ready_percent = 30;
      wait_wr(2000);
      check(write_driver.refused == refused_before, "steady traffic: no word refused");
      drain("steady traffic");
      check(board.accepted > 2000, "steady traffic: words accepted");
    end

    // Each reset alone in mid-traffic at several fill levels
    foreach (levels[i]) begin
      reset_write_side(levels[i], 1 + (i % 3));
      reset_read_side(levels[i], 1 + 40 * i);
    end

    // ADC domain held in reset
    begin
      automatic int restarts_before = board.restarts;
      fork
        u_wr.apply_reset(301);
        begin
          wait_wr(300);
          check(rd_peer_reset == 1'b1, "ADC held in reset: reported");
          check(board.restarts == restarts_before, "ADC held in reset: no restart while held");
          check(rd_valid == 1'b0, "ADC held in reset: nothing to read");
        end
      join
      wait_restart(restarts_before + 1, "ADC held in reset");
      wait_wr(4);
      check(rd_peer_reset == 1'b0, "ADC reset released: reported");
      drain("ADC held in reset");
    end

    // Both resets together, and a processing reset during the restart
    begin
      automatic int restarts_before = board.restarts;
      fill_to(7);
      fork
        u_wr.apply_reset(2);
        u_rd.apply_reset(2 * RD_PER_WR);
      join
      read_driver.stalled = 1'b0;
      wait_restart(restarts_before + 1, "both resets together");
      drain("both resets together");

      restarts_before = board.restarts;
      u_wr.apply_reset(1);
      repeat (30) @(posedge rd_clk);
      u_rd.apply_reset(3);
      wait_restart(restarts_before + 1, "processing reset during a restart");
      drain("processing reset during a restart");
    end

    $display("tb_afifo: accepted %0d, popped %0d, flushed %0d, restarts %0d, refused %0d",
             board.accepted, board.popped, board.flushed, board.restarts, write_driver.refused);
    if (failures != 0 || board.errors != 0) begin
      $display("tb_afifo: FAIL (%0d check failures, %0d data errors)", failures, board.errors);
      $fatal(1, "tb_afifo failed");
    end
    $display("tb_afifo: PASS");
    $finish;
  end

endmodule
