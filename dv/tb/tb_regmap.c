/* ===========================================================================
 * tb_regmap.c : every register as software sees it
 * =========================================================================== */

#include <pthread.h>
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>

#include "svdpi.h"

#include "../../include/dwk_regs.h"

/* ===========================================================================
 * Testbench services
 * =========================================================================== */

/* Verilator refuses timing controls in DPI-exported tasks, so the checks run
 * in a thread of their own and post one command at a time to a mailbox that
 * the testbench serves. Either side waits while the other runs, so transfers
 * and waits keep the order and cycles of a plain call. */
enum command {
    COMMAND_APB = 1,
    COMMAND_WAIT,
    COMMAND_CYCLES,
    COMMAND_ERROR,
    COMMAND_NOTE,
    COMMAND_STROBES,
    COMMAND_DONE,
    COMMAND_RESET
};

static struct {
    pthread_mutex_t lock;
    pthread_cond_t changed;
    int posted;
    int kind;
    int arguments[4];
    int results[3];
    char text[256];
} mailbox = {PTHREAD_MUTEX_INITIALIZER, PTHREAD_COND_INITIALIZER};

static void post(int kind, int first, int second, int third, int fourth, const char *text)
{
    pthread_mutex_lock(&mailbox.lock);
    mailbox.kind = kind;
    mailbox.arguments[0] = first;
    mailbox.arguments[1] = second;
    mailbox.arguments[2] = third;
    mailbox.arguments[3] = fourth;
    snprintf(mailbox.text, sizeof mailbox.text, "%s", text ? text : "");
    mailbox.posted = 1;
    pthread_cond_broadcast(&mailbox.changed);
    while (mailbox.posted) {
        pthread_cond_wait(&mailbox.changed, &mailbox.lock);
    }
    pthread_mutex_unlock(&mailbox.lock);
}

static void tb_apb(int write, int address, int data, int strobes, int *value, int *error,
                   int *waits)
{
    post(COMMAND_APB, write, address, data, strobes, NULL);
    *value = mailbox.results[0];
    *error = mailbox.results[1];
    *waits = mailbox.results[2];
}

static void tb_wait(int cycles)
{
    post(COMMAND_WAIT, cycles, 0, 0, 0, NULL);
}

/* Cycles since edge r of the latest reset */
static int tb_cycles(void)
{
    post(COMMAND_CYCLES, 0, 0, 0, 0, NULL);
    return mailbox.results[0];
}

static void tb_error(const char *message)
{
    post(COMMAND_ERROR, 0, 0, 0, 0, message);
}

static void tb_note(const char *message)
{
    post(COMMAND_NOTE, 0, 0, 0, 0, message);
}

static void tb_strobes(int on)
{
    post(COMMAND_STROBES, on, 0, 0, 0, NULL);
}

/* rst_n low for that many edges, then the next transfer set up at edge r + 2 */
static void tb_reset(int cycles)
{
    post(COMMAND_RESET, cycles, 0, 0, 0, NULL);
}

#define BLOCK_CORE 1
#define BLOCK_HIST 2
#define BLOCK_ACQ  4
#define BLOCK_CODE 8

#define CHANNELS          12
#define FORWARD_LIMIT     32
#define COMMIT_LIMIT      100000
#define READY_CYCLE       4097
#define RESET_CYCLES      4
#define ALL_ONES          0xFFFFFFFFu

enum access { RO, RW, W1C };
enum server { LOCAL, FORWARDED };

static int transfers;
static int bands;
static int chosen_blocks;
static uint32_t random_state;

static void fail(const char *format, ...)
{
    char text[256];
    va_list list;
    va_start(list, format);
    vsnprintf(text, sizeof text, format, list);
    va_end(list);
    tb_error(text);
}

static void note(const char *format, ...)
{
    char text[256];
    va_list list;
    va_start(list, format);
    vsnprintf(text, sizeof text, format, list);
    va_end(list);
    tb_note(text);
}

static uint32_t next_random(void)
{
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
}

/* ===========================================================================
 * Transfers
 * =========================================================================== */
struct result {
    uint32_t value;
    int error;
    int waits;
};

static struct result transfer(int write, uint32_t address, uint32_t data, unsigned strobes,
                              enum server server)
{
    struct result result;
    int value, error, waits;
    tb_apb(write, (int)address, (int)data, (int)strobes, &value, &error, &waits);
    result.value = (uint32_t)value;
    result.error = error;
    result.waits = waits;
    transfers++;
    if (server == LOCAL && waits != 0) {
        fail("%s of %05x: %d wait states, the register unit answers with none",
             write ? "write" : "read", address, waits);
    } else if (waits > FORWARD_LIMIT) {
        fail("%s of %05x: %d wait states, more than %d", write ? "write" : "read", address,
             waits, FORWARD_LIMIT);
    }
    return result;
}

static uint32_t read_value(uint32_t address, enum server server)
{
    return transfer(0, address, 0, 0, server).value;
}

static void expect_read(const char *name, uint32_t address, uint32_t expected, uint32_t mask,
                        int expect_error, enum server server)
{
    struct result seen = transfer(0, address, 0, 0, server);
    if (seen.error != expect_error || ((seen.value ^ expected) & mask) != 0) {
        fail("%s (%05x) read %08x PSLVERR %d, expected %08x under %08x PSLVERR %d", name,
             address, seen.value, seen.error, expected, mask, expect_error);
    }
}

static void expect_write(const char *name, uint32_t address, uint32_t data, unsigned strobes,
                         int expect_error, enum server server)
{
    struct result seen = transfer(1, address, data, strobes, server);
    if (seen.error != expect_error) {
        fail("%s (%05x) write %08x strobes %x PSLVERR %d, expected %d", name, address, data,
             strobes, seen.error, expect_error);
    }
}

static uint32_t strobe_mask(unsigned strobes)
{
    uint32_t mask = 0;
    for (int byte = 0; byte < 4; byte++) {
        if (strobes & (1u << byte)) {
            mask |= 0xFFu << (8 * byte);
        }
    }
    return mask;
}

/* ===========================================================================
 * Register kinds
 * =========================================================================== */
struct reg {
    const char *name;
    uint32_t address;
    enum access access;
    uint32_t reset;
    uint32_t known;
    uint32_t stored;
};

/* Read-only: reset value, a refused write that leaves it unchanged */
static void check_ro(const struct reg *reg, enum server server)
{
    expect_read(reg->name, reg->address, reg->reset, reg->known, 0, server);
    expect_write(reg->name, reg->address, next_random(), 0xF, 1, server);
    expect_read(reg->name, reg->address, reg->reset, reg->known, 0, server);
}

/* Write-one-to-clear with no event pending: reads zero whatever is written */
static void check_w1c(const struct reg *reg, enum server server)
{
    expect_read(reg->name, reg->address, 0, ALL_ONES, 0, server);
    expect_write(reg->name, reg->address, ALL_ONES, 0xF, 0, server);
    expect_read(reg->name, reg->address, 0, ALL_ONES, 0, server);
}

/* Read-write: reset value, stored bits, byte strobes, then the reset value again */
static void check_rw(const struct reg *reg, enum server server)
{
    uint32_t patterns[4];
    uint32_t held;
    expect_read(reg->name, reg->address, reg->reset, reg->known, 0, server);

    patterns[0] = ALL_ONES;
    patterns[1] = 0;
    patterns[2] = next_random();
    patterns[3] = ~patterns[2];
    for (int index = 0; index < 4; index++) {
        expect_write(reg->name, reg->address, patterns[index], 0xF, 0, server);
        expect_read(reg->name, reg->address, patterns[index] & reg->stored, ALL_ONES, 0,
                    server);
    }

    held = patterns[3];
    for (int round = 0; round < 3; round++) {
        unsigned strobes = 1 + next_random() % 14;
        uint32_t data = next_random();
        uint32_t lanes = strobe_mask(strobes);
        held = (held & ~lanes) | (data & lanes);
        expect_write(reg->name, reg->address, data, strobes, 0, server);
        expect_read(reg->name, reg->address, held & reg->stored, ALL_ONES, 0, server);
    }

    expect_write(reg->name, reg->address, reg->reset, 0xF, 0, server);
    expect_read(reg->name, reg->address, reg->reset, reg->known, 0, server);
}

static void check_reg(const struct reg *reg, enum server server)
{
    switch (reg->access) {
    case RO:
        check_ro(reg, server);
        break;
    case RW:
        check_rw(reg, server);
        break;
    case W1C:
        check_w1c(reg, server);
        break;
    }
}

static void check_list(const struct reg *list, int count, uint32_t base, enum server server)
{
    for (int index = 0; index < count; index++) {
        struct reg reg = list[index];
        reg.address += base;
        check_reg(&reg, server);
    }
}

/* Unmapped: PSLVERR and zero on a read, PSLVERR on a write */
static void check_unmapped(const char *name, uint32_t address)
{
    expect_read(name, address, 0, ALL_ONES, 1, FORWARDED);
    expect_write(name, address, next_random(), 0xF, 1, FORWARDED);
}

/* ===========================================================================
 * Global registers
 * =========================================================================== */
static void check_global(void)
{
    const struct reg list[] = {
        {"ID", DWK_ID, RO, DWK_ID_VALUE, ALL_ONES, 0},
        {"CONFIG", DWK_CONFIG, RO,
         ((uint32_t)bands << DWK_CONFIG_BANDS_SHIFT) | (CHANNELS << DWK_CONFIG_CHANNELS_SHIFT),
         ALL_ONES, 0},
        {"TIME_LO", DWK_TIME_LO, RO, 0, ALL_ONES, 0},
        {"TIME_HI", DWK_TIME_HI, RO, 0, ALL_ONES, 0},
        {"STATUS", DWK_STATUS, RO, 0, ~DWK_STATUS_PHASE_MASK, 0},
        {"IRQ_STATUS", DWK_IRQ_STATUS, W1C, 0, ALL_ONES, 0},
        {"IRQ_ENABLE", DWK_IRQ_ENABLE, RW, 0, ALL_ONES, 0x001FFFFFu},
        {"DUMP_READY_0", DWK_DUMP_READY(0), W1C, 0, ALL_ONES, 0},
        {"LOCK_LOSS_0", DWK_LOCK_LOSS(0), W1C, 0, ALL_ONES, 0},
    };
    const struct reg band1[] = {
        {"DUMP_READY_1", DWK_DUMP_READY(1), W1C, 0, ALL_ONES, 0},
        {"LOCK_LOSS_1", DWK_LOCK_LOSS(1), W1C, 0, ALL_ONES, 0},
    };
    const uint32_t holes[] = {0x014, 0x018, 0x01C, 0x028, 0x02C, 0x038, 0x03C,
                              0x048, 0x04C, 0x100, 0x800, 0xFFC};

    note("global registers");
    check_list(list, sizeof list / sizeof list[0], DWK_GLOBAL_BASE, LOCAL);
    if (bands > 1) {
        check_list(band1, 2, DWK_GLOBAL_BASE, LOCAL);
    } else {
        check_unmapped("DUMP_READY_1", DWK_GLOBAL_BASE + DWK_DUMP_READY(1));
        check_unmapped("LOCK_LOSS_1", DWK_GLOBAL_BASE + DWK_LOCK_LOSS(1));
    }
    for (unsigned index = 0; index < sizeof holes / sizeof holes[0]; index++) {
        check_unmapped("global hole", DWK_GLOBAL_BASE + holes[index]);
    }
}

/* A sticky cause is set, drives irq through its enable and clears on a one */
static void check_cause(const char *name, uint32_t cause)
{
    uint32_t status = read_value(DWK_GLOBAL_BASE + DWK_IRQ_STATUS, LOCAL);
    if ((status & cause) != cause) {
        fail("%s not set in IRQ_STATUS (%08x)", name, status);
    }
    expect_write("IRQ_STATUS", DWK_GLOBAL_BASE + DWK_IRQ_STATUS, ~cause, 0xF, 0, LOCAL);
    expect_read("IRQ_STATUS", DWK_GLOBAL_BASE + DWK_IRQ_STATUS, cause, cause, 0, LOCAL);
    expect_write("IRQ_STATUS", DWK_GLOBAL_BASE + DWK_IRQ_STATUS, cause, 0xF, 0, LOCAL);
    expect_read("IRQ_STATUS", DWK_GLOBAL_BASE + DWK_IRQ_STATUS, 0, ALL_ONES, 0, LOCAL);
}

/* ===========================================================================
 * Time and measurement registers
 * =========================================================================== */
static void check_epoch_period(uint32_t base)
{
    const char *name = "EPOCH_PERIOD";
    uint32_t address = base + DWK_EPOCH_PERIOD;
    const uint32_t values[] = {0, 128, 129, ALL_ONES, 1, 127, 64, 0x80000000u};
    uint32_t held = 0;
    expect_read(name, address, 0, ALL_ONES, 0, FORWARDED);
    for (unsigned index = 0; index < sizeof values / sizeof values[0]; index++) {
        uint32_t value = values[index];
        int refused = value >= 1 && value < DWK_EPOCH_PERIOD_MIN;
        expect_write(name, address, value, 0xF, refused, FORWARDED);
        if (!refused) {
            held = value;
        }
        expect_read(name, address, held, ALL_ONES, 0, FORWARDED);
    }

    /* A byte write can leave a value from 1 to 127, which is refused whole */
    expect_write(name, address, 0x00000240u, 0xF, 0, FORWARDED);
    expect_write(name, address, 0x00000000u, 0x2, 1, FORWARDED);
    expect_read(name, address, 0x00000240u, ALL_ONES, 0, FORWARDED);
    expect_write(name, address, 0x00000180u, 0x1, 0, FORWARDED);
    expect_read(name, address, 0x00000280u, ALL_ONES, 0, FORWARDED);
    expect_write(name, address, 0, 0xF, 0, FORWARDED);
}

static void check_pps_width(uint32_t base)
{
    const char *name = "PPS_WIDTH";
    uint32_t address = base + DWK_PPS_WIDTH;
    uint32_t value = next_random() | 1u;
    expect_read(name, address, 1, ALL_ONES, 0, FORWARDED);
    expect_write(name, address, ALL_ONES, 0xF, 0, FORWARDED);
    expect_read(name, address, ALL_ONES, ALL_ONES, 0, FORWARDED);
    expect_write(name, address, value, 0xF, 0, FORWARDED);
    expect_read(name, address, value, ALL_ONES, 0, FORWARDED);
    expect_write(name, address, 0x0000FF00u, 0x3, 0, FORWARDED);
    expect_read(name, address, (value & 0xFFFF0000u) | 0x0000FF00u, ALL_ONES, 0, FORWARDED);
    expect_write(name, address, 0, 0xF, 0, FORWARDED);
    expect_read(name, address, 1, ALL_ONES, 0, FORWARDED);
}

static void check_time(void)
{
    const uint32_t base = DWK_TM_BASE;
    const struct reg list[] = {
        {"EPOCH_LO", DWK_EPOCH_LO, RW, 0, ALL_ONES, ALL_ONES},
        {"EPOCH_HI", DWK_EPOCH_HI, RW, 0, ALL_ONES, ALL_ONES},
        {"EPOCH_SEQ", DWK_EPOCH_SEQ, RO, 0, ALL_ONES, 0},
        {"MEAS_LEVEL", DWK_MEAS_LEVEL, RO, 0, ALL_ONES, 0},
        {"MEAS_DROPS", DWK_MEAS_DROPS, RO, 0, ALL_ONES, 0},
        {"PPS_LO", DWK_PPS_LO, RW, 0, ALL_ONES, ALL_ONES},
        {"PPS_HI", DWK_PPS_HI, RW, 0, ALL_ONES, ALL_ONES},
        {"PPS_FRAC", DWK_PPS_FRAC, RW, 0, ALL_ONES, ALL_ONES},
        {"PPS_RESIDUAL", DWK_PPS_RESIDUAL, RO, 0, ALL_ONES, 0},
        {"EVENT_HI", DWK_EVENT_HI, RO, 0, ALL_ONES, 0},
        {"EVENT_PHASE", DWK_EVENT_PHASE, RO, 0, ALL_ONES, 0},
        {"EVENT_LEVEL", DWK_EVENT_LEVEL, RO, 0, ALL_ONES, 0},
    };
    const uint32_t holes[] = {0x014, 0x01C, 0x02C, 0x03C, 0x058, 0x05C, 0x070, 0x100, 0xFFC};

    note("time and measurement registers");
    check_list(list, sizeof list / sizeof list[0], base, FORWARDED);
    check_epoch_period(base);
    check_pps_width(base);

    /* Popping registers answer PSLVERR and zero when empty */
    expect_read("MEAS_DATA", base + DWK_MEAS_DATA, 0, ALL_ONES, 1, FORWARDED);
    expect_write("MEAS_DATA", base + DWK_MEAS_DATA, next_random(), 0xF, 1, FORWARDED);
    expect_read("EVENT_LO", base + DWK_EVENT_LO, 0, ALL_ONES, 1, FORWARDED);
    expect_write("EVENT_LO", base + DWK_EVENT_LO, next_random(), 0xF, 1, FORWARDED);

    /* Command registers: full strobes only, a late ARM is flagged and dropped */
    expect_read("EPOCH_CTRL", base + DWK_EPOCH_CTRL, 0, ALL_ONES, 0, FORWARDED);
    expect_write("EPOCH_CTRL", base + DWK_EPOCH_CTRL, DWK_EPOCH_CTRL_ARM, 0x1, 1, FORWARDED);
    expect_write("EPOCH_CTRL", base + DWK_EPOCH_CTRL, DWK_EPOCH_CTRL_ARM, 0x7, 1, FORWARDED);
    expect_read("EPOCH_CTRL", base + DWK_EPOCH_CTRL, 0, ALL_ONES, 0, FORWARDED);
    expect_read("IRQ_STATUS", DWK_GLOBAL_BASE + DWK_IRQ_STATUS, 0, ALL_ONES, 0, LOCAL);
    expect_write("EPOCH_CTRL", base + DWK_EPOCH_CTRL, DWK_EPOCH_CTRL_ARM, 0xF, 0, FORWARDED);
    expect_read("EPOCH_CTRL", base + DWK_EPOCH_CTRL, 0, ALL_ONES, 0, FORWARDED);
    check_cause("EPOCH_LATE", DWK_IRQ_EPOCH_LATE);
    expect_write("EPOCH_LO", base + DWK_EPOCH_LO, 100000, 0xF, 0, FORWARDED);
    expect_write("EPOCH_CTRL", base + DWK_EPOCH_CTRL, DWK_EPOCH_CTRL_ARM, 0xF, 0, FORWARDED);
    expect_read("EPOCH_CTRL", base + DWK_EPOCH_CTRL, DWK_EPOCH_CTRL_ACTIVE, ALL_ONES, 0,
                FORWARDED);
    expect_write("EPOCH_CTRL", base + DWK_EPOCH_CTRL, DWK_EPOCH_CTRL_STOP, 0xF, 0, FORWARDED);
    expect_read("EPOCH_CTRL", base + DWK_EPOCH_CTRL, 0, ALL_ONES, 0, FORWARDED);
    expect_write("EPOCH_LO", base + DWK_EPOCH_LO, 0, 0xF, 0, FORWARDED);

    expect_read("PPS_CTRL", base + DWK_PPS_CTRL, 0, ALL_ONES, 0, FORWARDED);
    expect_write("PPS_CTRL", base + DWK_PPS_CTRL, DWK_PPS_CTRL_ARM, 0xE, 1, FORWARDED);
    expect_read("PPS_CTRL", base + DWK_PPS_CTRL, 0, ALL_ONES, 0, FORWARDED);
    expect_write("PPS_CTRL", base + DWK_PPS_CTRL, DWK_PPS_CTRL_ARM, 0xF, 0, FORWARDED);
    expect_read("PPS_CTRL", base + DWK_PPS_CTRL, 0, ALL_ONES, 0, FORWARDED);
    check_cause("PPS_LATE", DWK_IRQ_PPS_LATE);
    expect_write("PPS_LO", base + DWK_PPS_LO, 100000, 0xF, 0, FORWARDED);
    expect_write("PPS_CTRL", base + DWK_PPS_CTRL, DWK_PPS_CTRL_ARM, 0xF, 0, FORWARDED);
    expect_read("PPS_CTRL", base + DWK_PPS_CTRL, DWK_PPS_CTRL_ARMED, ALL_ONES, 0, FORWARDED);
    expect_write("PPS_LO", base + DWK_PPS_LO, 0, 0xF, 0, FORWARDED);

    for (unsigned index = 0; index < sizeof holes / sizeof holes[0]; index++) {
        check_unmapped("time hole", base + holes[index]);
    }
}

/* ===========================================================================
 * Band registers
 * =========================================================================== */
#define CODE_FIELDS (DWK_CODE_LENGTH_MASK | DWK_CODE_STAGES_MASK | DWK_CODE_MEMORY)
#define PAIR_FIELDS (DWK_PAIR_FIRST_MASK | DWK_PAIR_SECOND_MASK)
#define SEC_FIELDS  (DWK_SEC_LENGTH_MASK | DWK_SEC_START_MASK)
#define WEIGHT_FIELDS                                                                       \
    (DWK_WEIGHTS_PILOT_W0_MASK | DWK_WEIGHTS_PILOT_W1_MASK | DWK_WEIGHTS_PILOT_W6_MASK |    \
     DWK_WEIGHTS_DATA_W0_MASK | DWK_WEIGHTS_DATA_W1_MASK | DWK_WEIGHTS_DATA_W6_MASK)
#ifdef DWK_LOOP_DLL_SCALE_MASK
#define LOOP_SCALES                                                                         \
    (DWK_LOOP_DLL_SCALE_MASK | DWK_LOOP_PLL_SCALE_MASK | DWK_LOOP_FLL_SCALE_MASK)
#else
#define LOOP_SCALES 0u
#endif
#define LOOP_FIELDS                                                                         \
    (DWK_LOOP_CARRIER_OPEN | DWK_LOOP_CODE_OPEN | DWK_LOOP_COSTAS |                         \
     DWK_LOOP_LOCK_SHIFT_MASK | DWK_LOOP_JUMP_COUNT_MASK | LOOP_SCALES)

static const struct reg staging[] = {
    {"P_CODE", DWK_P_CODE, RW, 0, ALL_ONES, CODE_FIELDS},
    {"P_TAPS", DWK_P_TAPS, RW, 0, ALL_ONES, PAIR_FIELDS},
    {"P_INIT", DWK_P_INIT, RW, 0, ALL_ONES, PAIR_FIELDS},
    {"P_BASE", DWK_P_BASE, RW, 0, ALL_ONES, DWK_BASE_MASK},
    {"P_SEC", DWK_P_SEC, RW, 0, ALL_ONES, SEC_FIELDS},
    {"P_SEC_BITS0", DWK_P_SEC_BITS(0), RW, 0, ALL_ONES, ALL_ONES},
    {"P_SEC_BITS1", DWK_P_SEC_BITS(1), RW, 0, ALL_ONES, ALL_ONES},
    {"P_SEC_BITS2", DWK_P_SEC_BITS(2), RW, 0, ALL_ONES, ALL_ONES},
    {"P_SEC_BITS3", DWK_P_SEC_BITS(3), RW, 0, ALL_ONES, DWK_SEC_BITS_TOP_MASK},
    {"D_CODE", DWK_D_CODE, RW, 0, ALL_ONES, CODE_FIELDS},
    {"D_TAPS", DWK_D_TAPS, RW, 0, ALL_ONES, PAIR_FIELDS},
    {"D_INIT", DWK_D_INIT, RW, 0, ALL_ONES, PAIR_FIELDS},
    {"D_BASE", DWK_D_BASE, RW, 0, ALL_ONES, DWK_BASE_MASK},
    {"D_SEC", DWK_D_SEC, RW, 0, ALL_ONES, SEC_FIELDS},
    {"D_SEC_BITS0", DWK_D_SEC_BITS(0), RW, 0, ALL_ONES, ALL_ONES},
    {"D_SEC_BITS1", DWK_D_SEC_BITS(1), RW, 0, ALL_ONES, ALL_ONES},
    {"D_SEC_BITS2", DWK_D_SEC_BITS(2), RW, 0, ALL_ONES, ALL_ONES},
    {"D_SEC_BITS3", DWK_D_SEC_BITS(3), RW, 0, ALL_ONES, DWK_SEC_BITS_TOP_MASK},
    {"WEIGHTS", DWK_WEIGHTS, RW, 0, ALL_ONES, WEIGHT_FIELDS},
    {"SPACING", DWK_SPACING, RW, 0, ALL_ONES, DWK_SPACING_DE_MASK | DWK_SPACING_DV_MASK},
    {"INTEG", DWK_INTEG, RW, 0, ALL_ONES, DWK_INTEG_K_MASK | DWK_INTEG_REF_DATA},
    {"RATE", DWK_RATE, RW, 0, ALL_ONES, ALL_ONES},
    {"AID", DWK_AID, RW, 0, ALL_ONES, DWK_AID_SCALE_MASK},
    {"CARRIER", DWK_CARRIER, RW, 0, ALL_ONES, ALL_ONES},
    {"PHASE", DWK_PHASE, RW, 0, ALL_ONES, ALL_ONES},
    {"CODE_FRAC", DWK_CODE_FRAC, RW, 0, ALL_ONES, ALL_ONES},
    {"START_LO", DWK_START_LO, RW, 0, ALL_ONES, ALL_ONES},
    {"START_HI", DWK_START_HI, RW, 0, ALL_ONES, ALL_ONES},
    {"LOOP", DWK_LOOP, RW, 0, ALL_ONES, LOOP_FIELDS},
    {"PLL1", DWK_PLL1, RW, 0, ALL_ONES, ALL_ONES},
    {"PLL2", DWK_PLL2, RW, 0, ALL_ONES, ALL_ONES},
    {"PLL3", DWK_PLL3, RW, 0, ALL_ONES, ALL_ONES},
    {"FLL1", DWK_FLL1, RW, 0, ALL_ONES, ALL_ONES},
    {"FLL2", DWK_FLL2, RW, 0, ALL_ONES, ALL_ONES},
    {"DLL1", DWK_DLL1, RW, 0, ALL_ONES, ALL_ONES},
    {"DLL2", DWK_DLL2, RW, 0, ALL_ONES, ALL_ONES},
    {"CLOCK_ON", DWK_CLOCK_ON, RW, 0, ALL_ONES, ALL_ONES},
    {"CLOCK_OFF", DWK_CLOCK_OFF, RW, 0, ALL_ONES, ALL_ONES},
    {"PLOCK_ON", DWK_PLOCK_ON, RW, 0, ALL_ONES, ALL_ONES},
    {"PLOCK_OFF", DWK_PLOCK_OFF, RW, 0, ALL_ONES, ALL_ONES},
};

#define STAGING_COUNT ((int)(sizeof staging / sizeof staging[0]))

static const struct reg channel_window[] = {
    {"CH_STATUS", DWK_CH_STATUS, RO, 0, ALL_ONES, 0},
    {"OVR_CARRIER", DWK_CH_OVR_CARRIER, RW, 0, ALL_ONES, ALL_ONES},
    {"OVR_CODE", DWK_CH_OVR_CODE, RW, 0, ALL_ONES, ALL_ONES},
    {"CARRIER", DWK_CH_CARRIER, RO, 0, ALL_ONES, 0},
    {"CODE_RATE", DWK_CH_CODE_RATE, RO, 0, ALL_ONES, 0},
    {"LOOP_STATUS", DWK_CH_LOOP_STATUS, RO, 0, ALL_ONES, 0},
    {"CARRIER_LOCK", DWK_CH_CARRIER_LOCK, RO, 0, ALL_ONES, 0},
    {"CODE_LOCK", DWK_CH_CODE_LOCK, RO, 0, ALL_ONES, 0},
    {"UPDATES", DWK_CH_UPDATES, RO, 0, ALL_ONES, 0},
};

/* A valid BPSK configuration of a 1,023-chip code, 1 ms integration */
static void stage_valid(uint32_t band_base)
{
    const uint32_t code = 1023u | (10u << DWK_CODE_STAGES_SHIFT);
    const uint32_t taps = (1u << 9) | (1u << 2) | ((1u << 9) << DWK_PAIR_SECOND_SHIFT);
    const uint32_t init = 0x3FFu | (0x155u << DWK_PAIR_SECOND_SHIFT);
    const uint32_t words[][2] = {
        {DWK_P_CODE, code},
        {DWK_P_TAPS, taps},
        {DWK_P_INIT, init},
        {DWK_D_CODE, code},
        {DWK_D_TAPS, taps},
        {DWK_D_INIT, init},
        {DWK_WEIGHTS, (1u << DWK_WEIGHTS_PILOT_W0_SHIFT) | (1u << DWK_WEIGHTS_DATA_W0_SHIFT)},
        {DWK_SPACING, (8u << DWK_SPACING_DE_SHIFT) | (16u << DWK_SPACING_DV_SHIFT)},
        {DWK_INTEG, 1u << DWK_INTEG_K_SHIFT},
        {DWK_RATE, 0x08888889u},
    };
    for (unsigned index = 0; index < sizeof words / sizeof words[0]; index++) {
        expect_write("staging", band_base + words[index][0], words[index][1], 0xF, 0, LOCAL);
    }
}

/* Polls COMMIT_STATUS until PENDING clears, returns the status */
static uint32_t wait_commit(uint32_t band_base)
{
    int start = tb_cycles();
    uint32_t status;
    do {
        status = read_value(band_base + DWK_COMMIT_STATUS, LOCAL);
    } while ((status & DWK_COMMIT_STATUS_PENDING) && tb_cycles() - start < COMMIT_LIMIT);
    if (status & DWK_COMMIT_STATUS_PENDING) {
        fail("commit still pending after %d cycles", COMMIT_LIMIT);
    }
    return status;
}

static void check_commit(int band, uint32_t band_base)
{
    uint32_t status;
    uint32_t expected;
    const uint32_t mode_mask = DWK_COMMIT_MODE_MASK;
    uint32_t command;

    expect_read("COMMIT", band_base + DWK_COMMIT, 0, ALL_ONES, 0, LOCAL);
    expect_read("COMMIT_STATUS", band_base + DWK_COMMIT_STATUS, 0, ALL_ONES, 0, LOCAL);
    stage_valid(band_base);

    /* A command register takes full strobes only */
    command = 5u | (DWK_COMMIT_MODE_STOP << DWK_COMMIT_MODE_SHIFT);
    expect_write("COMMIT", band_base + DWK_COMMIT, command, 0x3, 1, LOCAL);
    expect_read("COMMIT_STATUS", band_base + DWK_COMMIT_STATUS, 0, ALL_ONES, 0, LOCAL);
    expect_write("COMMIT_STATUS", band_base + DWK_COMMIT_STATUS, ALL_ONES, 0xF, 1, LOCAL);

    /* MODE 3 fails the command check alone */
    expect_write("COMMIT", band_base + DWK_COMMIT, 3u | mode_mask, 0xF, 0, LOCAL);
    status = wait_commit(band_base);
    expected = (DWK_RESULT_INVALID << DWK_COMMIT_STATUS_RESULT_SHIFT) |
               (3u << DWK_COMMIT_STATUS_CHANNEL_SHIFT) |
               (DWK_CHECK_COMMAND << DWK_COMMIT_STATUS_CHECKS_SHIFT);
    if (status != expected) {
        fail("band %d: COMMIT_STATUS %08x after MODE 3, expected %08x", band, status, expected);
    }
    check_cause("COMMIT_ERR", DWK_IRQ_COMMIT_ERR | DWK_IRQ_COMMIT_DONE);

    /* A stop of an IDLE channel is applied at once */
    expect_write("COMMIT", band_base + DWK_COMMIT, command, 0xF, 0, LOCAL);
    status = wait_commit(band_base);
    expected = (DWK_RESULT_APPLIED << DWK_COMMIT_STATUS_RESULT_SHIFT) |
               (5u << DWK_COMMIT_STATUS_CHANNEL_SHIFT);
    if (status != expected) {
        fail("band %d: COMMIT_STATUS %08x after a stop, expected %08x", band, status, expected);
    }
    expect_read("RATE after the commit", band_base + DWK_RATE, 0x08888889u, ALL_ONES, 0, LOCAL);
    check_cause("COMMIT_DONE", DWK_IRQ_COMMIT_DONE);
    expect_read("IRQ_STATUS", DWK_GLOBAL_BASE + DWK_IRQ_STATUS, 0, ALL_ONES, 0, LOCAL);
    expect_read("CH_STATUS", band_base + DWK_CHANNEL(5) + DWK_CH_STATUS, 0, ALL_ONES, 0,
                FORWARDED);

    /* Staging back to zero for the other checks */
    for (int index = 0; index < STAGING_COUNT; index++) {
        expect_write(staging[index].name, band_base + staging[index].address, 0, 0xF, 0,
                     LOCAL);
    }
}

/* A commit to a running channel waits for its boundary, so the lock is seen
 * whatever the loops' service time. The strobes run for this check alone. */
static void check_commit_lock(int band)
{
    const uint32_t base = DWK_BAND_BASE(band);
    const uint32_t channel = 2;
    const uint32_t start_command = channel | (DWK_COMMIT_MODE_START << DWK_COMMIT_MODE_SHIFT);
    const uint32_t update_command = channel | (DWK_COMMIT_MODE_UPDATE << DWK_COMMIT_MODE_SHIFT);
    const uint32_t stop_command = channel | (DWK_COMMIT_MODE_STOP << DWK_COMMIT_MODE_SHIFT);
    uint32_t status;
    uint32_t now;
    int start;

    note("band %d: staging locked by a commit to a running channel", band);
    stage_valid(base);
    now = read_value(DWK_GLOBAL_BASE + DWK_TIME_LO, LOCAL);
    expect_write("START_LO", base + DWK_START_LO, now + 300, 0xF, 0, LOCAL);
    expect_write("COMMIT", base + DWK_COMMIT, start_command, 0xF, 0, LOCAL);
    status = wait_commit(base);
    if ((status & DWK_COMMIT_STATUS_RESULT_MASK) != 0) {
        fail("band %d: start commit ended with COMMIT_STATUS %08x", band, status);
        return;
    }
    start = tb_cycles();
    do {
        status = read_value(base + DWK_CHANNEL(channel) + DWK_CH_STATUS, FORWARDED);
    } while ((status & DWK_CH_STATUS_STATE_MASK) != DWK_STATE_RUN && tb_cycles() - start < 3000);
    if ((status & DWK_CH_STATUS_STATE_MASK) != DWK_STATE_RUN) {
        fail("band %d: channel %u not in RUN after its start (CH_STATUS %08x)", band, channel,
             status);
        return;
    }

    /* The update waits for the boundary, 1 ms away */
    expect_write("COMMIT", base + DWK_COMMIT, update_command, 0xF, 0, LOCAL);
    for (int round = 0; round < 3; round++) {
        expect_read("COMMIT_STATUS", base + DWK_COMMIT_STATUS, DWK_COMMIT_STATUS_PENDING,
                    DWK_COMMIT_STATUS_PENDING, 0, LOCAL);
        expect_write("RATE while pending", base + DWK_RATE, 0x12345678u, 0xF, 1, LOCAL);
        expect_write("WEIGHTS while pending", base + DWK_WEIGHTS, 0, 0x1, 1, LOCAL);
        expect_write("COMMIT while pending", base + DWK_COMMIT, stop_command, 0xF, 1, LOCAL);
        expect_read("RATE while pending", base + DWK_RATE, 0x08888889u, ALL_ONES, 0, LOCAL);
        tb_wait(5000);
    }
    status = wait_commit(base);
    if ((status & ~DWK_COMMIT_STATUS_PENDING) !=
        (DWK_RESULT_APPLIED << DWK_COMMIT_STATUS_RESULT_SHIFT |
         channel << DWK_COMMIT_STATUS_CHANNEL_SHIFT)) {
        fail("band %d: update commit ended with COMMIT_STATUS %08x", band, status);
    }
    expect_write("RATE after the commit", base + DWK_RATE, 0x08888889u, 0xF, 0, LOCAL);

    /* The boundary left a dump: its W1C bit and the summary, which a write cannot clear */
    expect_read("DUMP_READY", DWK_GLOBAL_BASE + DWK_DUMP_READY(band), 1u << channel, ALL_ONES, 0,
                LOCAL);
    expect_write("IRQ_STATUS", DWK_GLOBAL_BASE + DWK_IRQ_STATUS, DWK_IRQ_DUMP_READY, 0xF, 0,
                 LOCAL);
    expect_read("IRQ_STATUS", DWK_GLOBAL_BASE + DWK_IRQ_STATUS, DWK_IRQ_DUMP_READY,
                DWK_IRQ_DUMP_READY, 0, LOCAL);
    expect_write("DUMP_READY", DWK_GLOBAL_BASE + DWK_DUMP_READY(band), ~(1u << channel), 0xF, 0,
                 LOCAL);
    expect_read("DUMP_READY", DWK_GLOBAL_BASE + DWK_DUMP_READY(band), 1u << channel, ALL_ONES, 0,
                LOCAL);
    expect_write("DUMP_READY", DWK_GLOBAL_BASE + DWK_DUMP_READY(band), 1u << channel, 0xF, 0,
                 LOCAL);
    expect_read("DUMP_READY", DWK_GLOBAL_BASE + DWK_DUMP_READY(band), 0, ALL_ONES, 0, LOCAL);
    expect_read("IRQ_STATUS", DWK_GLOBAL_BASE + DWK_IRQ_STATUS, 0, DWK_IRQ_DUMP_READY, 0, LOCAL);

    /* Stop, then the staging back to zero */
    expect_write("COMMIT", base + DWK_COMMIT, stop_command, 0xF, 0, LOCAL);
    wait_commit(base);
    expect_write("DUMP_READY", DWK_GLOBAL_BASE + DWK_DUMP_READY(band), ALL_ONES, 0xF, 0, LOCAL);
    for (int index = 0; index < STAGING_COUNT; index++) {
        expect_write(staging[index].name, base + staging[index].address, 0, 0xF, 0, LOCAL);
    }
}

static void check_band(int band)
{
    const uint32_t base = DWK_BAND_BASE(band);
    const uint32_t holes[] = {0x0A0, 0x0FC, 0x108, 0x200, 0x7FC, 0xB00, 0xFFC,
                              0x1600, 0x2000, 0x3FFC};

    note("band %d: staging, commit, channel and dump windows", band);
    check_list(staging, STAGING_COUNT, base, LOCAL);
    check_commit(band, base);

    for (int channel = 0; channel < CHANNELS; channel++) {
        uint32_t window = base + DWK_CHANNEL(channel);
        check_list(channel_window, sizeof channel_window / sizeof channel_window[0], window,
                   FORWARDED);
        expect_read("SLEW", window + DWK_CH_SLEW, 0, ALL_ONES, 0, FORWARDED);
        expect_write("SLEW", window + DWK_CH_SLEW, 0x10, 0x1, 1, FORWARDED);
        expect_read("SLEW", window + DWK_CH_SLEW, 0, ALL_ONES, 0, FORWARDED);
        check_unmapped("channel window hole", window + 0x18);
        check_unmapped("channel window hole", window + 0x1C);
        check_unmapped("channel window hole", window + 0x30);
        check_unmapped("channel window hole", window + 0x3C);

        for (uint32_t word = 0; word < DWK_DUMP_WORDS; word++) {
            struct reg reg = {"dump word", base + DWK_DUMP(channel) + DWK_DUMP_WORD(word), RO, 0,
                              ALL_ONES, 0};
            check_ro(&reg, FORWARDED);
        }
        check_unmapped("dump window hole", base + DWK_DUMP(channel) + DWK_DUMP_WORD(17));
        check_unmapped("dump window hole", base + DWK_DUMP(channel) + 0x7C);
    }
    for (unsigned index = 0; index < sizeof holes / sizeof holes[0]; index++) {
        check_unmapped("band hole", base + holes[index]);
    }
}

/* Build S: the whole band-1 block is unmapped */
static void check_missing_band(void)
{
    const uint32_t base = DWK_BAND_BASE(1);
    note("band 1 block of build S");
    for (int index = 0; index < STAGING_COUNT; index++) {
        check_unmapped(staging[index].name, base + staging[index].address);
    }
    check_unmapped("COMMIT", base + DWK_COMMIT);
    check_unmapped("COMMIT_STATUS", base + DWK_COMMIT_STATUS);
    check_unmapped("CH_STATUS", base + DWK_CHANNEL(0) + DWK_CH_STATUS);
    check_unmapped("OVR_CARRIER", base + DWK_CHANNEL(11) + DWK_CH_OVR_CARRIER);
    check_unmapped("UPDATES", base + DWK_CHANNEL(3) + DWK_CH_UPDATES);
    check_unmapped("DUMP_STATUS", base + DWK_DUMP(0) + DWK_DUMP_WORD(DWK_DUMP_STATUS));
    check_unmapped("DUMP_CODE", base + DWK_DUMP(11) + DWK_DUMP_WORD(DWK_DUMP_CODE));
}

/* ===========================================================================
 * Front-end histograms
 * =========================================================================== */
static void check_hist(void)
{
    const uint32_t base = DWK_FE_BASE;
    const struct reg list[] = {
        {"HIST_CTRL", DWK_HIST_CTRL, RW, 0, ALL_ONES, DWK_HIST_CTRL_ENABLE},
        {"HIST_WINDOW", DWK_HIST_WINDOW, RW, 0, ALL_ONES, DWK_HIST_WINDOW_MASK},
        {"HIST_STATUS", DWK_HIST_STATUS, RO, 0, ALL_ONES, 0},
    };
    const uint32_t holes[] = {0x00C, 0x010, 0x03C, 0x080, 0x100, 0xFFC};

    note("front-end histogram registers");
    check_list(list, sizeof list / sizeof list[0], base, FORWARDED);
    for (int band = 0; band < 2; band++) {
        for (uint32_t level = 0; level < DWK_HIST_LEVELS; level++) {
            struct reg reg = {"HIST_COUNT", DWK_HIST_COUNT(band, level), RO, 0, ALL_ONES, 0};
            if (band < bands) {
                reg.address += base;
                check_ro(&reg, FORWARDED);
            } else {
                check_unmapped("HIST_COUNT of band 1", base + DWK_HIST_COUNT(band, level));
            }
        }
    }
    for (unsigned index = 0; index < sizeof holes / sizeof holes[0]; index++) {
        check_unmapped("histogram hole", base + holes[index]);
    }
    expect_read("IRQ_STATUS", DWK_GLOBAL_BASE + DWK_IRQ_STATUS, 0, DWK_IRQ_HIST_READY, 0,
                LOCAL);
}

/* ===========================================================================
 * Acquisition
 * =========================================================================== */
static void check_acq(void)
{
    const uint32_t base = DWK_ACQ_BASE;
    const struct reg list[] = {
        {"ACQ_STATUS", DWK_ACQ_STATUS, RO, 0, ALL_ONES, 0},
        {"ACQ_SNAP_T0_LO", DWK_ACQ_SNAP_T0_LO, RO, 0, ALL_ONES, 0},
        {"ACQ_SNAP_T0_HI", DWK_ACQ_SNAP_T0_HI, RO, 0, ALL_ONES, 0},
        {"ACQ_JOB_CODE", DWK_ACQ_JOB_CODE, RW, 0, ALL_ONES, CODE_FIELDS},
        {"ACQ_JOB_TAPS", DWK_ACQ_JOB_TAPS, RW, 0, ALL_ONES, PAIR_FIELDS},
        {"ACQ_JOB_INIT", DWK_ACQ_JOB_INIT, RW, 0, ALL_ONES, PAIR_FIELDS},
        {"ACQ_JOB_BASE", DWK_ACQ_JOB_BASE, RW, 0, ALL_ONES, DWK_BASE_MASK},
        {"ACQ_JOB_MODE", DWK_ACQ_JOB_MODE, RW, 0, ALL_ONES,
         DWK_ACQ_MODE_BAND | DWK_ACQ_MODE_BOC | DWK_ACQ_MODE_REUSE | DWK_ACQ_MODE_SHIFT_MASK},
        {"ACQ_JOB_DOPPLER", DWK_ACQ_JOB_DOPPLER, RW, 0, ALL_ONES, ALL_ONES},
        {"ACQ_JOB_STEP", DWK_ACQ_JOB_STEP, RW, 0, ALL_ONES, ALL_ONES},
        {"ACQ_JOB_BINS", DWK_ACQ_JOB_BINS, RW, 0, ALL_ONES, DWK_ACQ_BINS_MASK},
        {"ACQ_JOB_HYP", DWK_ACQ_JOB_HYP, RW, 0, ALL_ONES,
         DWK_ACQ_HYP_FIRST_MASK | DWK_ACQ_HYP_COUNT_MASK},
        {"ACQ_JOB_THRESHOLD", DWK_ACQ_JOB_THRESHOLD, RW, 0, ALL_ONES, DWK_ACQ_THRESHOLD_MASK},
        {"ACQ_JOB_TAG", DWK_ACQ_JOB_TAG, RW, 0, ALL_ONES, DWK_ACQ_TAG_MASK},
        {"ACQ_RES_STATUS", DWK_ACQ_RES_STATUS, RO, 0, ALL_ONES, 0},
        {"ACQ_RES_MAIN", DWK_ACQ_RES_MAIN, RO, 0, ALL_ONES, 0},
        {"ACQ_RES_SECOND", DWK_ACQ_RES_SECOND, RO, 0, ALL_ONES, 0},
        {"ACQ_RES_HYP", DWK_ACQ_RES_HYP, RO, 0, ALL_ONES, 0},
        {"ACQ_RES_SECOND_HYP", DWK_ACQ_RES_SECOND_HYP, RO, 0, ALL_ONES, 0},
        {"ACQ_RES_T0_LO", DWK_ACQ_RES_T0_LO, RO, 0, ALL_ONES, 0},
        {"ACQ_RES_T0_HI", DWK_ACQ_RES_T0_HI, RO, 0, ALL_ONES, 0},
    };
    const uint32_t holes[] = {0x010, 0x01C, 0x04C, 0x05C, 0x07C, 0x100, 0xFFC};
    const uint32_t cmd = base + DWK_ACQ_CMD;

    note("acquisition registers");
    check_list(list, sizeof list / sizeof list[0], base, FORWARDED);

    /* Commands: full strobes, a POP with no result and an invalid PUSH are refused */
    /* A read of a write-only register other than COMMIT has no specified value */
    expect_read("ACQ_CMD", cmd, 0, 0, 0, FORWARDED);
    expect_write("ACQ_CMD", cmd, DWK_ACQ_CMD_ABORT, 0x1, 1, FORWARDED);
    expect_write("ACQ_CMD", cmd, DWK_ACQ_CMD_ABORT, 0xF, 0, FORWARDED);
    expect_write("ACQ_CMD", cmd, DWK_ACQ_CMD_POP, 0xF, 1, FORWARDED);
    expect_write("ACQ_CMD", cmd, DWK_ACQ_CMD_PUSH, 0xF, 1, FORWARDED);

    /* A Gold job that is valid but for its band, in build S */
    if (bands == 1) {
        expect_write("ACQ_JOB_CODE", base + DWK_ACQ_JOB_CODE, 1023u | (10u << 16), 0xF, 0,
                     FORWARDED);
        expect_write("ACQ_JOB_TAPS", base + DWK_ACQ_JOB_TAPS, 0x02040204u, 0xF, 0, FORWARDED);
        expect_write("ACQ_JOB_INIT", base + DWK_ACQ_JOB_INIT, 0x03FF03FFu, 0xF, 0, FORWARDED);
        expect_write("ACQ_JOB_BINS", base + DWK_ACQ_JOB_BINS, 1, 0xF, 0, FORWARDED);
        expect_write("ACQ_JOB_HYP", base + DWK_ACQ_JOB_HYP, 16u << 16, 0xF, 0, FORWARDED);
        expect_write("ACQ_JOB_MODE", base + DWK_ACQ_JOB_MODE, DWK_ACQ_MODE_BAND, 0xF, 0,
                     FORWARDED);
        expect_write("ACQ_CMD", cmd, DWK_ACQ_CMD_PUSH, 0xF, 1, FORWARDED);
        for (int index = 3; index < 14; index++) {
            expect_write(list[index].name, base + list[index].address, 0, 0xF, 0, FORWARDED);
        }
    }
    expect_read("ACQ_STATUS", base + DWK_ACQ_STATUS, 0, ALL_ONES, 0, FORWARDED);
    expect_read("IRQ_STATUS", DWK_GLOBAL_BASE + DWK_IRQ_STATUS, 0,
                DWK_IRQ_ACQ_DONE | DWK_IRQ_ACQ_QUEUE_FULL, 0, LOCAL);

    for (unsigned index = 0; index < sizeof holes / sizeof holes[0]; index++) {
        check_unmapped("acquisition hole", base + holes[index]);
    }
}

/* ===========================================================================
 * Code SRAM control and window
 * =========================================================================== */

/* While the clear runs: READY low, the window refused */
static void check_code_clear(void)
{
    for (int band = 0; band < bands; band++) {
        uint32_t control = DWK_CODE_CTRL_BASE(band);
        uint32_t window = DWK_CODE_RAM_BASE(band);
        int before = tb_cycles();
        struct result status = transfer(0, control + DWK_CODE_STATUS, 0, 0, FORWARDED);
        struct result word = transfer(0, window + DWK_CODE_LOW(7), 0, 0, FORWARDED);
        struct result write = transfer(1, window + DWK_CODE_LOW(7), 0x1234, 0xF, FORWARDED);
        if (tb_cycles() > READY_CYCLE - 64) {
            fail("band %d: the clear checks came too late (cycle %d)", band, tb_cycles());
            continue;
        }
        if (status.error || status.value != 0) {
            fail("band %d: CODE_STATUS %08x PSLVERR %d at cycle %d, expected READY low", band,
                 status.value, status.error, before);
        }
        if (!word.error || word.value != 0 || !write.error) {
            fail("band %d: code window during the clear: read %08x PSLVERR %d, write PSLVERR %d",
                 band, word.value, word.error, write.error);
        }
    }
}

/* A CODE_STATUS read returns the value of its setup cycle */
static void check_ready_cycle(int band, int cycle, uint32_t expected)
{
    uint32_t control = DWK_CODE_CTRL_BASE(band);
    if (tb_cycles() > cycle) {
        fail("band %d: CODE_STATUS read wanted in cycle %d, already in %d", band, cycle,
             tb_cycles());
        return;
    }
    tb_wait(cycle - tb_cycles());
    expect_read("CODE_STATUS at the end of the clear", control + DWK_CODE_STATUS, expected,
                ALL_ONES, 0, FORWARDED);
}

/* READY rises in cycle r + 4,097 of every reset, also one that meets a clear.
 * Each band gets the cycle before and the cycle itself, one reset apart, and
 * a reset halfway through the clear in between. */
static void check_ready_edge(void)
{
    for (int band = 0; band < bands; band++) {
        note("band %d: READY at the end of the clear", band);
        check_ready_cycle(band, READY_CYCLE - 1, 0);
        tb_reset(RESET_CYCLES);
        tb_wait(READY_CYCLE / 2);
        tb_reset(RESET_CYCLES);
        check_code_clear();
        check_ready_cycle(band, READY_CYCLE, DWK_CODE_STATUS_READY);
        if (band + 1 < bands) {
            tb_reset(RESET_CYCLES);
        }
    }
}

static void check_code_word(const char *name, uint32_t window, uint32_t word, uint32_t low,
                            uint32_t high)
{
    expect_read(name, window + DWK_CODE_LOW(word), low, ALL_ONES, 0, FORWARDED);
    expect_read(name, window + DWK_CODE_HIGH(word), high, ALL_ONES, 0, FORWARDED);
}

static void check_code(void)
{
    const uint32_t holes[] = {0x24, 0x28, 0x40, 0xFC};
    const struct reg list[] = {
        {"CODE_SCRUB_ADDR", DWK_CODE_SCRUB_ADDR, RO, 0, ALL_ONES, 0},
        {"CODE_ECC_SINGLE", DWK_CODE_ECC_SINGLE, RO, 0, ALL_ONES, 0},
        {"CODE_ECC_SINGLE_ADDR", DWK_CODE_ECC_SINGLE_ADDR, RO, 0, ALL_ONES, 0},
        {"CODE_ECC_DOUBLE", DWK_CODE_ECC_DOUBLE, RO, 0, ALL_ONES, 0},
        {"CODE_ECC_DOUBLE_ADDR", DWK_CODE_ECC_DOUBLE_ADDR, RO, 0, ALL_ONES, 0},
        {"CODE_UNDERRUN", DWK_CODE_UNDERRUN, RO, 0, ALL_ONES, 0},
        {"CODE_SCRUB", DWK_CODE_SCRUB, RW, 0, ALL_ONES, DWK_CODE_SCRUB_MASK},
    };

    if (tb_cycles() < READY_CYCLE + 200) {
        tb_wait(READY_CYCLE + 200 - tb_cycles());
    }
    for (int band = 0; band < bands; band++) {
        uint32_t control = DWK_CODE_CTRL_BASE(band);
        uint32_t window = DWK_CODE_RAM_BASE(band);
        uint32_t words[4];
        uint32_t low[4];
        uint32_t high[4];
        uint32_t scrubbed;

        note("band %d: code SRAM control and window", band);
        expect_read("CODE_STATUS", control + DWK_CODE_STATUS, DWK_CODE_STATUS_READY, ALL_ONES,
                    0, FORWARDED);
        expect_write("CODE_STATUS", control + DWK_CODE_STATUS, ALL_ONES, 0xF, 1, FORWARDED);
        check_list(list, sizeof list / sizeof list[0], control, FORWARDED);
        expect_read("CODE_CLEAR", control + DWK_CODE_CLEAR, 0, 0, 0, FORWARDED);
        expect_write("CODE_CLEAR", control + DWK_CODE_CLEAR,
                     DWK_CODE_CLEAR_SINGLE | DWK_CODE_CLEAR_DOUBLE | DWK_CODE_CLEAR_UNDERRUN, 0xF,
                     0, FORWARDED);
        for (unsigned index = 0; index < sizeof holes / sizeof holes[0]; index++) {
            check_unmapped("code control hole", control + holes[index]);
        }

        /* Cleared words, then words written as low and high halves */
        words[0] = 0;
        words[1] = DWK_CODE_WORDS - 1;
        words[2] = 1 + next_random() % (DWK_CODE_WORDS - 2);
        words[3] = 1 + next_random() % (DWK_CODE_WORDS - 2);
        if (words[3] == words[2]) {
            words[3] = words[2] ^ 1;
        }
        for (int index = 0; index < 4; index++) {
            check_code_word("code word after the clear", window, words[index], 0, 0);
        }

        /* Each band holds its own low half, zero after reset */
        expect_write("CODE_HIGH", window + DWK_CODE_HIGH(words[3]), 0x13579BDFu, 0xF, 0,
                     FORWARDED);
        check_code_word("high half alone", window, words[3], 0, 0x13579BDFu);
        for (int index = 0; index < 4; index++) {
            low[index] = next_random();
            high[index] = next_random();
            expect_write("CODE_LOW", window + DWK_CODE_LOW(words[index]), low[index], 0xF, 0,
                         FORWARDED);
            expect_write("CODE_HIGH", window + DWK_CODE_HIGH(words[index]), high[index], 0xF, 0,
                         FORWARDED);
        }
        for (int index = 0; index < 4; index++) {
            check_code_word("code word", window, words[index], low[index], high[index]);
        }

        /* The high half takes the held low half, whatever word it was written to */
        expect_write("CODE_LOW", window + DWK_CODE_LOW(words[2]), 0xA5A5A5A5u, 0xF, 0, FORWARDED);
        expect_write("CODE_HIGH", window + DWK_CODE_HIGH(words[3]), 0x5A5A5A5Au, 0xF, 0,
                     FORWARDED);
        check_code_word("held low half", window, words[2], low[2], high[2]);
        check_code_word("held low half", window, words[3], 0xA5A5A5A5u, 0x5A5A5A5Au);

        /* Partial writes are refused and change nothing */
        expect_write("CODE_LOW", window + DWK_CODE_LOW(words[1]), 0x11111111u, 0x3, 1, FORWARDED);
        expect_write("CODE_HIGH", window + DWK_CODE_HIGH(words[1]), 0x22222222u, 0x8, 1,
                     FORWARDED);
        check_code_word("after partial writes", window, words[1], low[1], high[1]);

        /* The scrubber walks the words and finds no error */
        expect_write("CODE_SCRUB", control + DWK_CODE_SCRUB, 8, 0xF, 0, FORWARDED);
        tb_wait(400);
        expect_write("CODE_SCRUB", control + DWK_CODE_SCRUB, 0, 0xF, 0, FORWARDED);
        scrubbed = read_value(control + DWK_CODE_SCRUB_ADDR, FORWARDED);
        if (scrubbed < 20 || scrubbed > 60) {
            fail("band %d: CODE_SCRUB_ADDR %u after about 400 cycles at 8, expected near 50",
                 band, scrubbed);
        }
        expect_read("CODE_ECC_SINGLE", control + DWK_CODE_ECC_SINGLE, 0, ALL_ONES, 0,
                    FORWARDED);
        expect_read("CODE_ECC_DOUBLE", control + DWK_CODE_ECC_DOUBLE, 0, ALL_ONES, 0,
                    FORWARDED);

        /* Restore the cleared words */
        for (int index = 0; index < 4; index++) {
            expect_write("CODE_LOW", window + DWK_CODE_LOW(words[index]), 0, 0xF, 0, FORWARDED);
            expect_write("CODE_HIGH", window + DWK_CODE_HIGH(words[index]), 0, 0xF, 0,
                         FORWARDED);
        }
    }

    /* Build S: band 1 of both blocks; build D: past the last window */
    if (bands == 1) {
        check_unmapped("CODE_STATUS of band 1", DWK_CODE_CTRL_BASE(1) + DWK_CODE_STATUS);
        check_unmapped("CODE_SCRUB of band 1", DWK_CODE_CTRL_BASE(1) + DWK_CODE_SCRUB);
        check_unmapped("CODE_LOW of band 1", DWK_CODE_RAM_BASE(1) + DWK_CODE_LOW(0));
        check_unmapped("CODE_HIGH of band 1", DWK_CODE_RAM_BASE(1) + DWK_CODE_HIGH(4095));
    }
    check_unmapped("code control hole", DWK_CODE_CTRL_BASE(2));
    check_unmapped("code window hole", DWK_CODE_RAM_BASE(2));
    check_unmapped("code window hole", 0xFFFFCu);
    expect_read("IRQ_STATUS", DWK_GLOBAL_BASE + DWK_IRQ_STATUS, 0,
                DWK_IRQ_ECC_SINGLE | DWK_IRQ_ECC_DOUBLE | DWK_IRQ_CODE_UNDERRUN, 0, LOCAL);
}

/* ===========================================================================
 * Entry
 * =========================================================================== */
static void *run_checks(void *unused)
{
    (void)unused;
    transfers = 0;

    if (chosen_blocks & BLOCK_CODE) {
        check_code_clear();
        check_ready_edge();
    }
    if (chosen_blocks & BLOCK_CORE) {
        check_global();
        check_time();
        for (int band = 0; band < bands; band++) {
            check_band(band);
        }
        if (bands == 1) {
            check_missing_band();
        }
        check_unmapped("gap below the bands", 0x05000u);
        check_unmapped("gap below the bands", 0x0FFFCu);
        check_unmapped("gap above the bands", DWK_BAND_BASE(2));
        check_unmapped("gap above the bands", 0x3FFFCu);

        /* Last, as the strobes then move the sample count */
        tb_strobes(1);
        for (int band = 0; band < bands; band++) {
            check_commit_lock(band);
        }
        tb_strobes(0);
    }
    if (chosen_blocks & BLOCK_HIST) {
        check_hist();
    }
    if (chosen_blocks & BLOCK_ACQ) {
        check_acq();
    }
    if (chosen_blocks & BLOCK_CODE) {
        check_code();
    }
    post(COMMAND_DONE, transfers, 0, 0, 0, NULL);
    return NULL;
}

/* ===========================================================================
 * Mailbox, testbench side
 * =========================================================================== */

/* Verilator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

int regmap_start(int band_count, int blocks, int seed)
{
    pthread_t thread;
    bands = band_count;
    chosen_blocks = blocks;
    random_state = (uint32_t)seed | 1u;
    if (pthread_create(&thread, NULL, run_checks, NULL) != 0) {
        return 1;
    }
    pthread_detach(thread);
    return 0;
}

int regmap_next(int *first, int *second, int *third, int *fourth)
{
    pthread_mutex_lock(&mailbox.lock);
    while (!mailbox.posted) {
        pthread_cond_wait(&mailbox.changed, &mailbox.lock);
    }
    *first = mailbox.arguments[0];
    *second = mailbox.arguments[1];
    *third = mailbox.arguments[2];
    *fourth = mailbox.arguments[3];
    pthread_mutex_unlock(&mailbox.lock);
    return mailbox.kind;
}

const char *regmap_text(void)
{
    return mailbox.text;
}

void regmap_reply(int first, int second, int third)
{
    pthread_mutex_lock(&mailbox.lock);
    mailbox.results[0] = first;
    mailbox.results[1] = second;
    mailbox.results[2] = third;
    mailbox.posted = 0;
    pthread_cond_broadcast(&mailbox.changed);
    pthread_mutex_unlock(&mailbox.lock);
}

#ifdef __cplusplus
}
#endif
