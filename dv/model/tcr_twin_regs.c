#include <string.h>

#include "../../sw/tcr_regs.h"
#include "tcr_twin_units.h"

/* A pending bit may take this long to clear once its copy is allowed (a
   snapshot can hold the copy back by its own 16 cycles). */
#define COPY_WINDOW 40
#define SNAPSHOT_COPY_WINDOW 20

/* FIELD DECODING */
static uint32_t field_bits(const twin_zone_t *zone, int offset, int width)
{
    uint64_t value = zone->part[offset / 32];
    if (offset / 32 + 1 < TWIN_ZONE_PARTS)
        value |= (uint64_t)zone->part[offset / 32 + 1] << 32;
    value >>= offset % 32;
    return (uint32_t)(value & ((1ull << width) - 1));
}

static int field_signed(const twin_zone_t *zone, int offset, int width)
{
    int32_t value = (int32_t)field_bits(zone, offset, width);
    if (value & (1 << (width - 1)))
        value -= 1 << width;
    return value;
}

static int boundary_filter(int boundary)
{
    return boundary < 2 ? 0 : boundary < 4 ? 1 : 2;
}

void twin_fields_decode(const twin_zone_t *zone, twin_fields_t *fields)
{
    memset(fields, 0, sizeof *fields);

    fields->omega = field_bits(zone, TCR_F_OMEGA, TCR_W_OMEGA);
    fields->start_phase = field_bits(zone, TCR_F_START_PHASE, TCR_W_START_PHASE);
    fields->kp_acq = (int)field_bits(zone, TCR_F_KP_ACQ, TCR_W_LOOP_SHIFT);
    fields->ki_acq = (int)field_bits(zone, TCR_F_KI_ACQ, TCR_W_LOOP_SHIFT);
    fields->kp_trk = (int)field_bits(zone, TCR_F_KP_TRK, TCR_W_LOOP_SHIFT);
    fields->ki_trk = (int)field_bits(zone, TCR_F_KI_TRK, TCR_W_LOOP_SHIFT);
    for (int t = 0; t < 10; t++)
        fields->eq_tap[t] = field_signed(zone, TCR_F_EQ_TAP(t), TCR_W_EQ_TAP);
    fields->eq_gain = (int)field_bits(zone, TCR_F_EQ_GAIN, TCR_W_EQ_GAIN);
    fields->eq_dc = field_signed(zone, TCR_F_EQ_DC, TCR_W_EQ_DC);
    fields->slice_thr = (int)field_bits(zone, TCR_F_SLICE_THR, TCR_W_SLICE_THR);
    fields->lms_shift = (int)field_bits(zone, TCR_F_LMS_SHIFT, TCR_W_ADAPT_SHIFT);
    fields->gain_shift = (int)field_bits(zone, TCR_F_GAIN_SHIFT, TCR_W_ADAPT_SHIFT);
    fields->dc_shift = (int)field_bits(zone, TCR_F_DC_SHIFT, TCR_W_ADAPT_SHIFT);
    fields->track_delay = (int)field_bits(zone, TCR_F_TRACK_DELAY, TCR_W_TRACK_DELAY);

    for (int m = 0; m < 3; m++)
        for (int j = 0; j < 3; j++)
            fields->det_q[m][j] = field_signed(zone, TCR_F_DET_Q(m, j), TCR_W_DET_Q);
    for (int c = 0; c < 2; c++)
        for (int b = 0; b < 5; b++)
            fields->det_thr[c][b] = field_signed(zone, TCR_F_DET_THR(c, b), TCR_W_DET_THR);
    for (int i = 0; i < 5; i++)
        fields->resp[i] = field_signed(zone, TCR_F_RESP(i), TCR_W_RESP);
    for (int c = 0; c < 2; c++)
        fields->dtab[c] = field_bits(zone, TCR_F_DTAB(c), TCR_W_DTAB);
    for (int b = 0; b < 5; b++)
        fields->rel_scale[b] = (int)field_bits(zone, TCR_F_REL_SCALE(b), TCR_W_REL_SCALE);
    fields->rel_shift = (int)field_bits(zone, TCR_F_REL_SHIFT, TCR_W_REL_SHIFT);

    /* threshold table */
    for (int h = 0; h < 16; h++) {
        for (int b = 0; b < 5; b++) {
            int m = boundary_filter(b);
            int32_t sum = fields->det_thr[h & 1][b] * 128;
            for (int j = 0; j < 3; j++) {
                int32_t isi = 0;
                for (int i = 1; i + j <= 4; i++)
                    isi += ((h >> (i - 1)) & 1) ? fields->resp[i + j] : -fields->resp[i + j];
                sum += fields->det_q[m][j] * isi;
            }
            fields->threshold[h][b] = sum;
        }
    }
}

/* PENDING COMMITS */
static void apply_copy(twin_regs_t *regs, int zone)
{
    if (regs->pending & (1u << zone)) {
        regs->active[zone] = regs->shadow[zone];
        regs->pending &= ~(1u << zone);
    }
}

static void allow_copy(twin_regs_t *regs, int zone, int64_t cycle, int window)
{
    if (regs->clear_latest[zone] != TWIN_NEVER)
        return;
    if (regs->clear_earliest[zone] == TWIN_NEVER)
        regs->clear_earliest[zone] = cycle;
    regs->clear_latest[zone] = cycle + window;
}

static int zone_is_pending(const twin_regs_t *regs, int zone, int64_t cycle)
{
    if (cycle < regs->clear_earliest[zone])
        return 1;
    if (cycle > regs->clear_latest[zone])
        return 0;
    return -1;
}

static void commit(twin_regs_t *regs, int zone, int64_t cycle)
{
    int state = zone_is_pending(regs, zone, cycle);

    if (state == 1)
        return;

    /* The shadow words cannot have changed since the last commit, so copying
       now gives the same active words whenever the block makes its copy. */
    apply_copy(regs, zone);
    regs->pending |= 1u << zone;
    if (state == 0)
        regs->clear_earliest[zone] = TWIN_NEVER;
    regs->clear_latest[zone] = TWIN_NEVER;
    if (regs->in_use != zone)
        allow_copy(regs, zone, cycle + 1, COPY_WINDOW);
}

/* REGISTER PORT */
void twin_regs_reset(twin_regs_t *regs)
{
    memset(regs, 0, sizeof *regs);
    for (int z = 0; z < TWIN_ZONES; z++) {
        regs->clear_earliest[z] = -1;
        regs->clear_latest[z] = -1;
    }
    regs->in_use = -1;
    regs->sync_qual = TCR_SYNC_QUAL_RESET;
    regs->sync_acq_limit = TCR_SYNC_ACQ_LIMIT_RESET;
    regs->sync_window = TCR_SYNC_WINDOW_RESET;
    regs->erase_cfg = TCR_ERASE_CFG_RESET;
}

static int defined_address(uint32_t addr)
{
    switch (addr) {
    case TCR_ID:
    case TCR_STATUS:
    case TCR_EVT_STICKY:
    case TCR_ZONE_VALID:
    case TCR_ZONE_COMMIT:
    case TCR_SYNC_QUAL:
    case TCR_SYNC_ACQ_LIMIT:
    case TCR_SYNC_WINDOW:
    case TCR_ERASE_CFG:
    case TCR_LOOP_CFG:
    case TCR_SYNC_POS:
    case TCR_LOOP_FREQ:
    case TCR_EQ_GAIN:
    case TCR_EQ_DC:
        return 1;
    default:
        break;
    }
    if (addr >= TCR_EQ_TAP(0) && addr <= TCR_EQ_TAP(9))
        return 1;
    if (addr >= TCR_CNT_CORRECTED && addr <= TCR_CNT_ABORT)
        return 1;
    return addr >= TCR_ZONE_SHADOW && addr < TCR_ZONE_ACTIVE + 0x800u;
}

static int predicted_error(const twin_regs_t *regs, int64_t cycle, uint32_t addr)
{
    if (!defined_address(addr))
        return 1;
    if (addr >= TCR_ZONE_ACTIVE)
        return 1;
    if (addr >= TCR_ZONE_SHADOW)
        return zone_is_pending(regs, (int)((addr - TCR_ZONE_SHADOW) >> 7), cycle);
    return 0;
}

static uint32_t merge(uint32_t old, uint32_t data, int strb)
{
    uint32_t mask = 0;
    for (int i = 0; i < 4; i++)
        if (strb & (1 << i))
            mask |= 0xFFu << (8 * i);
    return (old & ~mask) | (data & mask);
}

void twin_regs_write(twin_regs_t *regs, int64_t cycle, uint32_t addr, uint32_t data, int strb,
                     int pslverr)
{
    int aligned = (addr & 3u) == 0;
    addr &= 0x3FFCu;

    if (aligned) {
        int expected = predicted_error(regs, cycle, addr);
        if (expected >= 0 && expected != (pslverr != 0))
            regs->pslverr_mismatches++;
    }
    if (pslverr)
        return;

    switch (addr) {
    case TCR_ZONE_VALID:
        regs->zone_valid = merge(regs->zone_valid, data, strb) & 0xFFFFu;
        return;
    case TCR_ZONE_COMMIT:
        for (int z = 0; z < TWIN_ZONES; z++)
            if (data & (1u << z))
                commit(regs, z, cycle);
        return;
    case TCR_SYNC_QUAL:
        regs->sync_qual = merge(regs->sync_qual, data, strb) & 0xFFu;
        return;
    case TCR_SYNC_ACQ_LIMIT:
        regs->sync_acq_limit = merge(regs->sync_acq_limit, data, strb) & 0xFFFFu;
        return;
    case TCR_SYNC_WINDOW:
        regs->sync_window = merge(regs->sync_window, data, strb) & 0xFFFFu;
        return;
    case TCR_ERASE_CFG:
        regs->erase_cfg = merge(regs->erase_cfg, data, strb) & 0x3FFFu;
        return;
    case TCR_LOOP_CFG:
        regs->loop_cfg = merge(regs->loop_cfg, data, strb) & 0xFu;
        return;
    case TCR_TAP_CTRL:
        regs->tap_ctrl = merge(regs->tap_ctrl, data, strb) & TCR_TAP_ENABLE;
        return;
    default:
        break;
    }

    if (addr >= TCR_ZONE_SHADOW && addr < TCR_ZONE_ACTIVE) {
        int zone = (int)((addr - TCR_ZONE_SHADOW) >> 7);
        int part = (int)((addr >> 2) & 31u);

        /* The block took the write, so its copy has been made by now. */
        apply_copy(regs, zone);
        regs->clear_earliest[zone] = -1;
        regs->clear_latest[zone] = -1;
        regs->shadow[zone].part[part] = merge(regs->shadow[zone].part[part], data, strb);
    }
}

/* SNAPSHOTS */
int twin_regs_snapshot(twin_regs_t *regs, int64_t cycle, int zone, twin_fields_t *fields)
{
    if (!(regs->zone_valid & (1u << zone)))
        return 0;

    if (regs->in_use >= 0 && regs->in_use != zone)
        allow_copy(regs, regs->in_use, cycle, COPY_WINDOW);
    regs->in_use = zone;

    apply_copy(regs, zone);
    if (zone_is_pending(regs, zone, cycle) != 0) {
        if (regs->clear_earliest[zone] > cycle)
            regs->clear_earliest[zone] = cycle;
        if (regs->clear_latest[zone] == TWIN_NEVER || regs->clear_latest[zone] < cycle + SNAPSHOT_COPY_WINDOW)
            regs->clear_latest[zone] = cycle + SNAPSHOT_COPY_WINDOW;
    }
    twin_fields_decode(&regs->active[zone], fields);
    return 1;
}

void twin_regs_release(twin_regs_t *regs, int64_t cycle)
{
    if (regs->in_use >= 0)
        allow_copy(regs, regs->in_use, cycle, COPY_WINDOW);
    regs->in_use = -1;
}
