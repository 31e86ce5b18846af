/* Suceava-OFDM register and table map */
#ifndef SCV_REGS_H
#define SCV_REGS_H

#include <stdint.h>

#define SCV_ID_VALUE 0x5C0F0100u

/* Control and status */
#define SCV_ID_OFFSET           0x000u
#define SCV_CTRL_OFFSET         0x004u
#define SCV_STATUS_OFFSET       0x008u
#define SCV_IRQ_STATUS_OFFSET   0x00Cu
#define SCV_IRQ_ENABLE_OFFSET   0x010u
#define SCV_TPS_FIFO_OFFSET     0x014u
#define SCV_FREQ_OFFSET         0x020u
#define SCV_RATE_OFFSET         0x024u
#define SCV_INT_OFFSET_OFFSET   0x028u
#define SCV_ACQ_OFFSET          0x02Cu
#define SCV_MER_OFFSET          0x030u
#define SCV_MER_SYMBOL_OFFSET   0x034u
#define SCV_CYCLES_OFFSET       0x038u
#define SCV_CYCLES_MAX_OFFSET   0x03Cu
#define SCV_CLIP0_OFFSET        0x040u
#define SCV_CLIP1_OFFSET        0x044u
#define SCV_OVERRUNS_OFFSET     0x048u
#define SCV_OUTBUF_DROPS_OFFSET 0x04Cu
#define SCV_CELL_ERRORS_OFFSET  0x050u
#define SCV_MON_DROPS_OFFSET    0x054u
#define SCV_DELIVERED_OFFSET    0x058u
#define SCV_GAPS_OFFSET         0x05Cu
#define SCV_SPREAD_OFFSET       0x060u

#define SCV_CTRL_ENABLE   (1u << 0)
#define SCV_CTRL_COMMIT   (1u << 1)
#define SCV_CTRL_RESYNC   (1u << 2)

#define SCV_STATUS_STATE_SHIFT    0
#define SCV_STATUS_STATE_MASK     0xFu
#define SCV_STATUS_LOCKED         (1u << 4)
#define SCV_STATUS_MODE           (1u << 5)
#define SCV_STATUS_GUARD_SHIFT    6
#define SCV_STATUS_GUARD_MASK     0x3u
#define SCV_STATUS_ADC_RESET      (1u << 8)
#define SCV_STATUS_COMMIT_PENDING (1u << 9)
#define SCV_STATUS_TABLES_FREE    (1u << 10)
#define SCV_STATUS_TPS_EMPTY      (1u << 11)
#define SCV_STATUS_AGC_SAT_SHIFT  12
#define SCV_STATUS_AGC_SAT_MASK   0x3u
#define SCV_STATUS_NOTCH0_SHIFT   14
#define SCV_STATUS_NOTCH1_SHIFT   17
#define SCV_STATUS_NOTCH_MASK     0x7u

#define SCV_IRQ_LOCK         (1u << 0)
#define SCV_IRQ_LOSS         (1u << 1)
#define SCV_IRQ_OVERRUN      (1u << 2)
#define SCV_IRQ_GAP          (1u << 3)
#define SCV_IRQ_CELL_COUNT   (1u << 4)
#define SCV_IRQ_OUTBUF_DROP  (1u << 5)
#define SCV_IRQ_MON_DROP     (1u << 6)
#define SCV_IRQ_TPS_OVERFLOW (1u << 7)
#define SCV_IRQ_TPS_AVAIL    (1u << 8)

#define SCV_TPS_FIFO_BIT         (1u << 0)
#define SCV_TPS_FIFO_COUNT_SHIFT 1
#define SCV_TPS_FIFO_COUNT_MASK  0xFFu
#define SCV_TPS_FIFO_START       (1u << 9)
#define SCV_TPS_FIFO_VALID       (1u << 31)

#define SCV_ACQ_SYMBOLS_MASK  0xFFu
#define SCV_ACQ_ATTEMPTS_SHIFT 8
#define SCV_ACQ_ATTEMPTS_MASK  0x3u
#define SCV_ACQ_RELOCKS_SHIFT 16
#define SCV_ACQ_RELOCKS_MASK  0xFFFFu

#define SCV_INT_OFFSET_MASK   0x1FFu

#define SCV_SPREAD_DELAY_MASK   0xFFFu
/* Set that the measured spread selects, in use only with FI_AUTO */
#define SCV_SPREAD_FI_SET_SHIFT 12
#define SCV_SPREAD_FI_SET_MASK  0x3u

/* Shadow configuration; the active copy sits at offset + SCV_ACTIVE_DELTA */
#define SCV_ACTIVE_DELTA         0x080u
#define SCV_CFG_MODE_OFFSET      0x100u
#define SCV_CFG_DEMAP_OFFSET     0x104u
#define SCV_CFG_FRONT_OFFSET     0x108u
#define SCV_CFG_CELLS_OFFSET     0x10Cu
#define SCV_CFG_CHEST_OFFSET     0x110u
#define SCV_CFG_SPREAD01_OFFSET  0x114u
#define SCV_CFG_SPREAD2_OFFSET   0x118u
#define SCV_CFG_LOOPS_OFFSET     0x11Cu
#define SCV_CFG_TIMING_OFFSET    0x120u
#define SCV_CFG_LOCK_OFFSET      0x124u
#define SCV_CFG_R2C_OFFSET       0x128u

/* Reset values of the configuration words */
#define SCV_CFG_MODE_RESET     0x0000001Cu
#define SCV_CFG_DEMAP_RESET    0x00000012u
#define SCV_CFG_FRONT_RESET    0x55064020u
#define SCV_CFG_CELLS_RESET    0x17A005E8u
#define SCV_CFG_CHEST_RESET    0x00000036u
#define SCV_CFG_SPREAD01_RESET 0x00000000u
#define SCV_CFG_SPREAD2_RESET  0x00000000u
#define SCV_CFG_LOOPS_RESET    0x00008484u
#define SCV_CFG_TIMING_RESET   0x04000000u
#define SCV_CFG_LOCK_RESET     0x00000042u
#define SCV_CFG_R2C_RESET      0x00540CC4u

#define SCV_CFG_MODE_BLIND        (1u << 0)
#define SCV_CFG_MODE_MODE_SHIFT   1
#define SCV_CFG_MODE_MODE_MASK    0x1u
#define SCV_CFG_MODE_GUARD_SHIFT  2
#define SCV_CFG_MODE_GUARD_MASK   0x3u
#define SCV_CFG_MODE_INPUT_ZIF    (1u << 4)
#define SCV_CFG_MODE_AFC_TUNER    (1u << 5)
#define SCV_CFG_MODE_PARITY       (1u << 6)

#define SCV_MODE_2K 0u
#define SCV_MODE_8K 1u
#define SCV_GUARD_1_32 0u
#define SCV_GUARD_1_16 1u
#define SCV_GUARD_1_8  2u
#define SCV_GUARD_1_4  3u

#define SCV_CFG_DEMAP_CONSTEL_SHIFT 0
#define SCV_CFG_DEMAP_CONSTEL_MASK  0x3u
#define SCV_CFG_DEMAP_ALPHA_SHIFT   2
#define SCV_CFG_DEMAP_ALPHA_MASK    0x3u
#define SCV_CFG_DEMAP_SOFT4         (1u << 4)

#define SCV_CONST_QPSK  0u
#define SCV_CONST_QAM16 1u
#define SCV_CONST_QAM64 2u
#define SCV_ALPHA_NONE  0u
#define SCV_ALPHA_1     1u
#define SCV_ALPHA_2     2u
#define SCV_ALPHA_4     3u

#define SCV_CFG_FRONT_IQ_ENABLE          (1u << 0)
#define SCV_CFG_FRONT_BLANK_ENABLE       (1u << 1)
#define SCV_CFG_FRONT_BLANK_FACTOR_SHIFT 2
#define SCV_CFG_FRONT_BLANK_FACTOR_MASK  0xFu
#define SCV_CFG_FRONT_NOTCH_ENABLE       (1u << 6)
#define SCV_CFG_FRONT_AGC_TARGET_SHIFT   8
#define SCV_CFG_FRONT_AGC_TARGET_MASK    0xFFu
#define SCV_CFG_FRONT_AGC_SHIFT_SHIFT    16
#define SCV_CFG_FRONT_AGC_SHIFT_MASK     0xFu
#define SCV_CFG_FRONT_DC_TRIM_SHIFT      20
#define SCV_CFG_FRONT_DC_TRIM_MASK       0x7u
#define SCV_CFG_FRONT_BLANK_PRE_SHIFT    24
#define SCV_CFG_FRONT_BLANK_PRE_MASK     0x7u
#define SCV_CFG_FRONT_BLANK_POST_SHIFT   28
#define SCV_CFG_FRONT_BLANK_POST_MASK    0x7u

#define SCV_CFG_CELLS_2K_SHIFT 0
#define SCV_CFG_CELLS_8K_SHIFT 16
#define SCV_CFG_CELLS_MASK     0x1FFFu

#define SCV_CFG_CHEST_FI_AUTO      (1u << 0)
#define SCV_CFG_CHEST_FI_SET_SHIFT 1
#define SCV_CFG_CHEST_FI_SET_MASK  0x3u
#define SCV_CFG_CHEST_NOISE_SHIFT_SHIFT 4
#define SCV_CFG_CHEST_NOISE_SHIFT_MASK  0xFu

#define SCV_CFG_SPREAD_THR0_SHIFT 0
#define SCV_CFG_SPREAD_THR1_SHIFT 16
#define SCV_CFG_SPREAD_THR2_SHIFT 0
#define SCV_CFG_SPREAD_MASK       0xFFFu

#define SCV_CFG_LOOPS_AFC_KP_SHIFT 0
#define SCV_CFG_LOOPS_AFC_KI_SHIFT 4
#define SCV_CFG_LOOPS_TIM_KP_SHIFT 8
#define SCV_CFG_LOOPS_TIM_KI_SHIFT 12
#define SCV_CFG_LOOPS_MASK         0xFu

#define SCV_CFG_TIMING_SETTLE_SHIFT 0
#define SCV_CFG_TIMING_STARVE_SHIFT 16
#define SCV_CFG_TIMING_MASK         0xFFFFu

#define SCV_CFG_LOCK_LOCK_SHIFT 0
#define SCV_CFG_LOCK_LOSS_SHIFT 4
#define SCV_CFG_LOCK_MASK       0xFu

#define SCV_CFG_R2C_LEVEL_TARGET_SHIFT 0
#define SCV_CFG_R2C_LEVEL_TARGET_MASK  0xFFFu
#define SCV_CFG_R2C_NOTCH_LOCK_SHIFT   16
#define SCV_CFG_R2C_NOTCH_RELEASE_SHIFT 20
#define SCV_CFG_R2C_NOTCH_MASK         0xFu

/* Table regions, one 32-bit word per entry */
#define SCV_TBL_CMAP_2K_BASE    0x10000u
#define SCV_TBL_CMAP_8K_BASE    0x18000u
#define SCV_TBL_CPLIST_2K_BASE  0x08000u
#define SCV_TBL_CPLIST_8K_BASE  0x08400u
#define SCV_TBL_SYMPERM_2K_BASE 0x20000u
#define SCV_TBL_SYMPERM_8K_BASE 0x28000u
#define SCV_TBL_BITPERM_BASE    0x09000u

#define SCV_TBL_CMAP_2K_ENTRIES    2048u
#define SCV_TBL_CMAP_8K_ENTRIES    8192u
#define SCV_TBL_CPLIST_2K_ENTRIES  64u
#define SCV_TBL_CPLIST_8K_ENTRIES  256u
#define SCV_TBL_SYMPERM_2K_ENTRIES 1512u
#define SCV_TBL_SYMPERM_8K_ENTRIES 6048u
#define SCV_TBL_BITPERM_ENTRIES    756u
#define SCV_TBL_BITPERM_LEN        126u

#define SCV_CMAP_SP_SHIFT   0
#define SCV_CMAP_SP_MASK    0xFu
#define SCV_CMAP_CP         (1u << 4)
#define SCV_CMAP_TPS        (1u << 5)
#define SCV_CMAP_REF        (1u << 6)
#define SCV_CMAP_ACTIVE     (1u << 7)
#define SCV_CPLIST_END      (1u << 15)
#define SCV_CPLIST_INDEX_MASK 0x1FFFu

#define SCV_TBL_ENTRY(base, index) ((uint32_t)(base) + 4u * (uint32_t)(index))

#endif
