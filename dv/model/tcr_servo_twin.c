#include <stdint.h>
#include <string.h>

#include "tcr_servo_model.h"

/* PORT TIMING */
#define GRID_LATENCY 24
#define SAM_LATENCY 8
#define END_LEAD 5
#define RESULT_LATENCY 48
#define RESTART_LOW 4

/* PHASE AND FIELD */
#define PHASE_MASK 0xFFFFFFFFFull /* 36 bits, cells modulo 4,096 */
#define CELL (1ull << 24)
#define HALF_CELL (1ull << 23)
#define BIT_MASK ((1ull << 25) - 1)
#define DELTA_MASK ((1ull << 26) - 1)
#define SAM_BITS 16
#define GRAY_BITS 31
#define GRAY_END 63
#define BURSTS 4
#define QUEUE 4
#define FREQ_MIN (1u << 20)
#define FREQ_MAX (1u << 22)

/* REGISTER MAP */
#define A_ID 0x000
#define A_CTRL 0x004
#define A_STATUS 0x008
#define A_PERIOD_EST 0x00C
#define A_FORMAT 0x010
#define A_SAM 0x014
#define A_QUAL 0x018
#define A_WINDOW 0x01C
#define A_GATE_LEAD 0x020
#define A_EVENTS 0x024
#define A_TB_LO 0x028
#define A_TB_HI 0x02C
#define A_COUNTER 0x030
#define A_RESULT 0x080
#define A_ZONE 0x100
#define COUNTERS 5
#define RESULT_WORDS 9
#define ZONES 16

#define SERVO_ID 0x54435356u
#define SR_FORMAT 0x00082010u
#define SR_SAM 0x0100F1A4u
#define SR_QUAL 0x40141F40u
#define SR_WINDOW 0x04003080u
#define SR_GATE_LEAD 0x00000800u
#define SR_ZONE_FREQ 0x00200000u
#define SR_ZONE_PERIOD 0x007D0000u

enum { MODE_IDLE, MODE_SEARCH, MODE_TRACK };
enum { BITS_OFF, BITS_SAM, BITS_GRAY, BITS_DONE };
enum { CNT_WEDGES, CNT_SAMS, CNT_MISSES, CNT_PARITY, CNT_LOST };
enum {
    EV_SAM_FOUND = 1 << 0,
    EV_RESULT = 1 << 1,
    EV_MISS = 1 << 2,
    EV_LOST = 1 << 3,
    EV_SEARCH_TIMEOUT = 1 << 4,
    EV_LATE_GATE = 1 << 5,
    EV_ZONE_CHANGE = 1 << 6
};

static const int quarter_cosine[17] = {127, 126, 125, 122, 117, 112, 106, 98, 90,
                                       81,  71,  60,  49,  37,  25,  12,  0};

static const int atan_table[16] = {8192, 4836, 2555, 1297, 651, 326, 163, 81,
                                   41,   20,   10,   5,    3,    1,   1,   0};

typedef struct {
    uint32_t freq;
    uint32_t period;
    int zone;
    int pad, burst, gap;
    uint32_t pattern;
    uint32_t wedge_count;
    uint32_t qual_thr;
    int qual_count, sam_errors, sam_search;
    int64_t sam_tol;
    int miss_limit;
    int64_t search_limit;
    int64_t gate_lead;
} config_t;

typedef struct {
    int found, coasted, lost, zone_change, restart, parity_err, wedge_mismatch, zero_den;
    int mode, zone;
    uint32_t track, wedge, rel_min;
    uint32_t amp[BURSTS];
    int32_t n, q, pes_n, pes_q;
    uint32_t anchor, interval;
} result_t;

typedef struct {
    int active; /* gate high */
    int mode;   /* mode at the rise */
    int64_t rise;
    int64_t t0;
    config_t cfg;

    /* qualification and grid */
    int64_t block_i, block_q, prev_i, prev_q;
    int run;
    int grid;
    int64_t grid_clock;
    uint64_t delta;
    int search_end;

    /* bit windows */
    int bits;
    int in_window;
    int64_t sum;
    int64_t mark;
    uint64_t mark_r;
    int count;
    uint32_t shift;
    int gray[GRAY_BITS];
    int gray_count;
    uint32_t rel_min;

    /* anchor or miss */
    int found, missed, lost;
    int64_t anchor, decided;
    int64_t pred_floor, close_clock, coast_start;

    /* bursts */
    int placed;
    uint64_t p_ref;
    int64_t first, last, end_clock;
    int64_t low[BURSTS], high[BURSTS];
    int64_t sum_i[BURSTS], sum_q[BURSTS];

    /* result fields */
    int zone_change, restart, parity_err, mismatch;
    uint32_t track, number, expected, interval;
} wedge_t;

static struct {
    int64_t clock;

    /* registers */
    int enable;
    uint32_t format, sam, qual, window, gate_lead;
    uint32_t zone_freq[ZONES], zone_period[ZONES];
    uint32_t sticky, tb_hi;
    uint32_t counter[COUNTERS];
    uint32_t step[COUNTERS]; /* increments of this clock */
    result_t last, hold;

    /* sequencer */
    int mode;
    int entry_mode;
    int64_t entry_clock;
    int prev_zone;
    int64_t rise_clock;
    int rise_mode, rise_late;
    config_t next_cfg;
    int64_t zone_event, timeout_event;
    uint32_t period;
    int64_t pred;
    int misses, held, prev_found;
    uint32_t expected;
    int64_t prev_anchor;
    wedge_t wedge;
    int64_t queue_clock[QUEUE];
    result_t queue[QUEUE];

    /* outputs */
    int gate, valid;
    uint32_t events;
    result_t out;
    uint32_t prdata;
    int pslverr;
} sv;

/* ARITHMETIC */
static int64_t shift_right(int64_t value, int shift)
{
    return value >= 0 ? value >> shift : -((-value - 1) >> shift) - 1;
}

static int64_t floor_div(int64_t num, int64_t den)
{
    int64_t q = num / den;
    if (num % den != 0 && ((num < 0) != (den < 0)))
        q--;
    return q;
}

static int64_t wrap(int64_t value, int width)
{
    uint64_t mask = (1ull << width) - 1;
    uint64_t bits = (uint64_t)value & mask;
    return (bits & (1ull << (width - 1))) ? (int64_t)(bits | ~mask) : (int64_t)bits;
}

static int64_t saturate(int64_t value, int width)
{
    int64_t top = (1ll << (width - 1)) - 1;
    return value > top ? top : value < -top - 1 ? -top - 1 : value;
}

static int64_t magnitude(int64_t value)
{
    return value < 0 ? -value : value;
}

static int cosine(int address)
{
    address &= 63;
    if (address <= 16)
        return quarter_cosine[address];
    if (address <= 32)
        return -quarter_cosine[32 - address];
    if (address <= 48)
        return -quarter_cosine[address - 32];
    return quarter_cosine[64 - address];
}

static int sine(int address)
{
    return cosine(address - 16);
}

static void cordic(int64_t x0, int64_t y0, int64_t *mag, uint32_t *angle)
{
    int64_t x = x0, y = y0;
    uint32_t z = 0;

    if (x0 < 0) {
        x = -x0;
        y = -y0;
        z = 32768;
    }

    for (int i = 0; i < 16; i++) {
        int64_t xs = shift_right(x, i), ys = shift_right(y, i);
        if (y >= 0) {
            x = wrap(x + ys, 22);
            y = wrap(y - xs, 22);
            z += atan_table[i];
        } else {
            x = wrap(x - ys, 22);
            y = wrap(y + xs, 22);
            z -= atan_table[i];
        }
        z &= 0xFFFF;
    }

    *mag = x;
    *angle = z;
}

static int popcount16(uint32_t value)
{
    int n = 0;
    for (value &= 0xFFFF; value; value &= value - 1)
        n++;
    return n;
}

/* REGISTERS */
static void count(int which)
{
    sv.step[which]++;
}

static void update_counters(void)
{
    for (int i = 0; i < COUNTERS; i++) {
        uint64_t sum = (uint64_t)sv.counter[i] + sv.step[i];
        sv.counter[i] = sum > 0xFFFFFFFFu ? 0xFFFFFFFFu : (uint32_t)sum;
        sv.step[i] = 0;
    }
}

static config_t take_config(int zone)
{
    config_t c;
    int burst;

    zone &= ZONES - 1;
    c.zone = zone;
    c.freq = sv.zone_freq[zone] & 0xFFFFFF;
    c.freq = c.freq < FREQ_MIN ? FREQ_MIN : c.freq > FREQ_MAX ? FREQ_MAX : c.freq;
    c.period = sv.zone_period[zone] & 0xFFFFFFF;
    c.pad = sv.format & 0xFF;
    burst = (sv.format >> 8) & 0xFF;
    c.burst = burst < 8 ? 8 : burst & 0xFC;
    c.gap = (sv.format >> 16) & 0xFF;
    c.pattern = sv.sam & 0xFFFF;
    c.wedge_count = (sv.sam >> 16) & 0x3FF;
    if (c.wedge_count == 0)
        c.wedge_count = 1024;
    c.qual_thr = sv.qual & 0xFFFF;
    c.qual_count = (sv.qual >> 16) & 0xF;
    c.qual_count = c.qual_count < 2 ? 2 : c.qual_count > 8 ? 8 : c.qual_count;
    c.sam_errors = (sv.qual >> 20) & 3;
    if (c.sam_errors == 3)
        c.sam_errors = 2;
    c.sam_search = (sv.qual >> 24) & 0xFF;
    if (c.sam_search == 0)
        c.sam_search = 1;
    c.sam_tol = sv.window & 0xFFF;
    c.miss_limit = (sv.window >> 12) & 0xF;
    if (c.miss_limit == 0)
        c.miss_limit = 1;
    c.search_limit = (sv.window >> 16) & 0xFFFF;
    c.gate_lead = sv.gate_lead & 0xFFFFF;
    return c;
}

static uint32_t result_word(const result_t *r, int word)
{
    switch (word) {
    case 0:
        return (uint32_t)r->found | (uint32_t)r->coasted << 1 | (uint32_t)r->lost << 2 |
               (uint32_t)r->zone_change << 3 | (uint32_t)r->restart << 4 |
               (uint32_t)r->parity_err << 5 | (uint32_t)r->wedge_mismatch << 6 |
               (uint32_t)r->zero_den << 7 | (uint32_t)r->mode << 8 | (uint32_t)r->zone << 10 |
               r->rel_min << 16;
    case 1:
        return r->track | r->wedge << 20;
    case 2:
        return r->amp[0] | r->amp[1] << 16;
    case 3:
        return r->amp[2] | r->amp[3] << 16;
    case 4:
        return (uint32_t)r->n;
    case 5:
        return (uint32_t)r->q;
    case 6:
        return ((uint32_t)r->pes_n & 0xFFFF) | ((uint32_t)r->pes_q & 0xFFFF) << 16;
    case 7:
        return r->anchor;
    default:
        return r->interval;
    }
}

static int defined_address(int addr)
{
    if (addr & 3)
        return 0;
    return addr <= A_COUNTER + 4 * (COUNTERS - 1) ||
           (addr >= A_RESULT && addr < A_RESULT + 4 * RESULT_WORDS) ||
           (addr >= A_ZONE && addr < A_ZONE + 8 * ZONES);
}

/* The expected wedge number field keeps its last value while none is held. */
static uint32_t status_word(void)
{
    return (uint32_t)sv.mode | (uint32_t)sv.gate << 2 | (uint32_t)sv.misses << 4 |
           (uint32_t)sv.held << 8 | (sv.expected & 0x3FF) << 16;
}

static uint32_t read_register(int addr)
{
    if (addr >= A_ZONE) {
        int zone = (addr - A_ZONE) >> 3;
        return (addr & 4) ? sv.zone_period[zone] : sv.zone_freq[zone];
    }
    if (addr >= A_RESULT) {
        int word = (addr - A_RESULT) >> 2;
        if (word == 0) {
            sv.hold = sv.last;
            return result_word(&sv.last, 0);
        }
        return result_word(&sv.hold, word);
    }
    if (addr >= A_COUNTER)
        return sv.counter[(addr - A_COUNTER) >> 2];

    switch (addr) {
    case A_ID:
        return SERVO_ID;
    case A_CTRL:
        return (uint32_t)sv.enable;
    case A_STATUS:
        return status_word();
    case A_PERIOD_EST:
        return sv.period;
    case A_FORMAT:
        return sv.format;
    case A_SAM:
        return sv.sam;
    case A_QUAL:
        return sv.qual;
    case A_WINDOW:
        return sv.window;
    case A_GATE_LEAD:
        return sv.gate_lead;
    case A_EVENTS:
        return sv.sticky;
    case A_TB_LO: {
        uint64_t tb = ((uint64_t)sv.clock * 8) & 0xFFFFFFFFFFull;
        sv.tb_hi = (uint32_t)(tb >> 32);
        return (uint32_t)tb;
    }
    default:
        return sv.tb_hi;
    }
}

static void masked_write(uint32_t *reg, uint32_t data, int strb, uint32_t mask)
{
    uint32_t bytes = 0;
    for (int i = 0; i < 4; i++)
        if (strb >> i & 1)
            bytes |= 0xFFu << (8 * i);
    *reg = ((*reg & ~bytes) | (data & bytes)) & mask;
}

static void write_register(int addr, uint32_t data, int strb)
{
    if (addr >= A_ZONE) {
        int zone = (addr - A_ZONE) >> 3;
        if (addr & 4)
            masked_write(&sv.zone_period[zone], data, strb, 0x0FFFFFFF);
        else
            masked_write(&sv.zone_freq[zone], data, strb, 0x00FFFFFF);
        return;
    }
    if (addr >= A_RESULT)
        return;
    if (addr >= A_COUNTER) {
        sv.counter[(addr - A_COUNTER) >> 2] = 0;
        sv.step[(addr - A_COUNTER) >> 2] = 0;
        return;
    }

    switch (addr) {
    case A_CTRL:
        sv.enable = data & 1;
        break;
    case A_FORMAT:
        masked_write(&sv.format, data, strb, 0x00FFFFFF);
        break;
    case A_SAM:
        masked_write(&sv.sam, data, strb, 0x03FFFFFF);
        break;
    case A_QUAL:
        masked_write(&sv.qual, data, strb, 0xFF3FFFFF);
        break;
    case A_WINDOW:
        masked_write(&sv.window, data, strb, 0xFFFFFFFF);
        break;
    case A_GATE_LEAD:
        masked_write(&sv.gate_lead, data, strb, 0x000FFFFF);
        break;
    case A_EVENTS:
        sv.sticky &= ~data;
        break;
    default:
        break;
    }
}

/* PHASE */
static uint64_t phase(const wedge_t *w, int64_t t)
{
    return ((uint64_t)(t - w->t0) * w->cfg.freq) & PHASE_MASK;
}

static uint64_t bit_offset(const wedge_t *w, uint64_t p)
{
    return (p - w->delta + HALF_CELL) & BIT_MASK;
}

/* BURSTS */
static void place_bursts(wedge_t *w, int64_t ref, int64_t w_ref, uint64_t p_ref, int64_t clock)
{
    int64_t stride = w->cfg.burst + w->cfg.gap;
    int64_t start_clock = clock + SAM_LATENCY;

    w->placed = 1;
    w->p_ref = p_ref;
    w->first = start_clock * 8;
    for (int i = 0; i < BURSTS; i++) {
        int64_t start = GRAY_END + w->cfg.pad + i * stride;
        w->low[i] = (start + 2) * (int64_t)CELL;
        w->high[i] = (start + w->cfg.burst - 2) * (int64_t)CELL;
        w->sum_i[i] = 0;
        w->sum_q[i] = 0;
    }
    w->last = ref + floor_div(w->high[BURSTS - 1] - 1 - w_ref, (int64_t)w->cfg.freq);
    w->end_clock = floor_div(w->last, 8);

    /* Burst D ends before clock X + END_LEAD only outside the field limits,
       and the wedge then ends in clock X + END_LEAD. */
    if (w->end_clock < start_clock + END_LEAD)
        w->end_clock = start_clock + END_LEAD;
}

/* Samples before clock X are never summed, so the bursts need only the
   samples of the current clock. */
static void run_bursts(wedge_t *w, int64_t clock, const int *x)
{
    for (int lane = 0; lane < 8; lane++) {
        int64_t t = clock * 8 + lane;
        uint64_t p = phase(w, t);
        int64_t wp = wrap((int64_t)((p - w->p_ref) & PHASE_MASK), 36);
        int a = (int)(p >> 20) & 63;

        if (t < w->first || t > w->last)
            continue;
        for (int i = 0; i < BURSTS; i++) {
            if (wp >= w->low[i] && wp < w->high[i]) {
                w->sum_i[i] = wrap(w->sum_i[i] + x[lane] * cosine(a), 27);
                w->sum_q[i] = wrap(w->sum_q[i] + x[lane] * sine(a), 27);
            }
        }
    }
}

/* BITS */
static uint32_t next_expected(uint32_t expected, uint32_t wedge_count)
{
    /* A loaded number at or above WEDGE_COUNT is kept, and its successor is 0. */
    return expected + 1 >= wedge_count ? 0 : expected + 1;
}

static void gray_done(wedge_t *w)
{
    int parity = 0;
    uint32_t binary = (uint32_t)w->gray[0];

    w->track = binary;
    for (int i = 1; i < 20; i++) {
        binary ^= (uint32_t)w->gray[i];
        w->track = (w->track << 1) | binary;
    }
    w->number = 0;
    for (int i = 20; i < 30; i++)
        w->number = (w->number << 1) | (uint32_t)w->gray[i];
    for (int i = 0; i < GRAY_BITS; i++)
        parity ^= w->gray[i];
    w->parity_err = parity;

    /* E is advanced, loaded and checked in the clock of the last Gray bit */
    if (w->mode == MODE_TRACK && sv.held)
        sv.expected = next_expected(sv.expected, w->cfg.wedge_count);
    if (!parity) {
        if (!sv.held) {
            sv.expected = w->number;
            sv.held = 1;
        } else {
            w->mismatch = w->number != sv.expected;
        }
    }
}

static void sam_found(wedge_t *w, int64_t clock)
{
    uint64_t p = phase(w, w->mark);
    uint64_t p_ref = (p - w->mark_r + HALF_CELL) & PHASE_MASK;

    w->found = 1;
    w->anchor = w->mark;
    w->decided = clock;
    w->bits = BITS_GRAY;
    w->gray_count = 0;
    w->rel_min = 255;
    place_bursts(w, w->mark, (int64_t)w->mark_r - (int64_t)HALF_CELL, p_ref, clock);
}

static void decide(wedge_t *w, int64_t clock)
{
    int bit = w->sum > 0;
    uint32_t rel = (uint32_t)(magnitude(w->sum) > 255 ? 255 : magnitude(w->sum));

    if (w->bits == BITS_SAM) {
        int match;
        w->count++;
        w->shift = ((w->shift << 1) | (uint32_t)bit) & 0xFFFF;
        if (w->count < SAM_BITS)
            return;
        match = popcount16(w->shift ^ w->cfg.pattern) <= w->cfg.sam_errors;
        if (w->mode == MODE_SEARCH) {
            if (match) {
                sam_found(w, clock);
            } else if (w->count >= SAM_BITS - 1 + w->cfg.sam_search) {
                w->search_end = 1;
                w->bits = BITS_OFF;
            }
        } else if (match && clock <= w->close_clock &&
                   magnitude(w->mark - w->pred_floor) <= w->cfg.sam_tol) {
            sam_found(w, clock);
        }
    } else if (w->bits == BITS_GRAY) {
        w->gray[w->gray_count++] = bit;
        if (rel < w->rel_min)
            w->rel_min = rel;
        if (w->gray_count == GRAY_BITS) {
            w->bits = BITS_DONE;
            gray_done(w);
        }
    }
}

/* QUALIFICATION */
static void set_grid(wedge_t *w, int64_t clock)
{
    int64_t vi = saturate(shift_right(w->prev_i + w->block_i, 4), 20);
    int64_t vq = saturate(shift_right(w->prev_q + w->block_q, 4), 20);
    int64_t mag;
    uint32_t angle;

    cordic(vi, vq, &mag, &angle);
    w->delta = ((uint64_t)angle << 10) & DELTA_MASK;
    w->grid = 1;
    w->grid_clock = clock + GRID_LATENCY;
    w->bits = BITS_SAM;
    w->in_window = 0;
    w->count = 0;
    w->shift = 0;
}

static void block_end(wedge_t *w, int64_t clock)
{
    if (!w->grid) {
        int64_t ai = magnitude(w->block_i), aq = magnitude(w->block_q);
        int64_t mx = ai > aq ? ai : aq, mn = ai > aq ? aq : ai;
        int64_t est = mx + (mn >> 1);
        int64_t e16 = est >> 6 > 65535 ? 65535 : est >> 6;
        int64_t f16 = w->cfg.freq >> 6 > 65535 ? 65535 : w->cfg.freq >> 6;
        int64_t level = (e16 * f16) >> 12;

        w->run = level >= (int64_t)w->cfg.qual_thr ? w->run + 1 : 0;
        if (w->run >= w->cfg.qual_count)
            set_grid(w, clock);
    }
    w->prev_i = w->block_i;
    w->prev_q = w->block_q;
    w->block_i = 0;
    w->block_q = 0;
}

static void take_sample(wedge_t *w, int64_t t, int x, int64_t clock)
{
    uint64_t f = w->cfg.freq;
    uint64_t p = phase(w, t);
    int a = (int)(p >> 20) & 63;

    w->block_i = wrap(w->block_i + x * cosine(a), 23);
    w->block_q = wrap(w->block_q + x * sine(a), 23);

    if (w->grid && clock >= w->grid_clock &&
        (w->bits == BITS_SAM || w->bits == BITS_GRAY)) {
        uint64_t r = bit_offset(w, p);
        if (r < CELL) {
            if (bit_offset(w, p - f) >= CELL) {
                w->in_window = t >= w->grid_clock * 8;
                w->sum = 0;
                w->mark = -1;
            }
            if (w->in_window) {
                w->sum += x;
                if (r >= HALF_CELL && w->mark < 0) {
                    w->mark = t;
                    w->mark_r = r;
                }
                if (bit_offset(w, p + f) >= CELL) {
                    w->in_window = 0;
                    if (w->mark < 0) {
                        w->mark = t;
                        w->mark_r = r;
                    }
                    decide(w, clock);
                }
            }
        }
    }

    if ((((p + f) & PHASE_MASK) >> 28) != (p >> 28))
        block_end(w, clock);
}

/* SEQUENCER */
static void start_wedge(int64_t clock)
{
    wedge_t *w = &sv.wedge;

    memset(w, 0, sizeof *w);
    w->active = 1;
    w->mode = sv.rise_mode;
    w->rise = clock;
    w->t0 = clock * 8;
    w->cfg = sv.next_cfg;
    w->bits = BITS_OFF;

    if (w->mode == MODE_TRACK) {
        w->pred_floor = sv.pred >> 8;
        w->close_clock = floor_div(w->pred_floor + w->cfg.sam_tol + 16, 8);
        if (w->close_clock < clock)
            w->close_clock = clock;
        w->coast_start = w->pred_floor > w->t0 ? w->pred_floor : w->t0;
    }
    if (sv.rise_late)
        sv.events |= EV_LATE_GATE;
    sv.rise_clock = -1;
}

static void restart(int64_t clock)
{
    if (sv.mode == MODE_SEARCH)
        sv.wedge.active = 0;
    sv.rise_clock = clock + RESTART_LOW + 1;
    sv.rise_mode = MODE_SEARCH;
    sv.rise_late = 0;
    if (sv.mode != MODE_SEARCH) {
        sv.entry_mode = MODE_SEARCH;
        sv.entry_clock = clock + 1;
    }
}

/* T, P, the miss count and E of a missed wedge change with the event, so
   STATUS and PERIOD_EST follow evt_sam_found and evt_miss. */
static void sam_event(wedge_t *w)
{
    sv.events |= EV_SAM_FOUND;
    count(CNT_SAMS);

    if (w->mode == MODE_SEARCH) {
        sv.mode = MODE_TRACK;
        sv.period = w->cfg.period;
        w->interval = 0;
    } else if (sv.prev_found) {
        int64_t interval = w->anchor - sv.prev_anchor;
        w->interval = (uint32_t)interval;
        sv.period = (uint32_t)(interval << 8) & 0x0FFFFFFF; /* wraps to PERIOD_W */
    } else {
        w->interval = 0;
    }

    sv.misses = 0;
    sv.pred = w->anchor * 256 + sv.period;
    sv.prev_anchor = w->anchor;
    sv.prev_found = 1;
}

static void miss_event(wedge_t *w)
{
    sv.events |= EV_MISS;
    count(CNT_MISSES);
    if (w->lost) {
        sv.events |= EV_LOST;
        count(CNT_LOST);
    }
    if (sv.misses < 15)
        sv.misses++;

    if (sv.held)
        sv.expected = next_expected(sv.expected, w->cfg.wedge_count);
    w->expected = sv.held ? sv.expected : 0;
    sv.pred += sv.period;
    sv.prev_found = 0;
}

static void end_wedge(wedge_t *w, int64_t clock)
{
    result_t r;
    int64_t den;
    int slot;

    memset(&r, 0, sizeof r);
    r.found = w->found;
    r.coasted = w->missed;
    r.lost = w->lost;
    r.zone_change = w->zone_change;
    r.restart = w->restart;
    r.mode = w->mode;
    r.zone = w->cfg.zone;
    if (w->found) {
        r.parity_err = w->parity_err;
        r.wedge_mismatch = w->mismatch;
        r.track = w->track;
        r.wedge = w->number;
        r.rel_min = w->rel_min;
        r.anchor = (uint32_t)w->anchor;
        r.interval = w->interval;
    } else {
        r.wedge = w->expected;
        r.anchor = (uint32_t)w->pred_floor;
    }

    for (int i = 0; i < BURSTS; i++) {
        int64_t mag;
        uint32_t angle;
        cordic(saturate(shift_right(w->sum_i[i], 6), 20), saturate(shift_right(w->sum_q[i], 6), 20),
               &mag, &angle);
        mag = shift_right(mag, 5);
        r.amp[i] = (uint32_t)(mag < 0 ? 0 : mag > 65535 ? 65535 : mag);
    }
    r.n = (int32_t)r.amp[0] - (int32_t)r.amp[1];
    r.q = (int32_t)r.amp[2] - (int32_t)r.amp[3];

    den = (int64_t)r.amp[0] + r.amp[1];
    if (den == 0)
        r.zero_den = 1;
    else
        r.pes_n = (int32_t)((r.n < 0 ? -1 : 1) * ((magnitude(r.n) << 14) / den));
    den = (int64_t)r.amp[2] + r.amp[3];
    if (den == 0)
        r.zero_den = 1;
    else
        r.pes_q = (int32_t)((r.q < 0 ? -1 : 1) * ((magnitude(r.q) << 14) / den));

    for (slot = 0; slot < QUEUE - 1 && sv.queue_clock[slot] >= 0; slot++)
        ;
    sv.queue_clock[slot] = clock + RESULT_LATENCY;
    sv.queue[slot] = r;

    w->active = 0;
    if (w->lost || w->zone_change || w->restart) {
        restart(clock);
    } else {
        int64_t fall = clock + 1;
        int64_t target = (sv.pred >> 8) - w->cfg.gate_lead;
        int64_t earliest = fall + RESTART_LOW;
        sv.rise_mode = MODE_TRACK;
        sv.rise_late = earliest * 8 > target;
        sv.rise_clock = sv.rise_late ? earliest : floor_div(target, 8);
    }
}

static void drop_all(void)
{
    sv.wedge.active = 0;
    sv.rise_clock = -1;
    sv.zone_event = -1;
    sv.timeout_event = -1;
    for (int i = 0; i < QUEUE; i++)
        sv.queue_clock[i] = -1;
}

/* INTERFACE */
void tcr_sv_twin_reset(void)
{
    memset(&sv, 0, sizeof sv);
    sv.format = SR_FORMAT;
    sv.sam = SR_SAM;
    sv.qual = SR_QUAL;
    sv.window = SR_WINDOW;
    sv.gate_lead = SR_GATE_LEAD;
    for (int z = 0; z < ZONES; z++) {
        sv.zone_freq[z] = SR_ZONE_FREQ;
        sv.zone_period[z] = SR_ZONE_PERIOD;
    }
    sv.mode = MODE_IDLE;
    sv.entry_clock = -1;
    drop_all();
}

void tcr_sv_twin_clock(uint64_t adc, int zone_sel, int access, int write, int addr, uint32_t wdata,
                       int strb)
{
    wedge_t *w = &sv.wedge;
    int64_t k = sv.clock;
    int error, ctrl_write, enable_set = 0, enable_clear = 0, search_write = 0, zone_change;
    int timeout = 0;
    int x[8];

    sv.events = 0;
    sv.valid = 0;
    sv.prdata = 0;
    sv.pslverr = 0;

    addr &= 0x3FF;
    zone_sel &= ZONES - 1;
    error = access && !defined_address(addr);
    ctrl_write = access && write && !error && addr == A_CTRL;
    if (ctrl_write) {
        enable_set = (wdata & 1) && !sv.enable;
        enable_clear = !(wdata & 1) && sv.enable;
        search_write = (wdata >> 1) & 1;
    }
    zone_change = zone_sel != sv.prev_zone;
    sv.prev_zone = zone_sel;

    for (int i = 0; i < 8; i++)
        x[i] = (int)wrap((int64_t)(adc >> (6 * i)), 6);

    /* Mode entry, one clock after the request, enable or fall */
    if (sv.entry_clock == k) {
        sv.mode = sv.entry_mode;
        sv.entry_clock = -1;
        if (sv.mode == MODE_SEARCH) {
            sv.misses = 0;
            sv.held = 0;
            sv.prev_found = 0;
        }
    }

    if (sv.mode != MODE_IDLE) {
        if (sv.rise_clock == k)
            start_wedge(k);
        sv.gate = w->active;

        for (int i = 0; i < QUEUE; i++) {
            if (sv.queue_clock[i] == k) {
                sv.queue_clock[i] = -1;
                sv.out = sv.queue[i];
                sv.last = sv.queue[i];
                sv.valid = 1;
                sv.events |= EV_RESULT;
                count(CNT_WEDGES);
                if (sv.out.found && sv.out.parity_err)
                    count(CNT_PARITY);
            }
        }
        if (sv.zone_event == k)
            sv.events |= EV_ZONE_CHANGE;
        if (sv.timeout_event == k)
            sv.events |= EV_SEARCH_TIMEOUT;

        /* Samples */
        if (w->active) {
            for (int i = 0; i < 8; i++)
                take_sample(w, k * 8 + i, x[i], k);
            if (w->search_end) {
                w->search_end = 0;
                w->grid = 0;
                w->run = 0;
            }
            if (w->mode == MODE_TRACK && !w->found && !w->missed && k >= w->close_clock) {
                w->missed = 1;
                w->decided = k;
                w->lost = sv.misses + 1 >= w->cfg.miss_limit;
                w->bits = BITS_DONE;
                place_bursts(w, w->coast_start, 0, phase(w, w->coast_start), k);
            }
        }

        /* Decisions reach the ports */
        if (w->active && w->found && k == w->decided + SAM_LATENCY)
            sam_event(w);
        if (w->active && w->missed && k == w->decided + SAM_LATENCY)
            miss_event(w);

        if (w->active && sv.mode == MODE_SEARCH && w->cfg.search_limit &&
            k == w->rise + 64 * w->cfg.search_limit - 1)
            timeout = 1;

        /* Requests. The mode is already TRACK in the clock of evt_sam_found, so a
           request there lets the wedge finish. A zone change in the clock that
           sets enable is seen while IDLE and ignored. */
        if (zone_change)
            sv.zone_event = k + 1;
        if (timeout)
            sv.timeout_event = k + 1;
        if (zone_change || search_write || timeout) {
            if (sv.mode == MODE_TRACK && sv.gate) {
                w->zone_change |= zone_change;
                w->restart |= search_write;
            } else {
                restart(k);
            }
        }

        if (w->active && w->placed) {
            run_bursts(w, k, x);
            if (k >= w->end_clock)
                end_wedge(w, k);
        }
    } else {
        sv.gate = 0;
    }

    if (enable_clear) {
        drop_all();
        sv.entry_mode = MODE_IDLE;
        sv.entry_clock = k + 1;
    } else if (enable_set) {
        sv.entry_mode = MODE_SEARCH;
        sv.entry_clock = k + 1;
        sv.rise_clock = k + RESTART_LOW + 1;
        sv.rise_mode = MODE_SEARCH;
        sv.rise_late = 0;
    }

    /* Zone entry and formats, two clocks before the rise */
    if (sv.rise_clock == k + 2)
        sv.next_cfg = take_config(zone_sel);

    /* APB. A read sees the last-result set of this clock but the sticky bits
       and counters from before its events. Writes and errors return 0. */
    if (access) {
        sv.pslverr = error;
        if (!error) {
            if (write)
                write_register(addr, wdata, strb);
            else
                sv.prdata = read_register(addr);
        }
    }

    /* Events at the end of the clock */
    sv.sticky |= sv.events;
    update_counters();

    sv.clock++;
}

uint32_t tcr_sv_twin_out(int field)
{
    const result_t *r = &sv.out;

    switch (field) {
    case TCR_SV_GATE:
        return (uint32_t)sv.gate;
    case TCR_SV_VALID:
        return (uint32_t)sv.valid;
    case TCR_SV_FOUND:
        return (uint32_t)r->found;
    case TCR_SV_COASTED:
        return (uint32_t)r->coasted;
    case TCR_SV_LOST:
        return (uint32_t)r->lost;
    case TCR_SV_ZONE_CHANGE:
        return (uint32_t)r->zone_change;
    case TCR_SV_RESTART:
        return (uint32_t)r->restart;
    case TCR_SV_PARITY_ERR:
        return (uint32_t)r->parity_err;
    case TCR_SV_WEDGE_MISMATCH:
        return (uint32_t)r->wedge_mismatch;
    case TCR_SV_ZERO_DEN:
        return (uint32_t)r->zero_den;
    case TCR_SV_MODE:
        return (uint32_t)r->mode;
    case TCR_SV_ZONE:
        return (uint32_t)r->zone;
    case TCR_SV_TRACK:
        return r->track;
    case TCR_SV_WEDGE:
        return r->wedge;
    case TCR_SV_REL_MIN:
        return r->rel_min;
    case TCR_SV_A:
    case TCR_SV_B:
    case TCR_SV_C:
    case TCR_SV_D:
        return r->amp[field - TCR_SV_A];
    case TCR_SV_N:
        return (uint32_t)r->n & 0x1FFFF;
    case TCR_SV_Q:
        return (uint32_t)r->q & 0x1FFFF;
    case TCR_SV_PES_N:
        return (uint32_t)r->pes_n & 0xFFFF;
    case TCR_SV_PES_Q:
        return (uint32_t)r->pes_q & 0xFFFF;
    case TCR_SV_ANCHOR:
        return r->anchor;
    case TCR_SV_INTERVAL:
        return r->interval;
    case TCR_SV_EVT_SAM_FOUND:
    case TCR_SV_EVT_RESULT:
    case TCR_SV_EVT_MISS:
    case TCR_SV_EVT_LOST:
    case TCR_SV_EVT_SEARCH_TIMEOUT:
    case TCR_SV_EVT_LATE_GATE:
    case TCR_SV_EVT_ZONE_CHANGE:
        return sv.events >> (field - TCR_SV_EVT_SAM_FOUND) & 1;
    case TCR_SV_PRDATA:
        return sv.prdata;
    case TCR_SV_PSLVERR:
        return (uint32_t)sv.pslverr;
    case TCR_SV_STATE_MODE:
        return (uint32_t)sv.mode;
    case TCR_SV_STATE_PRED_LO:
        return (uint32_t)(sv.pred >> 8);
    case TCR_SV_STATE_PRED_HI:
        return (uint32_t)(sv.pred >> 40) & 0xFF;
    case TCR_SV_STATE_CLOCK_LO:
        return (uint32_t)(sv.clock - 1);
    default:
        return 0;
    }
}
