/* Firmware routines of the top-level testbench */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "svdpi.h"
#include "Vscv_tb_top__Dpi.h"
#include "scv_regs.h"

#define EXPECT_ANY  (-1)
#define NOT_FOUND   0xFFFFFFFFu
#define ALL_BITS    0xFFFFFFFFu
#define ALL_LANES   0xFu

/* Reset values of the register table in the interface specification */
#define RESET_CFG_MODE     0x0000001Cu
#define RESET_CFG_DEMAP    0x00000012u
#define RESET_CFG_FRONT    0x55064020u
#define RESET_CFG_CELLS    0x17A005E8u
#define RESET_CFG_CHEST    0x00000036u
#define RESET_CFG_LOOPS    0x00008484u
#define RESET_CFG_TIMING   0x04000000u
#define RESET_CFG_LOCK     0x00000042u

#define FIELD(mask, shift) ((uint32_t)(mask) << (shift))

static int enable_state;

/* APB posting */

static void post_write(uint32_t addr, uint32_t data, uint32_t strb, int expect_err,
                       const char *name)
{
    tb_apb_post(1, addr, data, (int)strb, 0, 0, expect_err, name);
}

static void post_read(uint32_t addr, uint32_t expect, uint32_t mask, int expect_err,
                      const char *name)
{
    tb_apb_post(0, addr, 0, 0, expect, mask, expect_err, name);
}

/* Register and field names seen by the testbench */

struct named_offset {
    const char *name;
    uint32_t offset;
};

static const struct named_offset registers[] = {
    {"ID", SCV_ID_OFFSET},
    {"CTRL", SCV_CTRL_OFFSET},
    {"STATUS", SCV_STATUS_OFFSET},
    {"IRQ_STATUS", SCV_IRQ_STATUS_OFFSET},
    {"IRQ_ENABLE", SCV_IRQ_ENABLE_OFFSET},
    {"TPS_FIFO", SCV_TPS_FIFO_OFFSET},
    {"FREQ", SCV_FREQ_OFFSET},
    {"RATE", SCV_RATE_OFFSET},
    {"INT_OFFSET", SCV_INT_OFFSET_OFFSET},
    {"ACQ", SCV_ACQ_OFFSET},
    {"MER", SCV_MER_OFFSET},
    {"MER_SYMBOL", SCV_MER_SYMBOL_OFFSET},
    {"CYCLES", SCV_CYCLES_OFFSET},
    {"CYCLES_MAX", SCV_CYCLES_MAX_OFFSET},
    {"CLIP0", SCV_CLIP0_OFFSET},
    {"CLIP1", SCV_CLIP1_OFFSET},
    {"OVERRUNS", SCV_OVERRUNS_OFFSET},
    {"OUTBUF_DROPS", SCV_OUTBUF_DROPS_OFFSET},
    {"CELL_ERRORS", SCV_CELL_ERRORS_OFFSET},
    {"MON_DROPS", SCV_MON_DROPS_OFFSET},
    {"DELIVERED", SCV_DELIVERED_OFFSET},
    {"GAPS", SCV_GAPS_OFFSET},
    {"SPREAD", SCV_SPREAD_OFFSET},
    {"CFG_MODE", SCV_CFG_MODE_OFFSET},
    {"CFG_DEMAP", SCV_CFG_DEMAP_OFFSET},
    {"CFG_FRONT", SCV_CFG_FRONT_OFFSET},
    {"CFG_CELLS", SCV_CFG_CELLS_OFFSET},
    {"CFG_CHEST", SCV_CFG_CHEST_OFFSET},
    {"CFG_SPREAD01", SCV_CFG_SPREAD01_OFFSET},
    {"CFG_SPREAD2", SCV_CFG_SPREAD2_OFFSET},
    {"CFG_LOOPS", SCV_CFG_LOOPS_OFFSET},
    {"CFG_TIMING", SCV_CFG_TIMING_OFFSET},
    {"CFG_LOCK", SCV_CFG_LOCK_OFFSET},
};

/* In-place masks; the shift is the lowest set bit */
static const struct named_offset fields[] = {
    {"CTRL.ENABLE", SCV_CTRL_ENABLE},
    {"CTRL.COMMIT", SCV_CTRL_COMMIT},
    {"CTRL.RESYNC", SCV_CTRL_RESYNC},
    {"STATUS.STATE", FIELD(SCV_STATUS_STATE_MASK, SCV_STATUS_STATE_SHIFT)},
    {"STATUS.LOCKED", SCV_STATUS_LOCKED},
    {"STATUS.MODE", SCV_STATUS_MODE},
    {"STATUS.GUARD", FIELD(SCV_STATUS_GUARD_MASK, SCV_STATUS_GUARD_SHIFT)},
    {"STATUS.ADC_RESET", SCV_STATUS_ADC_RESET},
    {"STATUS.COMMIT_PENDING", SCV_STATUS_COMMIT_PENDING},
    {"STATUS.TABLES_FREE", SCV_STATUS_TABLES_FREE},
    {"STATUS.TPS_EMPTY", SCV_STATUS_TPS_EMPTY},
    {"STATUS.AGC_SAT", FIELD(SCV_STATUS_AGC_SAT_MASK, SCV_STATUS_AGC_SAT_SHIFT)},
    {"STATUS.NOTCH0", FIELD(SCV_STATUS_NOTCH_MASK, SCV_STATUS_NOTCH0_SHIFT)},
    {"STATUS.NOTCH1", FIELD(SCV_STATUS_NOTCH_MASK, SCV_STATUS_NOTCH1_SHIFT)},
    {"IRQ_STATUS.LOCK", SCV_IRQ_LOCK},
    {"IRQ_STATUS.LOSS", SCV_IRQ_LOSS},
    {"IRQ_STATUS.OVERRUN", SCV_IRQ_OVERRUN},
    {"IRQ_STATUS.GAP", SCV_IRQ_GAP},
    {"IRQ_STATUS.CELL_COUNT", SCV_IRQ_CELL_COUNT},
    {"IRQ_STATUS.OUTBUF_DROP", SCV_IRQ_OUTBUF_DROP},
    {"IRQ_STATUS.MON_DROP", SCV_IRQ_MON_DROP},
    {"IRQ_STATUS.TPS_OVERFLOW", SCV_IRQ_TPS_OVERFLOW},
    {"IRQ_STATUS.TPS_AVAIL", SCV_IRQ_TPS_AVAIL},
    {"TPS_FIFO.BIT", SCV_TPS_FIFO_BIT},
    {"TPS_FIFO.COUNT", FIELD(SCV_TPS_FIFO_COUNT_MASK, SCV_TPS_FIFO_COUNT_SHIFT)},
    {"TPS_FIFO.VALID", SCV_TPS_FIFO_VALID},
    {"ACQ.SYMBOLS", SCV_ACQ_SYMBOLS_MASK},
    {"ACQ.RELOCKS", FIELD(0xFFFFu, SCV_ACQ_RELOCKS_SHIFT)},
};

#define COUNT_OF(array) (sizeof(array) / sizeof((array)[0]))

unsigned int fw_reg(const char *name)
{
    for (size_t i = 0; i < COUNT_OF(registers); i++)
        if (strcmp(registers[i].name, name) == 0)
            return registers[i].offset;
    fprintf(stderr, "fw: unknown register %s\n", name);
    return NOT_FOUND;
}

unsigned int fw_field(const char *name, unsigned int word)
{
    for (size_t i = 0; i < COUNT_OF(fields); i++) {
        if (strcmp(fields[i].name, name) == 0) {
            uint32_t mask = fields[i].offset;
            return (word & mask) >> __builtin_ctz(mask);
        }
    }
    fprintf(stderr, "fw: unknown field %s\n", name);
    return NOT_FOUND;
}

unsigned int fw_id_value(void)
{
    return SCV_ID_VALUE;
}

double fw_wall_seconds(void)
{
    struct timespec now;
    clock_gettime(CLOCK_MONOTONIC, &now);
    return (double)now.tv_sec + 1e-9 * (double)now.tv_nsec;
}

/* Tables */

static uint32_t table_addr(const char *sel, const char *region, int index)
{
    int is_8k = strcmp(region, "8k") == 0;
    uint32_t base;
    uint32_t entries;

    if (index < 0)
        return NOT_FOUND;
    if (strcmp(sel, "cmap") == 0) {
        base = is_8k ? SCV_TBL_CMAP_8K_BASE : SCV_TBL_CMAP_2K_BASE;
        entries = is_8k ? SCV_TBL_CMAP_8K_ENTRIES : SCV_TBL_CMAP_2K_ENTRIES;
    } else if (strcmp(sel, "cplist") == 0) {
        base = is_8k ? SCV_TBL_CPLIST_8K_BASE : SCV_TBL_CPLIST_2K_BASE;
        entries = is_8k ? SCV_TBL_CPLIST_8K_ENTRIES : SCV_TBL_CPLIST_2K_ENTRIES;
    } else if (strcmp(sel, "symperm") == 0) {
        base = is_8k ? SCV_TBL_SYMPERM_8K_BASE : SCV_TBL_SYMPERM_2K_BASE;
        entries = is_8k ? SCV_TBL_SYMPERM_8K_ENTRIES : SCV_TBL_SYMPERM_2K_ENTRIES;
    } else if (strcmp(sel, "bitperm") == 0) {
        base = SCV_TBL_BITPERM_BASE;
        entries = SCV_TBL_BITPERM_ENTRIES;
    } else {
        return NOT_FOUND;
    }
    if (!is_8k && strcmp(region, "2k") != 0 && strcmp(sel, "bitperm") != 0)
        return NOT_FOUND;
    if ((uint32_t)index >= entries)
        return NOT_FOUND;
    return SCV_TBL_ENTRY(base, index);
}

unsigned int fw_table_addr(const char *sel, const char *region, int index)
{
    return table_addr(sel, region, index);
}

/* Write every entry, or only read back a sample of them when write is 0 */
static int table_pass(const char *path, int write, int stride)
{
    FILE *file = fopen(path, "r");
    char sel[32];
    char region[32];
    int index;
    unsigned long value;
    int count = 0;

    if (file == NULL) {
        fprintf(stderr, "fw: cannot open %s\n", path);
        return -1;
    }
    while (fscanf(file, "%31s %31s %d %lu", sel, region, &index, &value) == 4) {
        uint32_t addr = table_addr(sel, region, index);
        if (addr == NOT_FOUND) {
            fprintf(stderr, "fw: bad table entry %s %s %d\n", sel, region, index);
            fclose(file);
            return -1;
        }
        if (write)
            post_write(addr, (uint32_t)value, ALL_LANES, 0, sel);
        if (stride > 0 && count % stride == 0)
            post_read(addr, (uint32_t)value, ALL_BITS, 0, sel);
        count++;
    }
    if (!feof(file)) {
        fprintf(stderr, "fw: malformed line in %s after %d entries\n", path, count);
        count = -1;
    }
    fclose(file);
    return count;
}

int fw_load_tables(const char *path, int verify_stride)
{
    return table_pass(path, 1, verify_stride);
}

int fw_verify_tables(const char *path, int stride)
{
    return table_pass(path, 0, stride);
}

/* Configuration */

struct setting {
    char key[48];
    long value;
};

static struct setting settings[96];
static int setting_count;
static int setting_missing;

static int read_settings(const char *path)
{
    FILE *file = fopen(path, "r");
    char line[160];

    setting_count = 0;
    setting_missing = 0;
    if (file == NULL) {
        fprintf(stderr, "fw: cannot open %s\n", path);
        return -1;
    }
    while (fgets(line, sizeof line, file) != NULL && setting_count < (int)COUNT_OF(settings)) {
        struct setting *item = &settings[setting_count];
        if (line[0] == '#')
            continue;
        if (sscanf(line, "%47s %ld", item->key, &item->value) == 2)
            setting_count++;
    }
    fclose(file);
    return 0;
}

static uint32_t setting(const char *key, long fallback, int required)
{
    for (int i = 0; i < setting_count; i++)
        if (strcmp(settings[i].key, key) == 0)
            return (uint32_t)settings[i].value;
    if (required) {
        fprintf(stderr, "fw: configuration has no %s\n", key);
        setting_missing = 1;
    }
    return (uint32_t)fallback;
}

struct config_register {
    const char *name;
    uint32_t offset;
    uint32_t value;
    uint32_t mask;
};

static struct config_register config_registers[10];

static int build_config(const char *path)
{
    uint32_t mode;
    uint32_t demap;
    uint32_t front;
    uint32_t cells;
    uint32_t chest;
    uint32_t spread01;
    uint32_t spread2;
    uint32_t loops;
    uint32_t timing;
    uint32_t lock;

    if (read_settings(path) != 0)
        return -1;

    mode = (setting("blind", 0, 1) ? SCV_CFG_MODE_BLIND : 0u) |
           FIELD(setting("mode", 0, 1) & SCV_CFG_MODE_MODE_MASK, SCV_CFG_MODE_MODE_SHIFT) |
           FIELD(setting("guard", 3, 1) & SCV_CFG_MODE_GUARD_MASK, SCV_CFG_MODE_GUARD_SHIFT) |
           (setting("input_zif", 1, 1) ? SCV_CFG_MODE_INPUT_ZIF : 0u) |
           (setting("afc_tuner", 0, 0) ? SCV_CFG_MODE_AFC_TUNER : 0u) |
           (setting("parity", 0, 0) ? SCV_CFG_MODE_PARITY : 0u);
    demap = FIELD(setting("constel", 2, 1) & SCV_CFG_DEMAP_CONSTEL_MASK, SCV_CFG_DEMAP_CONSTEL_SHIFT) |
            FIELD(setting("alpha", 0, 1) & SCV_CFG_DEMAP_ALPHA_MASK, SCV_CFG_DEMAP_ALPHA_SHIFT) |
            (setting("soft4", 1, 1) ? SCV_CFG_DEMAP_SOFT4 : 0u);
    front = (setting("iq_enable", 0, 0) ? SCV_CFG_FRONT_IQ_ENABLE : 0u) |
            (setting("blank_enable", 0, 0) ? SCV_CFG_FRONT_BLANK_ENABLE : 0u) |
            FIELD(setting("blank_factor", 8, 0) & SCV_CFG_FRONT_BLANK_FACTOR_MASK,
                  SCV_CFG_FRONT_BLANK_FACTOR_SHIFT) |
            (setting("notch_enable", 0, 0) ? SCV_CFG_FRONT_NOTCH_ENABLE : 0u) |
            FIELD(setting("agc_target", 0x40, 1) & SCV_CFG_FRONT_AGC_TARGET_MASK,
                  SCV_CFG_FRONT_AGC_TARGET_SHIFT) |
            FIELD(setting("agc_shift", 6, 1) & SCV_CFG_FRONT_AGC_SHIFT_MASK,
                  SCV_CFG_FRONT_AGC_SHIFT_SHIFT) |
            FIELD(setting("blank_pre", 5, 0) & SCV_CFG_FRONT_BLANK_PRE_MASK,
                  SCV_CFG_FRONT_BLANK_PRE_SHIFT) |
            FIELD(setting("blank_post", 5, 0) & SCV_CFG_FRONT_BLANK_POST_MASK,
                  SCV_CFG_FRONT_BLANK_POST_SHIFT);
    cells = FIELD(setting("data_cells_2k", 1512, 1) & SCV_CFG_CELLS_MASK, SCV_CFG_CELLS_2K_SHIFT) |
            FIELD(setting("data_cells_8k", 6048, 1) & SCV_CFG_CELLS_MASK, SCV_CFG_CELLS_8K_SHIFT);
    chest = (setting("fi_auto", 0, 0) ? SCV_CFG_CHEST_FI_AUTO : 0u) |
            FIELD(setting("fi_set", 3, 1) & SCV_CFG_CHEST_FI_SET_MASK, SCV_CFG_CHEST_FI_SET_SHIFT) |
            FIELD(setting("noise_shift", 3, 1) & SCV_CFG_CHEST_NOISE_SHIFT_MASK,
                  SCV_CFG_CHEST_NOISE_SHIFT_SHIFT);
    spread01 = FIELD(setting("spread_thr0", 0, 0) & SCV_CFG_SPREAD_MASK, SCV_CFG_SPREAD_THR0_SHIFT) |
               FIELD(setting("spread_thr1", 0, 0) & SCV_CFG_SPREAD_MASK, SCV_CFG_SPREAD_THR1_SHIFT);
    spread2 = FIELD(setting("spread_thr2", 0, 0) & SCV_CFG_SPREAD_MASK, SCV_CFG_SPREAD_THR2_SHIFT);
    loops = FIELD(setting("afc_kp", 4, 0) & SCV_CFG_LOOPS_MASK, SCV_CFG_LOOPS_AFC_KP_SHIFT) |
            FIELD(setting("afc_ki", 8, 0) & SCV_CFG_LOOPS_MASK, SCV_CFG_LOOPS_AFC_KI_SHIFT) |
            FIELD(setting("tim_kp", 4, 0) & SCV_CFG_LOOPS_MASK, SCV_CFG_LOOPS_TIM_KP_SHIFT) |
            FIELD(setting("tim_ki", 8, 0) & SCV_CFG_LOOPS_MASK, SCV_CFG_LOOPS_TIM_KI_SHIFT);
    timing = FIELD(setting("tuner_settle", 0, 0) & SCV_CFG_TIMING_MASK, SCV_CFG_TIMING_SETTLE_SHIFT) |
             FIELD(setting("starve", 0x400, 0) & SCV_CFG_TIMING_MASK, SCV_CFG_TIMING_STARVE_SHIFT);
    lock = FIELD(setting("lock", 2, 0) & SCV_CFG_LOCK_MASK, SCV_CFG_LOCK_LOCK_SHIFT) |
           FIELD(setting("loss", 4, 0) & SCV_CFG_LOCK_MASK, SCV_CFG_LOCK_LOSS_SHIFT);
    if (setting_missing)
        return -1;

    config_registers[0] = (struct config_register){"CFG_MODE", SCV_CFG_MODE_OFFSET, mode,
        SCV_CFG_MODE_BLIND | FIELD(SCV_CFG_MODE_MODE_MASK, SCV_CFG_MODE_MODE_SHIFT) |
        FIELD(SCV_CFG_MODE_GUARD_MASK, SCV_CFG_MODE_GUARD_SHIFT) | SCV_CFG_MODE_INPUT_ZIF |
        SCV_CFG_MODE_AFC_TUNER | SCV_CFG_MODE_PARITY};
    config_registers[1] = (struct config_register){"CFG_DEMAP", SCV_CFG_DEMAP_OFFSET, demap,
        FIELD(SCV_CFG_DEMAP_CONSTEL_MASK, SCV_CFG_DEMAP_CONSTEL_SHIFT) |
        FIELD(SCV_CFG_DEMAP_ALPHA_MASK, SCV_CFG_DEMAP_ALPHA_SHIFT) | SCV_CFG_DEMAP_SOFT4};
    config_registers[2] = (struct config_register){"CFG_FRONT", SCV_CFG_FRONT_OFFSET, front,
        SCV_CFG_FRONT_IQ_ENABLE | SCV_CFG_FRONT_BLANK_ENABLE |
        FIELD(SCV_CFG_FRONT_BLANK_FACTOR_MASK, SCV_CFG_FRONT_BLANK_FACTOR_SHIFT) |
        SCV_CFG_FRONT_NOTCH_ENABLE |
        FIELD(SCV_CFG_FRONT_AGC_TARGET_MASK, SCV_CFG_FRONT_AGC_TARGET_SHIFT) |
        FIELD(SCV_CFG_FRONT_AGC_SHIFT_MASK, SCV_CFG_FRONT_AGC_SHIFT_SHIFT) |
        FIELD(SCV_CFG_FRONT_BLANK_PRE_MASK, SCV_CFG_FRONT_BLANK_PRE_SHIFT) |
        FIELD(SCV_CFG_FRONT_BLANK_POST_MASK, SCV_CFG_FRONT_BLANK_POST_SHIFT)};
    config_registers[3] = (struct config_register){"CFG_CELLS", SCV_CFG_CELLS_OFFSET, cells,
        FIELD(SCV_CFG_CELLS_MASK, SCV_CFG_CELLS_2K_SHIFT) |
        FIELD(SCV_CFG_CELLS_MASK, SCV_CFG_CELLS_8K_SHIFT)};
    config_registers[4] = (struct config_register){"CFG_CHEST", SCV_CFG_CHEST_OFFSET, chest,
        SCV_CFG_CHEST_FI_AUTO | FIELD(SCV_CFG_CHEST_FI_SET_MASK, SCV_CFG_CHEST_FI_SET_SHIFT) |
        FIELD(SCV_CFG_CHEST_NOISE_SHIFT_MASK, SCV_CFG_CHEST_NOISE_SHIFT_SHIFT)};
    config_registers[5] = (struct config_register){"CFG_SPREAD01", SCV_CFG_SPREAD01_OFFSET, spread01,
        FIELD(SCV_CFG_SPREAD_MASK, SCV_CFG_SPREAD_THR0_SHIFT) |
        FIELD(SCV_CFG_SPREAD_MASK, SCV_CFG_SPREAD_THR1_SHIFT)};
    config_registers[6] = (struct config_register){"CFG_SPREAD2", SCV_CFG_SPREAD2_OFFSET, spread2,
        FIELD(SCV_CFG_SPREAD_MASK, SCV_CFG_SPREAD_THR2_SHIFT)};
    config_registers[7] = (struct config_register){"CFG_LOOPS", SCV_CFG_LOOPS_OFFSET, loops,
        FIELD(SCV_CFG_LOOPS_MASK, SCV_CFG_LOOPS_AFC_KP_SHIFT) |
        FIELD(SCV_CFG_LOOPS_MASK, SCV_CFG_LOOPS_AFC_KI_SHIFT) |
        FIELD(SCV_CFG_LOOPS_MASK, SCV_CFG_LOOPS_TIM_KP_SHIFT) |
        FIELD(SCV_CFG_LOOPS_MASK, SCV_CFG_LOOPS_TIM_KI_SHIFT)};
    config_registers[8] = (struct config_register){"CFG_TIMING", SCV_CFG_TIMING_OFFSET, timing,
        FIELD(SCV_CFG_TIMING_MASK, SCV_CFG_TIMING_SETTLE_SHIFT) |
        FIELD(SCV_CFG_TIMING_MASK, SCV_CFG_TIMING_STARVE_SHIFT)};
    config_registers[9] = (struct config_register){"CFG_LOCK", SCV_CFG_LOCK_OFFSET, lock,
        FIELD(SCV_CFG_LOCK_MASK, SCV_CFG_LOCK_LOCK_SHIFT) |
        FIELD(SCV_CFG_LOCK_MASK, SCV_CFG_LOCK_LOSS_SHIFT)};
    return 0;
}

/* Shadow writes, each read back */
int fw_configure(const char *path)
{
    if (build_config(path) != 0)
        return -1;
    for (size_t i = 0; i < COUNT_OF(config_registers); i++)
        post_write(config_registers[i].offset, config_registers[i].value, ALL_LANES, 0,
                   config_registers[i].name);
    for (size_t i = 0; i < COUNT_OF(config_registers); i++)
        post_read(config_registers[i].offset, config_registers[i].value, config_registers[i].mask, 0,
                  config_registers[i].name);
    return 0;
}

/* Active copy after the commit has been taken */
int fw_check_active(const char *path)
{
    if (build_config(path) != 0)
        return -1;
    for (size_t i = 0; i < COUNT_OF(config_registers); i++)
        post_read(config_registers[i].offset + SCV_ACTIVE_DELTA, config_registers[i].value,
                  config_registers[i].mask, 0, config_registers[i].name);
    return 0;
}

/* Reconfiguration under traffic: new mode, guard, constellation and alpha */
int fw_commit_fields(const char *path, int mode, int guard, int constel, int alpha)
{
    uint32_t mode_fields = FIELD(SCV_CFG_MODE_MODE_MASK, SCV_CFG_MODE_MODE_SHIFT) |
                           FIELD(SCV_CFG_MODE_GUARD_MASK, SCV_CFG_MODE_GUARD_SHIFT);
    uint32_t demap_fields = FIELD(SCV_CFG_DEMAP_CONSTEL_MASK, SCV_CFG_DEMAP_CONSTEL_SHIFT) |
                            FIELD(SCV_CFG_DEMAP_ALPHA_MASK, SCV_CFG_DEMAP_ALPHA_SHIFT);
    uint32_t mode_word;
    uint32_t demap_word;

    if (build_config(path) != 0)
        return -1;
    mode_word = (config_registers[0].value & ~mode_fields) |
                FIELD((uint32_t)mode & SCV_CFG_MODE_MODE_MASK, SCV_CFG_MODE_MODE_SHIFT) |
                FIELD((uint32_t)guard & SCV_CFG_MODE_GUARD_MASK, SCV_CFG_MODE_GUARD_SHIFT);
    demap_word = (config_registers[1].value & ~demap_fields) |
                 FIELD((uint32_t)constel & SCV_CFG_DEMAP_CONSTEL_MASK, SCV_CFG_DEMAP_CONSTEL_SHIFT) |
                 FIELD((uint32_t)alpha & SCV_CFG_DEMAP_ALPHA_MASK, SCV_CFG_DEMAP_ALPHA_SHIFT);
    post_write(SCV_CFG_MODE_OFFSET, mode_word, ALL_LANES, 0, "CFG_MODE");
    post_write(SCV_CFG_DEMAP_OFFSET, demap_word, ALL_LANES, 0, "CFG_DEMAP");
    fw_commit();
    return 0;
}

void fw_commit(void)
{
    post_write(SCV_CTRL_OFFSET, SCV_CTRL_COMMIT | (enable_state ? SCV_CTRL_ENABLE : 0u), ALL_LANES, 0,
               "CTRL");
}

void fw_enable(unsigned int irq_mask)
{
    post_write(SCV_IRQ_ENABLE_OFFSET, irq_mask, ALL_LANES, 0, "IRQ_ENABLE");
    post_write(SCV_CTRL_OFFSET, SCV_CTRL_ENABLE, ALL_LANES, 0, "CTRL");
    post_read(SCV_CTRL_OFFSET, SCV_CTRL_ENABLE, SCV_CTRL_ENABLE | SCV_CTRL_RESYNC, 0, "CTRL");
    enable_state = 1;
}

void fw_disable(void)
{
    post_write(SCV_CTRL_OFFSET, 0, ALL_LANES, 0, "CTRL");
    post_read(SCV_CTRL_OFFSET, 0, SCV_CTRL_ENABLE | SCV_CTRL_RESYNC, 0, "CTRL");
    enable_state = 0;
}

/* Final reads, logged by name */
void fw_read_final(void)
{
    static const char *const names[] = {
        "MER", "MER_SYMBOL", "DELIVERED", "OUTBUF_DROPS", "OVERRUNS", "CELL_ERRORS",
        "MON_DROPS", "CYCLES", "CYCLES_MAX", "STATUS", "IRQ_STATUS", "ACQ", "GAPS",
        "CLIP0", "CLIP1", "FREQ", "RATE", "INT_OFFSET", "SPREAD",
    };
    for (size_t i = 0; i < COUNT_OF(names); i++)
        post_read(fw_reg(names[i]), 0, 0, 0, names[i]);
}

/* Register checks */

struct expected_register {
    uint32_t offset;
    uint32_t value;
    uint32_t mask;
};

static void check_configuration_reset(uint32_t delta)
{
    static const struct expected_register values[] = {
        {SCV_CFG_MODE_OFFSET, RESET_CFG_MODE, 0x7Fu},
        {SCV_CFG_DEMAP_OFFSET, RESET_CFG_DEMAP, 0x1Fu},
        {SCV_CFG_FRONT_OFFSET, RESET_CFG_FRONT, 0x777FFF7Fu},
        {SCV_CFG_CELLS_OFFSET, RESET_CFG_CELLS, 0x1FFF1FFFu},
        {SCV_CFG_CHEST_OFFSET, RESET_CFG_CHEST, 0xF7u},
        {SCV_CFG_SPREAD01_OFFSET, 0, 0x0FFF0FFFu},
        {SCV_CFG_SPREAD2_OFFSET, 0, 0x0FFFu},
        {SCV_CFG_LOOPS_OFFSET, RESET_CFG_LOOPS, 0xFFFFu},
        {SCV_CFG_TIMING_OFFSET, RESET_CFG_TIMING, ALL_BITS},
        {SCV_CFG_LOCK_OFFSET, RESET_CFG_LOCK, 0xFFu},
    };
    for (size_t i = 0; i < COUNT_OF(values); i++)
        post_read(values[i].offset + delta, values[i].value, values[i].mask, 0, "reset value");
}

static void check_status_reset(int clips)
{
    static const char *const zero[] = {
        "FREQ", "RATE", "INT_OFFSET", "ACQ", "MER", "MER_SYMBOL", "CYCLES", "CYCLES_MAX",
        "OVERRUNS", "OUTBUF_DROPS", "CELL_ERRORS", "MON_DROPS", "DELIVERED", "SPREAD",
    };
    uint32_t irq_mask = 0x1FFu & ~SCV_IRQ_GAP;

    post_read(SCV_ID_OFFSET, SCV_ID_VALUE, ALL_BITS, 0, "ID");
    post_read(SCV_CTRL_OFFSET, 0, SCV_CTRL_ENABLE | SCV_CTRL_COMMIT | SCV_CTRL_RESYNC, 0, "CTRL");
    post_read(SCV_STATUS_OFFSET, SCV_STATUS_TABLES_FREE | SCV_STATUS_TPS_EMPTY,
              SCV_STATUS_LOCKED | SCV_STATUS_ADC_RESET | SCV_STATUS_COMMIT_PENDING |
                  SCV_STATUS_TABLES_FREE | SCV_STATUS_TPS_EMPTY,
              0, "STATUS");
    post_read(SCV_IRQ_STATUS_OFFSET, 0, irq_mask, 0, "IRQ_STATUS");
    post_read(SCV_IRQ_ENABLE_OFFSET, 0, 0x1FFu, 0, "IRQ_ENABLE");
    for (size_t i = 0; i < COUNT_OF(zero); i++)
        post_read(fw_reg(zero[i]), 0, ALL_BITS, 0, zero[i]);
    if (clips) {
        post_read(SCV_CLIP0_OFFSET, 0, ALL_BITS, 0, "CLIP0");
        post_read(SCV_CLIP1_OFFSET, 0, ALL_BITS, 0, "CLIP1");
    }
    check_configuration_reset(0);
    check_configuration_reset(SCV_ACTIVE_DELTA);
    enable_state = 0;
}

void fw_check_reset_values(void)
{
    check_status_reset(1);
}

/* The ADC keeps running through a processing reset, so clips may already count */
void fw_check_core_reset_values(void)
{
    check_status_reset(0);
}

void fw_check_tps_empty(void)
{
    post_read(SCV_STATUS_OFFSET, SCV_STATUS_TPS_EMPTY, SCV_STATUS_TPS_EMPTY, 0, "STATUS");
    post_read(SCV_IRQ_STATUS_OFFSET, 0, SCV_IRQ_TPS_AVAIL, 0, "IRQ_STATUS");
    post_read(SCV_TPS_FIFO_OFFSET, 0, ALL_BITS, 0, "TPS_FIFO");
    post_read(SCV_TPS_FIFO_OFFSET, 0, ALL_BITS, 0, "TPS_FIFO");
}

void fw_check_strobes(void)
{
    post_write(SCV_CFG_TIMING_OFFSET, 0xA5C35A3Cu, 0xAu, 0, "CFG_TIMING");
    post_read(SCV_CFG_TIMING_OFFSET, 0xA5005A00u, ALL_BITS, 0, "CFG_TIMING");
    post_write(SCV_CFG_TIMING_OFFSET, 0x11223344u, 0x5u, 0, "CFG_TIMING");
    post_read(SCV_CFG_TIMING_OFFSET, 0xA5225A44u, ALL_BITS, 0, "CFG_TIMING");
    post_write(SCV_CFG_TIMING_OFFSET, ALL_BITS, 0x0u, 0, "CFG_TIMING");
    post_read(SCV_CFG_TIMING_OFFSET, 0xA5225A44u, ALL_BITS, 0, "CFG_TIMING");
    post_write(SCV_CFG_TIMING_OFFSET, RESET_CFG_TIMING, ALL_LANES, 0, "CFG_TIMING");
    post_read(SCV_CFG_TIMING_OFFSET, RESET_CFG_TIMING, ALL_BITS, 0, "CFG_TIMING");

    post_write(SCV_IRQ_ENABLE_OFFSET, 0x1FFu, 0x2u, 0, "IRQ_ENABLE");
    post_read(SCV_IRQ_ENABLE_OFFSET, 0x100u, 0x1FFu, 0, "IRQ_ENABLE");
    post_write(SCV_IRQ_ENABLE_OFFSET, 0, ALL_LANES, 0, "IRQ_ENABLE");
    post_read(SCV_IRQ_ENABLE_OFFSET, 0, 0x1FFu, 0, "IRQ_ENABLE");

    /* RESYNC reads 0 and a write of COMMIT as 0 does nothing */
    post_write(SCV_CTRL_OFFSET, SCV_CTRL_RESYNC, ALL_LANES, 0, "CTRL");
    post_read(SCV_CTRL_OFFSET, 0, SCV_CTRL_ENABLE | SCV_CTRL_COMMIT | SCV_CTRL_RESYNC, 0, "CTRL");
}

void fw_check_unmapped(void)
{
    static const uint32_t holes[] = {
        0x018u, 0x01Cu, 0x064u, 0x0FCu, 0x12Cu, 0x17Cu, 0x1ACu, 0x200u,
        SCV_TBL_ENTRY(SCV_TBL_CPLIST_2K_BASE, SCV_TBL_CPLIST_2K_ENTRIES),
        SCV_TBL_ENTRY(SCV_TBL_CPLIST_8K_BASE, SCV_TBL_CPLIST_8K_ENTRIES),
        SCV_TBL_ENTRY(SCV_TBL_BITPERM_BASE, SCV_TBL_BITPERM_ENTRIES),
        SCV_TBL_ENTRY(SCV_TBL_CMAP_2K_BASE, SCV_TBL_CMAP_2K_ENTRIES),
        SCV_TBL_ENTRY(SCV_TBL_SYMPERM_2K_BASE, SCV_TBL_SYMPERM_2K_ENTRIES),
        SCV_TBL_ENTRY(SCV_TBL_SYMPERM_8K_BASE, SCV_TBL_SYMPERM_8K_ENTRIES),
        0x3FFFCu,
    };
    static const uint32_t unaligned[] = {
        SCV_CTRL_OFFSET + 1u, SCV_IRQ_ENABLE_OFFSET + 2u, SCV_CFG_DEMAP_OFFSET + 3u,
        SCV_CFG_TIMING_OFFSET + 2u, SCV_TBL_ENTRY(SCV_TBL_CMAP_2K_BASE, 3) + 1u,
        SCV_TBL_ENTRY(SCV_TBL_SYMPERM_8K_BASE, 7) + 2u,
    };
    for (size_t i = 0; i < COUNT_OF(holes); i++) {
        post_read(holes[i], 0, ALL_BITS, 1, "unmapped");
        post_write(holes[i], ALL_BITS, ALL_LANES, 1, "unmapped");
        post_read(holes[i], 0, ALL_BITS, 1, "unmapped");
    }
    for (size_t i = 0; i < COUNT_OF(unaligned); i++) {
        post_read(unaligned[i], 0, 0, 1, "unaligned");
        post_write(unaligned[i], ALL_BITS, ALL_LANES, 1, "unaligned");
    }
}

void fw_check_read_only(void)
{
    static const char *const read_only[] = {
        "ID", "STATUS", "TPS_FIFO", "FREQ", "RATE", "INT_OFFSET", "ACQ", "MER", "MER_SYMBOL",
        "CYCLES", "SPREAD",
    };
    for (size_t i = 0; i < COUNT_OF(read_only); i++)
        post_write(fw_reg(read_only[i]), ALL_BITS, ALL_LANES, 1, read_only[i]);
    for (uint32_t offset = SCV_CFG_MODE_OFFSET; offset <= SCV_CFG_LOCK_OFFSET; offset += 4)
        post_write(offset + SCV_ACTIVE_DELTA, ALL_BITS, ALL_LANES, 1, "active copy");
}

void fw_check_statistics_clear(void)
{
    static const char *const statistics[] = {
        "CYCLES_MAX", "CLIP0", "CLIP1", "OVERRUNS", "OUTBUF_DROPS", "CELL_ERRORS", "MON_DROPS",
        "DELIVERED", "GAPS",
    };
    for (size_t i = 0; i < COUNT_OF(statistics); i++) {
        post_write(fw_reg(statistics[i]), 0x12345678u, ALL_LANES, 0, statistics[i]);
        post_read(fw_reg(statistics[i]), 0, ALL_BITS, 0, statistics[i]);
    }
}

/* Commit: a shadow write alone leaves the active copy as it was */
void fw_check_shadow_only(unsigned int demap)
{
    post_write(SCV_CFG_DEMAP_OFFSET, demap, ALL_LANES, 0, "CFG_DEMAP");
    post_read(SCV_CFG_DEMAP_OFFSET, demap, 0x1Fu, 0, "CFG_DEMAP");
}

void fw_check_active_demap(unsigned int demap)
{
    post_read(SCV_CFG_DEMAP_OFFSET + SCV_ACTIVE_DELTA, demap, 0x1Fu, 0, "active CFG_DEMAP");
}

void fw_set_mode(int blind, int mode, int guard)
{
    uint32_t value = (blind ? SCV_CFG_MODE_BLIND : 0u) |
                     FIELD((uint32_t)mode & SCV_CFG_MODE_MODE_MASK, SCV_CFG_MODE_MODE_SHIFT) |
                     FIELD((uint32_t)guard & SCV_CFG_MODE_GUARD_MASK, SCV_CFG_MODE_GUARD_SHIFT) |
                     SCV_CFG_MODE_INPUT_ZIF;
    post_write(SCV_CFG_MODE_OFFSET, value, ALL_LANES, 0, "CFG_MODE");
}

/* Table protection, remembering what each probed entry must hold */

struct table_probe {
    uint32_t addr;
    uint32_t value;
    uint32_t mask;
};

static struct table_probe probes[64];
static int probe_count;

static struct table_probe *find_probe(uint32_t addr)
{
    for (int i = 0; i < probe_count; i++)
        if (probes[i].addr == addr)
            return &probes[i];
    if (probe_count == (int)COUNT_OF(probes))
        return NULL;
    probes[probe_count] = (struct table_probe){addr, 0, 0};
    return &probes[probe_count++];
}

static void table_write(uint32_t addr, uint32_t value, uint32_t mask, uint32_t strb, int refused)
{
    struct table_probe *probe = find_probe(addr);

    post_write(addr, value, strb, refused, "table");
    if (!refused) {
        probe->value = value;
        probe->mask = mask;
    }
    if (probe->mask != 0)
        post_read(addr, probe->value, probe->mask, 0, "table");
}

void fw_check_tables_free(int region_8k, int index)
{
    uint32_t cmap = region_8k ? SCV_TBL_CMAP_8K_BASE : SCV_TBL_CMAP_2K_BASE;
    uint32_t cplist = region_8k ? SCV_TBL_CPLIST_8K_BASE : SCV_TBL_CPLIST_2K_BASE;
    uint32_t symperm = region_8k ? SCV_TBL_SYMPERM_8K_BASE : SCV_TBL_SYMPERM_2K_BASE;
    uint32_t salt = (uint32_t)index * 37u + (region_8k ? 11u : 5u);

    post_read(SCV_STATUS_OFFSET, SCV_STATUS_TABLES_FREE, SCV_STATUS_TABLES_FREE, 0, "STATUS");
    table_write(SCV_TBL_ENTRY(cmap, index), SCV_CMAP_ACTIVE | (salt & 0x7Fu), 0xFFu, ALL_LANES, 0);
    table_write(SCV_TBL_ENTRY(cmap, index), SCV_CMAP_TPS, 0xFFu, 0x7u, 1);
    table_write(SCV_TBL_ENTRY(cplist, index), salt & SCV_CPLIST_INDEX_MASK,
                SCV_CPLIST_INDEX_MASK | SCV_CPLIST_END, ALL_LANES, 0);
    table_write(SCV_TBL_ENTRY(symperm, index), (salt * 7u) & 0x1FFFu, 0x1FFFu, ALL_LANES, 0);
    table_write(SCV_TBL_ENTRY(SCV_TBL_BITPERM_BASE, index), salt % SCV_TBL_BITPERM_LEN, 0x7Fu,
                ALL_LANES, 0);
}

/* Known 2K mode, receiver enabled: the 2K regions and the bit permutations are refused */
void fw_check_tables_enabled(int index)
{
    table_write(SCV_TBL_ENTRY(SCV_TBL_CMAP_2K_BASE, index), SCV_CMAP_CP, 0xFFu, ALL_LANES, 1);
    table_write(SCV_TBL_ENTRY(SCV_TBL_CPLIST_2K_BASE, index), 3u, 0x9FFFu, ALL_LANES, 1);
    table_write(SCV_TBL_ENTRY(SCV_TBL_SYMPERM_2K_BASE, index), 9u, 0x1FFFu, ALL_LANES, 1);
    table_write(SCV_TBL_ENTRY(SCV_TBL_BITPERM_BASE, index), 1u, 0x7Fu, ALL_LANES, 1);
    table_write(SCV_TBL_ENTRY(SCV_TBL_CMAP_8K_BASE, index), SCV_CMAP_ACTIVE | SCV_CMAP_REF, 0xFFu,
                ALL_LANES, 0);
}

/* Blind search, receiver enabled: both regions are refused */
void fw_check_tables_blind(int index)
{
    table_write(SCV_TBL_ENTRY(SCV_TBL_CMAP_2K_BASE, index), SCV_CMAP_REF, 0xFFu, ALL_LANES, 1);
    table_write(SCV_TBL_ENTRY(SCV_TBL_CMAP_8K_BASE, index), SCV_CMAP_REF, 0xFFu, ALL_LANES, 1);
    table_write(SCV_TBL_ENTRY(SCV_TBL_SYMPERM_8K_BASE, index), 2u, 0x1FFFu, ALL_LANES, 1);
}

/* Every probed entry still holds its last accepted value */
void fw_check_tables_kept(void)
{
    for (int i = 0; i < probe_count; i++)
        if (probes[i].mask != 0)
            post_read(probes[i].addr, probes[i].value, probes[i].mask, 0, "table kept");
}

void fw_check_irq(unsigned int status_expect, unsigned int status_mask)
{
    post_read(SCV_IRQ_STATUS_OFFSET, status_expect, status_mask, 0, "IRQ_STATUS");
}

void fw_clear_irq(unsigned int bits)
{
    post_write(SCV_IRQ_STATUS_OFFSET, bits, ALL_LANES, 0, "IRQ_STATUS");
}

void fw_set_irq_enable(unsigned int bits)
{
    post_write(SCV_IRQ_ENABLE_OFFSET, bits, ALL_LANES, 0, "IRQ_ENABLE");
    post_read(SCV_IRQ_ENABLE_OFFSET, bits, 0x1FFu, 0, "IRQ_ENABLE");
}
