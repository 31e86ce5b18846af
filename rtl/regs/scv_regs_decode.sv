// APB address decode into register kind, statistic, configuration word and table entry
module scv_regs_decode
  import scv_pkg::*;
  import scv_regs_pkg::*;
(
    input  logic    [APB_ADDR_W-1:0] paddr,
    output decode_t                  decode
);

  always_comb begin
    decode = '0;
    decode.kind = REG_NONE;
    decode.sel = TBL_CMAP;
    decode.region = MODE_2K;
    if (paddr[1:0] == 2'b00) begin
      case (paddr)
        ADDR_ID:         decode.kind = REG_ID;
        ADDR_CTRL:       decode.kind = REG_CTRL;
        ADDR_STATUS:     decode.kind = REG_STATUS;
        ADDR_IRQ_STATUS: decode.kind = REG_IRQ_STATUS;
        ADDR_IRQ_ENABLE: decode.kind = REG_IRQ_ENABLE;
        ADDR_TPS_FIFO:   decode.kind = REG_TPS_FIFO;
        ADDR_FREQ:       decode.kind = REG_FREQ;
        ADDR_RATE:       decode.kind = REG_RATE;
        ADDR_INT_OFFSET: decode.kind = REG_INT_OFFSET;
        ADDR_ACQ:        decode.kind = REG_ACQ;
        ADDR_MER:        decode.kind = REG_MER;
        ADDR_MER_SYMBOL: decode.kind = REG_MER_SYMBOL;
        ADDR_CYCLES:     decode.kind = REG_CYCLES;
        ADDR_SPREAD:     decode.kind = REG_SPREAD;
        default:         decode.kind = REG_NONE;
      endcase

      if (in_region(paddr, ADDR_STATS, NUM_STATS)) begin
        decode.kind = REG_STAT;
        decode.stat = STAT_IDX_W'((paddr - ADDR_STATS) >> 2);
      end
      if (in_region(paddr, ADDR_SHADOW, NUM_CFG_WORDS)) begin
        decode.kind = REG_SHADOW;
        decode.word = CFG_IDX_W'((paddr - ADDR_SHADOW) >> 2);
      end
      if (in_region(paddr, ADDR_ACTIVE, NUM_CFG_WORDS)) begin
        decode.kind = REG_ACTIVE;
        decode.word = CFG_IDX_W'((paddr - ADDR_ACTIVE) >> 2);
      end

      // Tables
      if (in_region(paddr, BASE_CPLIST_2K, CP_LIST_2K)) begin
        decode.kind   = REG_TABLE;
        decode.sel    = TBL_CPLIST;
        decode.region = MODE_2K;
        decode.entry  = TBL_ADDR_W'((paddr - BASE_CPLIST_2K) >> 2);
      end
      if (in_region(paddr, BASE_CPLIST_8K, CP_LIST_8K)) begin
        decode.kind   = REG_TABLE;
        decode.sel    = TBL_CPLIST;
        decode.region = MODE_8K;
        decode.entry  = TBL_ADDR_W'((paddr - BASE_CPLIST_8K) >> 2);
      end
      if (in_region(paddr, BASE_BITPERM, BITPERM_ENTRIES)) begin
        decode.kind   = REG_TABLE;
        decode.sel    = TBL_BITPERM;
        decode.region = MODE_2K;
        decode.entry  = TBL_ADDR_W'((paddr - BASE_BITPERM) >> 2);
      end
      if (in_region(paddr, BASE_CMAP_2K, 1 << FFT_LOG2_2K)) begin
        decode.kind   = REG_TABLE;
        decode.sel    = TBL_CMAP;
        decode.region = MODE_2K;
        decode.entry  = TBL_ADDR_W'((paddr - BASE_CMAP_2K) >> 2);
      end
      if (in_region(paddr, BASE_CMAP_8K, 1 << FFT_LOG2_8K)) begin
        decode.kind   = REG_TABLE;
        decode.sel    = TBL_CMAP;
        decode.region = MODE_8K;
        decode.entry  = TBL_ADDR_W'((paddr - BASE_CMAP_8K) >> 2);
      end
      if (in_region(paddr, BASE_SYMPERM_2K, SYM_PERM_2K)) begin
        decode.kind   = REG_TABLE;
        decode.sel    = TBL_SYMPERM;
        decode.region = MODE_2K;
        decode.entry  = TBL_ADDR_W'((paddr - BASE_SYMPERM_2K) >> 2);
      end
      if (in_region(paddr, BASE_SYMPERM_8K, SYM_PERM_8K)) begin
        decode.kind   = REG_TABLE;
        decode.sel    = TBL_SYMPERM;
        decode.region = MODE_8K;
        decode.entry  = TBL_ADDR_W'((paddr - BASE_SYMPERM_8K) >> 2);
      end
    end
  end

endmodule
