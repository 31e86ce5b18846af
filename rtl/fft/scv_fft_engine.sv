// In-place decimation-in-frequency FFT of 2^log2_size points on four
// single-port banks. Radix-4 passes run from the widest span down, with one
// radix-2 pass last for odd powers of two, and a butterfly issues every two
// cycles because its four reads and its four writes each take one cycle of all
// banks. Each pass is scaled by the headroom of the data the previous pass
// wrote, the shifts add up to the block exponent, and the results are left in
// digit-reversed order.
module scv_fft_engine
  import scv_pkg::*;
  import scv_fft_pkg::*;
  import scv_fft_twiddle_pkg::*;
(
    input logic clk,
    // The reset also disables the concurrent assertions, which Verilator sees
    // as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */

    // Job
    input  logic              start,
    input  logic [LOG2_W-1:0] log2_size,
    input  logic              inverse,
    input  logic [ MAG_W-1:0] in_magnitude,
    output logic              busy,
    output logic              done,
    output logic [ EXP_W-1:0] exponent,

    // Banks, read latency two cycles
    output logic          [NUM_BANKS-1:0] mem_en,
    output logic          [NUM_BANKS-1:0] mem_we,
    output bank_addr_t    [NUM_BANKS-1:0] mem_addr,
    output scv_fft_word_t [NUM_BANKS-1:0] mem_wdata,
    input  scv_fft_word_t [NUM_BANKS-1:0] mem_rdata
);

  // Pipeline stages counted from the issue of a butterfly
  localparam int unsigned READ_STAGE = 3;
  localparam int unsigned DATA_STAGE = 5;
  localparam int unsigned BFLY_STAGE = 6;
  localparam int unsigned BFLY_LATENCY = 9;
  localparam int unsigned RESULT_STAGE = BFLY_STAGE + BFLY_LATENCY;
  localparam int unsigned WRITE_STAGE = RESULT_STAGE + 1;
  localparam int unsigned ANGLE_W = TWIDDLE_ANGLE_LOG2;
  localparam int unsigned BFLY_IDX_W = ADDR_W - 2;
  localparam int unsigned SPAN_W = $clog2(ADDR_W);
  localparam int unsigned PASS_W = 3;
  localparam int unsigned RADIX4_GROWTH = 3;

  typedef enum logic [2:0] {
    ENG_IDLE,
    ENG_SETUP,
    ENG_RUN,
    ENG_FLUSH,
    ENG_DONE
  } engine_state_e;

  engine_state_e                  state_q;

  // Job and pass registers
  logic          [    LOG2_W-1:0] size_q;
  logic                           inverse_q;
  logic          [    PASS_W-1:0] pass_q;
  logic          [    PASS_W-1:0] last_pass;
  logic                           radix2_q;
  logic          [    SPAN_W-1:0] span_log2_q;
  logic          [BFLY_IDX_W-1:0] low_mask_q;
  logic          [           1:0] shift_q;
  logic          [     MAG_W-1:0] magnitude_q;
  logic          [     EXP_W-1:0] exponent_q;
  logic          [BFLY_IDX_W-1:0] bfly_q;
  logic          [BFLY_IDX_W-1:0] bfly_last;
  logic                           phase_q;
  logic                           issue;
  logic          [ WRITE_STAGE:1] stage_valid_q;
  logic                           pipe_empty;

  assign last_pass = PASS_W'((size_q + 1'b1) >> 1) - 1'b1;
  assign bfly_last = BFLY_IDX_W'((1 << (size_q - 2)) - 1);
  assign issue = (state_q == ENG_RUN) && !phase_q;
  assign pipe_empty = (stage_valid_q == '0);

  // Pass setup
  logic              setup_radix2;
  logic [SPAN_W-1:0] setup_span_log2;
  logic [       1:0] headroom;
  logic [       1:0] setup_shift;

  always_comb begin
    setup_radix2    = size_q[0] && (pass_q == last_pass);
    setup_span_log2 = setup_radix2 ? '0 : SPAN_W'(int'(size_q) - 2 * int'(pass_q) - 2);
    if (magnitude_q[MAG_W-1]) begin
      headroom = 2'd0;
    end else if (magnitude_q[MAG_W-2]) begin
      headroom = 2'd1;
    end else if (magnitude_q[MAG_W-3]) begin
      headroom = 2'd2;
    end else begin
      headroom = 2'd3;
    end
    // A radix-4 butterfly and its twiddle can grow a component by 4 x sqrt(2),
    // a radix-2 butterfly by 2.
    if (setup_radix2) begin
      setup_shift = (headroom == 2'd0) ? 2'd1 : 2'd0;
    end else begin
      setup_shift = 2'(RADIX4_GROWTH - int'(headroom));
    end
  end

  logic [MAG_W-1:0] result_magnitude;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= ENG_IDLE;
      size_q      <= LOG2_W'(MIN_FFT_LOG2);
      inverse_q   <= 1'b0;
      pass_q      <= '0;
      radix2_q    <= 1'b0;
      span_log2_q <= '0;
      low_mask_q  <= '0;
      shift_q     <= '0;
      magnitude_q <= '0;
      exponent_q  <= '0;
      bfly_q      <= '0;
      phase_q     <= 1'b0;
    end else begin
      unique case (state_q)
        ENG_IDLE: begin
          if (start) begin
            state_q     <= ENG_SETUP;
            size_q      <= log2_size;
            inverse_q   <= inverse;
            magnitude_q <= in_magnitude;
            pass_q      <= '0;
            exponent_q  <= '0;
          end
        end

        ENG_SETUP: begin
          state_q     <= ENG_RUN;
          radix2_q    <= setup_radix2;
          span_log2_q <= setup_span_log2;
          low_mask_q  <= BFLY_IDX_W'((1 << setup_span_log2) - 1);
          shift_q     <= setup_shift;
          exponent_q  <= exponent_q + EXP_W'(setup_shift);
          magnitude_q <= '0;
          bfly_q      <= '0;
          phase_q     <= 1'b0;
        end

        ENG_RUN: begin
          phase_q <= !phase_q;
          if (issue) begin
            bfly_q <= bfly_q + 1'b1;
            if (bfly_q == bfly_last) begin
              state_q <= ENG_FLUSH;
            end
          end
          magnitude_q <= magnitude_q | result_magnitude;
        end

        ENG_FLUSH: begin
          magnitude_q <= magnitude_q | result_magnitude;
          if (pipe_empty) begin
            if (pass_q == last_pass) begin
              state_q <= ENG_DONE;
            end else begin
              state_q <= ENG_SETUP;
              pass_q  <= pass_q + 1'b1;
            end
          end
        end

        ENG_DONE: begin
          state_q <= ENG_IDLE;
        end

        default: begin
          state_q <= ENG_IDLE;
        end
      endcase
    end
  end

  assign busy = (state_q != ENG_IDLE);
  assign done = (state_q == ENG_DONE);
  assign exponent = exponent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[WRITE_STAGE-1:1], issue};
    end
  end

  // Stage 1: operand addresses and twiddle angle
  fft_addr_t [           3:0] addr_q1;
  logic      [   ANGLE_W-1:0] angle_q1;
  logic      [           1:0] digit     [4];
  logic      [BFLY_IDX_W-1:0] high_mask;

  assign high_mask = ~low_mask_q;

  always_comb begin
    for (int j = 0; j < 4; j++) begin
      digit[j] = 2'(j);
    end
    // The radix-2 pass pairs (x0, x1) and (x2, x3) through operand slots 0/2 and 1/3
    if (radix2_q) begin
      digit[1] = 2'd2;
      digit[2] = 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      for (int j = 0; j < 4; j++) begin
        addr_q1[j] <= (ADDR_W'(bfly_q & high_mask) << 2)
                    | (ADDR_W'(digit[j]) << span_log2_q)
                    | ADDR_W'(bfly_q & low_mask_q);
      end
      angle_q1 <= ANGLE_W'(ANGLE_W'(bfly_q & low_mask_q) << (ANGLE_W - 2 - int'(span_log2_q)));
    end
  end

  // Stage 2: bank and row of every operand, twiddle multiples
  bank_t      [        3:0] bank_q2;
  bank_addr_t [        3:0] row_q2;
  logic       [ANGLE_W-1:0] angle3_q2;

  always_ff @(posedge clk) begin
    if (stage_valid_q[1]) begin
      for (int j = 0; j < 4; j++) begin
        bank_q2[j] <= bank_of(addr_q1[j]);
        row_q2[j]  <= row_of(addr_q1[j]);
      end
      angle3_q2 <= angle_q1 + (angle_q1 << 1);
    end
  end

  // Stage 3: read request per bank
  logic       [NUM_BANKS-1:0] read_q;
  bank_addr_t [NUM_BANKS-1:0] read_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else begin
      read_q <= {NUM_BANKS{stage_valid_q[READ_STAGE-1]}};
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[2]) begin
      for (int j = 0; j < 4; j++) begin
        read_row_q[bank_q2[j]] <= row_q2[j];
      end
    end
  end

  // Bank and row of each operand follow the data to the write stage
  bank_t      [RESULT_STAGE:3][3:0] bank_pipe_q;
  bank_addr_t [RESULT_STAGE:3][3:0] row_pipe_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[2]) begin
      bank_pipe_q[3] <= bank_q2;
      row_pipe_q[3]  <= row_q2;
    end
    for (int k = 4; k <= RESULT_STAGE; k++) begin
      if (stage_valid_q[k-1]) begin
        bank_pipe_q[k] <= bank_pipe_q[k-1];
        row_pipe_q[k]  <= row_pipe_q[k-1];
      end
    end
  end

  // Twiddles: angles 1 and 2 go in a cycle ahead of the bank request and
  // angle 3 one cycle later, so all three are out when the operands arrive
  scv_fft_word_t rom_factor0;
  scv_fft_word_t rom_factor1;
  scv_fft_word_t twiddle1_q;
  scv_fft_word_t twiddle2_q;

  scv_fft_twiddle u_twiddle0 (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (stage_valid_q[1] || stage_valid_q[2]),
      .angle  (stage_valid_q[1] ? angle_q1 : angle3_q2),
      .inverse(inverse_q),
      .factor (rom_factor0)
  );

  scv_fft_twiddle u_twiddle1 (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (stage_valid_q[1]),
      .angle  (angle_q1 << 1),
      .inverse(inverse_q),
      .factor (rom_factor1)
  );

  always_ff @(posedge clk) begin
    if (stage_valid_q[DATA_STAGE]) begin
      twiddle1_q <= rom_factor0;
      twiddle2_q <= rom_factor1;
    end
  end

  // Stage 6: operands back in butterfly order
  scv_fft_word_t [3:0] operand_q;

  always_ff @(posedge clk) begin
    if (stage_valid_q[DATA_STAGE]) begin
      for (int j = 0; j < 4; j++) begin
        operand_q[j] <= mem_rdata[bank_pipe_q[DATA_STAGE][j]];
      end
    end
  end

  // Butterfly
  logic                bfly_valid;
  scv_fft_word_t [3:0] bfly_result;

  scv_fft_bfly u_bfly (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid_q[BFLY_STAGE]),
      .operand  (operand_q),
      .twiddle  ({rom_factor0, twiddle2_q, twiddle1_q}),
      .radix2   (radix2_q),
      .inverse  (inverse_q),
      .shift    (shift_q),
      .out_valid(bfly_valid),
      .result   (bfly_result)
  );

  always_comb begin
    result_magnitude = '0;
    if (bfly_valid) begin
      for (int j = 0; j < 4; j++) begin
        result_magnitude = result_magnitude | magnitude(bfly_result[j]);
      end
    end
  end

  // Write stage
  logic                          write_q;
  bank_addr_t    [NUM_BANKS-1:0] write_row_q;
  scv_fft_word_t [NUM_BANKS-1:0] write_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= 1'b0;
    end else begin
      write_q <= bfly_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (bfly_valid) begin
      for (int j = 0; j < 4; j++) begin
        write_row_q[bank_pipe_q[RESULT_STAGE][j]]  <= row_pipe_q[RESULT_STAGE][j];
        write_data_q[bank_pipe_q[RESULT_STAGE][j]] <= bfly_result[j];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NUM_BANKS; k++) begin
      mem_en[k]    = read_q[k] || write_q;
      mem_we[k]    = write_q;
      mem_addr[k]  = write_q ? write_row_q[k] : read_row_q[k];
      mem_wdata[k] = write_data_q[k];
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_BANKS-1:0] bank_used;

  always_comb begin
    bank_used = '0;
    for (int j = 0; j < 4; j++) begin
      bank_used[bank_q2[j]] = 1'b1;
    end
  end

  a_banks_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid_q[2] |-> (bank_used == '1))
  else $error("scv_fft_engine: butterfly operands share a bank");

  logic [NUM_BANKS-1:0] bank_written;

  always_comb begin
    bank_written = '0;
    for (int j = 0; j < 4; j++) begin
      bank_written[bank_pipe_q[RESULT_STAGE][j]] = 1'b1;
    end
  end

  a_write_banks_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) bfly_valid |-> (bank_written == '1))
  else $error("scv_fft_engine: butterfly results share a bank");

  a_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_q[0] && write_q))
  else $error("scv_fft_engine: read and write in the same cycle");

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> (state_q == ENG_IDLE))
  else $error("scv_fft_engine: start while busy");

  a_size_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> (32'(log2_size) >= MIN_FFT_LOG2 && 32'(log2_size) <= MAX_FFT_LOG2))
  else $error("scv_fft_engine: unsupported size 2^%0d", log2_size);

  a_write_parity :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid_q[READ_STAGE] |-> !write_q)
  else $error("scv_fft_engine: write stage lands on a read cycle");
`endif

endmodule
