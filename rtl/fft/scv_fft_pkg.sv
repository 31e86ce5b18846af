// FFT buffer geometry, bank mapping and output ordering
package scv_fft_pkg;
  import scv_pkg::*;

  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned ADDR_W = MAX_FFT_LOG2;
  localparam int unsigned BANK_ADDR_W = MAX_FFT_LOG2 - 2;
  localparam int unsigned BANK_DEPTH = MAX_FFT_SIZE / NUM_BANKS;
  localparam int unsigned AUX_LOG2 = MAX_FFT_LOG2 - 1;
  localparam int unsigned MIN_FFT_LOG2 = 2;
  localparam int unsigned LOG2_W = 4;
  localparam int unsigned WORD_W = 2 * FFT_W;
  localparam int unsigned MAG_W = FFT_W - 1;

  typedef logic [ADDR_W-1:0] fft_addr_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;
  typedef logic [1:0] bank_t;

  // Bank of a buffer address: sum of its base-4 digits modulo 4
  function automatic bank_t bank_of(fft_addr_t addr);
    logic [ADDR_W+1:0] padded;
    bank_t sum;
    padded = {2'b00, addr};
    sum = '0;
    for (int digit = 0; digit < (ADDR_W + 1) / 2; digit++) begin
      sum = sum + padded[2*digit+:2];
    end
    return sum;
  endfunction

  // Row inside the bank; the lowest digit is implied by the bank
  function automatic bank_addr_t row_of(fft_addr_t addr);
    return bank_addr_t'(addr >> 2);
  endfunction

  // Buffer address of output bin k after the in-place decimation-in-frequency
  // passes. Base-4 digits of k are reversed, and for odd sizes the top bit of
  // k (the radix-2 pass) lands in address bit 0.
  function automatic fft_addr_t digit_reverse(fft_addr_t bin, logic [LOG2_W-1:0] log2_size);
    fft_addr_t addr;
    addr = '0;
    for (int size = MIN_FFT_LOG2; size <= MAX_FFT_LOG2; size++) begin
      if (int'(log2_size) == size) begin
        for (int digit = 0; digit < size / 2; digit++) begin
          addr[size-2-2*digit+:2] = bin[2*digit+:2];
        end
        if (size % 2 == 1) begin
          addr[0] = bin[size-1];
        end
      end
    end
    return addr;
  endfunction

  // Magnitude word for block floating point: one's complement of negatives
  function automatic logic [MAG_W-1:0] magnitude(scv_fft_word_t word);
    logic [MAG_W-1:0] re_mag;
    logic [MAG_W-1:0] im_mag;
    re_mag = word.re[MAG_W-1:0] ^ {MAG_W{word.re[FFT_W-1]}};
    im_mag = word.im[MAG_W-1:0] ^ {MAG_W{word.im[FFT_W-1]}};
    return re_mag | im_mag;
  endfunction

endpackage
