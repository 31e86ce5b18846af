// Engine with its own four banks and a host port for loading and reading back
module fft_engine_harness
  import scv_pkg::*;
  import scv_fft_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       start,
    input  logic          [LOG2_W-1:0] log2_size,
    input  logic                       inverse,
    output logic                       busy,
    output logic                       done,
    output logic          [ EXP_W-1:0] exponent,
    input  logic                       host_write,
    input  logic                       host_read,
    input  fft_addr_t                  host_addr,
    input  scv_fft_word_t              host_wdata,
    output logic                       host_rvalid,
    output scv_fft_word_t              host_rdata
);

  logic          [NUM_BANKS-1:0] eng_en;
  logic          [NUM_BANKS-1:0] eng_we;
  bank_addr_t    [NUM_BANKS-1:0] eng_addr;
  scv_fft_word_t [NUM_BANKS-1:0] eng_wdata;
  scv_fft_word_t [NUM_BANKS-1:0] rdata;
  logic          [    MAG_W-1:0] input_magnitude;

  scv_fft_engine u_engine (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .log2_size   (log2_size),
      .inverse     (inverse),
      .in_magnitude(input_magnitude),
      .busy        (busy),
      .done        (done),
      .exponent    (exponent),
      .mem_en      (eng_en),
      .mem_we      (eng_we),
      .mem_addr    (eng_addr),
      .mem_wdata   (eng_wdata),
      .mem_rdata   (rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_magnitude <= '0;
    end else if (start) begin
      input_magnitude <= '0;
    end else if (host_write) begin
      input_magnitude <= input_magnitude | magnitude(host_wdata);
    end
  end

  bank_t       host_bank;
  logic  [2:1] read_pipe_q;
  bank_t [2:1] bank_pipe_q;

  assign host_bank = bank_of(host_addr);

  for (genvar k = 0; k < NUM_BANKS; k++) begin : g_bank
    logic host_hit;

    assign host_hit = (host_write || host_read) && (host_bank == bank_t'(k));

    scv_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .en   (busy ? eng_en[k] : host_hit),
        .we   (busy ? eng_we[k] : host_write),
        .addr (busy ? eng_addr[k] : row_of(host_addr)),
        .wdata(busy ? eng_wdata[k] : host_wdata),
        .rdata(rdata[k])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe_q <= '0;
      host_rvalid <= 1'b0;
    end else begin
      read_pipe_q <= {read_pipe_q[1], host_read};
      host_rvalid <= read_pipe_q[2];
    end
  end

  always_ff @(posedge clk) begin
    bank_pipe_q <= {bank_pipe_q[1], host_bank};
    host_rdata  <= rdata[bank_pipe_q[2]];
  end

endmodule
