#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tcr_servo_model.h"

/* FORMAT */
#ifndef SPC
#define END_LEAD 5 /* earliest W after X */
#define SPC 8
#endif
#ifndef PHASE
#define PHASE 0.4375 /* cells, puts every mid-bit half a sample before a sample */
#endif
#ifndef PRE
#define PRE 120
#endif
#define PAD 16
#define BURST 32
#define GAP 8
#define PW50 1.0
#define PEAK 26.0
#define SAM_PATTERN 0xF1A4u
#define TRACK_NUMBER 0x2D5A3u
#define FIRST_NUMBER 97
#define WEDGE_COUNT 100
#define PERIOD_CELLS 1000
#define FIRST_CELL 1000
#define WEDGES 24
#define SEARCH_WEDGES 27 /* written wedges and three empty TRACK wedges */
#ifndef GATE_LEAD
#define GATE_LEAD 2048
#endif
#define SAM_TOL 64
#define RESULT_LATENCY 48
#define SAM_LATENCY 8
#define RESTART_LOW 4
#define CELLS (FIRST_CELL + (WEDGES + 4) * PERIOD_CELLS)
#define CLOCKS (CELLS * SPC / 8)
#define MAX_RESULTS 64
#define MAX_EDGES 64

/* WEDGE FLAGS */
#define MISSING 1
#define PARITY 2
#define WRONG_NUMBER 4

/* REGISTERS */
#define R_ID 0x000
#define R_CTRL 0x004
#define R_STATUS 0x008
#define R_PERIOD_EST 0x00C
#define R_FORMAT 0x010
#define R_SAM 0x014
#define R_WINDOW 0x01C
#define R_GATE_LEAD 0x020
#define R_EVENTS 0x024
#define R_TB_LO 0x028
#define R_TB_HI 0x02C
#define R_CNT_WEDGES 0x030
#define R_CNT_SAMS 0x034
#define R_CNT_MISSES 0x038
#define R_CNT_PARITY 0x03C
#define R_CNT_LOST 0x040
#define R_RESULT0 0x080
#define R_RESULT7 0x09C
#define R_ZONE_FREQ(z) (0x100 + 8 * (z))
#define R_ZONE_PERIOD(z) (0x104 + 8 * (z))
#define WINDOW_RESET 0x04003080u
#define WINDOW_TEST (0x04003000u | SAM_TOL) /* reset SEARCH_LIMIT and MISS_LIMIT */

typedef struct {
    int64_t clock;
    uint32_t field[TCR_SV_FIELDS];
} record_t;

typedef struct {
    int access, write, addr, strb;
    uint32_t data;
} apb_t;

typedef struct {
    int64_t clock;
    apb_t bus;
    uint32_t mask, want; /* read checks only */
    const char *name;
} probe_t;

static signed char level[CELLS];
static double weight[CELLS];
static double wave[CELLS * SPC];
static int8_t samples[CELLS * SPC];
static int flags[SEARCH_WEDGES];
static double burst_amp[SEARCH_WEDGES][4];

static record_t results[MAX_RESULTS];
static int result_count;
static int64_t rises[MAX_RESULTS * 2], falls[MAX_RESULTS * 2];
static int rise_count, fall_count;
static int64_t event_clock[7][MAX_EDGES];
static int event_count[7];
static int failures;

static void check(int ok, const char *what, long long got, long long want)
{
    if (!ok) {
        failures++;
        printf("FAIL %s: got %lld, expected %lld\n", what, got, want);
    }
}

/* SERVO WRITER */
static int cursor;

static void put_cell(int value, double amp)
{
    level[cursor] = (signed char)value;
    weight[cursor] = amp;
    cursor++;
}

static void put_bit(int bit)
{
    put_cell(bit ? -1 : 1, 1.0);
    put_cell(bit ? 1 : -1, 1.0);
}

static void put_2t(int cells, double amp)
{
    static const int pattern[4] = {1, -1, -1, 1};
    for (int i = 0; i < cells; i++)
        put_cell(pattern[i & 3], amp);
}

static void hold(int cells)
{
    for (int i = 0; i < cells; i++)
        put_cell(level[cursor - 1], 1.0);
}

static int64_t wedge_start(int k)
{
    return FIRST_CELL + (int64_t)k * PERIOD_CELLS;
}

static uint32_t wedge_number(int k)
{
    return (uint32_t)(FIRST_NUMBER + k) % WEDGE_COUNT;
}

static void write_wedge(int k)
{
    uint32_t gray = TRACK_NUMBER ^ (TRACK_NUMBER >> 1);
    uint32_t number = wedge_number(k);
    int parity = 0;

    if (flags[k] & WRONG_NUMBER)
        number = (number + 5) % WEDGE_COUNT;

    cursor = (int)wedge_start(k);
    if (flags[k] & MISSING) {
        hold(PRE + 32);
    } else {
        for (int i = 0; i < PRE / 2; i++)
            put_bit(i & 1);
        for (int i = 15; i >= 0; i--)
            put_bit(SAM_PATTERN >> i & 1);
    }
    for (int i = 19; i >= 0; i--) {
        put_bit(gray >> i & 1);
        parity ^= gray >> i & 1;
    }
    for (int i = 9; i >= 0; i--) {
        put_bit(number >> i & 1);
        parity ^= number >> i & 1;
    }
    put_bit(parity ^ ((flags[k] & PARITY) != 0));
    put_2t(PAD, 1.0);
    for (int i = 0; i < 4; i++) {
        put_2t(BURST, burst_amp[k][i]);
        if (i < 3)
            hold(GAP);
    }
}

static double pulse(double distance)
{
    double x = 2.0 * distance / (PW50 * SPC);
    return 1.0 / (1.0 + x * x);
}

static void render(void)
{
    for (int i = 0; i < CELLS; i++)
        if (level[i] == 0)
            level[i] = i ? level[i - 1] : 1;

    for (int j = 1; j < CELLS; j++) {
        double height = (level[j] - level[j - 1]) / 2.0 * weight[j];
        double centre = SPC * (j + PHASE);
        if (height == 0.0)
            continue;
        for (int t = (int)centre - 400; t <= (int)centre + 400; t++)
            if (t >= 0 && t < CELLS * SPC)
                wave[t] += height * pulse(t - centre);
    }
    for (int t = 0; t < CELLS * SPC; t++) {
        long v = lround(PEAK * wave[t]);
        samples[t] = (int8_t)(v > 31 ? 31 : v < -32 ? -32 : v);
    }
}

/* EXPECTED TIMING */
static int64_t anchor_of(int k)
{
    double mid = SPC * (wedge_start(k) + PRE + 31 + PHASE);
    return (int64_t)ceil(mid);
}

static int64_t end_clock_of(int64_t anchor)
{
    int64_t last_cell = 63 + PAD + 3 * (BURST + GAP) + BURST - 2;
    return (anchor - 1 + SPC * last_cell) >> 3;
}

static int64_t close_clock_of(int64_t pred, int tol)
{
    return (pred + tol + 16) >> 3;
}

static int64_t rise_of(int64_t pred)
{
    return (pred - GATE_LEAD) >> 3;
}

static int64_t strobe_clock_of(int64_t anchor)
{
    return (anchor - 1 + SPC / 2) >> 3;
}

/* End clock of a coasted wedge whose bursts run at freq cells per sample,
   no earlier than the clock of its evt_miss */
static int64_t coast_end_of(int64_t pred, uint32_t freq, int tol)
{
    int64_t last_cell = 63 + PAD + 3 * (BURST + GAP) + BURST - 2;
    int64_t last = pred + ((last_cell << 24) - 1) / freq;
    int64_t miss = close_clock_of(pred, tol) + SAM_LATENCY;
    return (last >> 3) > miss ? last >> 3 : miss;
}

/* BENCH */
static uint64_t adc_word(int64_t clock)
{
    uint64_t word = 0;
    for (int i = 0; i < 8; i++) {
        int64_t t = clock * 8 + i;
        int v = t < CELLS * SPC ? samples[t] : 0;
        word |= (uint64_t)(v & 63) << (6 * i);
    }
    return word;
}

static int find_event(int which, int64_t clock)
{
    for (int i = 0; i < event_count[which]; i++)
        if (event_clock[which][i] == clock)
            return 1;
    return 0;
}

static const record_t *result_at(int64_t clock)
{
    for (int i = 0; i < result_count; i++)
        if (results[i].clock == clock)
            return &results[i];
    return NULL;
}

/* SECOND RUN */
/* A restart drops the first SAM before its event, WEDGE_COUNT lies below
   the written numbers and F is out of range for two coasted wedges. The
   last wedge is lost above a lowered MISS_LIMIT, and its SAM_TOL puts every
   burst window before the clock of its evt_miss. */
static void second_run(const int64_t *anchor)
{
    enum { LAST = 13, COUNT = 50, WIDE_TOL = 4095 };
    int64_t enable = (FIRST_CELL - 300) * SPC / 8 - 5;
    int64_t drop = strobe_clock_of(anchor[0]) + SAM_LATENCY / 2;
    int64_t result_clock[LAST + 1], lost_clock = close_clock_of(anchor[13], WIDE_TOL) + SAM_LATENCY, end;
    int got_result[LAST + 1] = {0}, results_seen = 0, early_sam = 0, lost_events = 0, lost_seen = 0;
    char what[64];

    for (int k = 0; k <= LAST; k++)
        result_clock[k] = end_clock_of(anchor[k]) + RESULT_LATENCY;
    result_clock[6] = coast_end_of(anchor[6], 1u << 22, SAM_TOL) + RESULT_LATENCY;
    result_clock[12] = coast_end_of(anchor[12], 1u << 20, SAM_TOL) + RESULT_LATENCY;
    result_clock[13] = lost_clock + END_LEAD + RESULT_LATENCY;
    end = result_clock[LAST] + 10;

    tcr_sv_twin_reset();
    for (int64_t clock = 0; clock <= end; clock++) {
        apb_t bus = {0, 0, 0, 0xF, 0};

        switch (clock) {
        case 1: bus = (apb_t){1, 1, R_ZONE_PERIOD(2), 0xF, PERIOD_CELLS * SPC << 8}; break;
        case 2: bus = (apb_t){1, 1, R_SAM, 0xF, (COUNT << 16) | SAM_PATTERN}; break;
        case 3: bus = (apb_t){1, 1, R_ZONE_FREQ(2), 0xF, (1u << 24) / SPC}; break;
        case 4: bus = (apb_t){1, 1, R_GATE_LEAD, 0xF, GATE_LEAD}; break;
        case 5: bus = (apb_t){1, 1, R_WINDOW, 0xF, WINDOW_TEST}; break;
        default: break;
        }
        if (clock == enable)
            bus = (apb_t){1, 1, R_CTRL, 0xF, 1};
        if (clock == drop)
            bus = (apb_t){1, 1, R_CTRL, 0xF, 3};
        if (clock == rise_of(anchor[6]) - 10)
            bus = (apb_t){1, 1, R_ZONE_FREQ(2), 0xF, 0xFFFFFF};
        if (clock == rise_of(anchor[12]) - 10)
            bus = (apb_t){1, 1, R_ZONE_FREQ(2), 0xF, 0};
        if (clock == rise_of(anchor[6]) + 10 || clock == rise_of(anchor[12]) + 10)
            bus = (apb_t){1, 1, R_ZONE_FREQ(2), 0xF, (1u << 24) / SPC};
        if (clock == rise_of(anchor[12]) + 11)
            bus = (apb_t){1, 1, R_WINDOW, 0xF, (WINDOW_TEST & 0xFFFF0000u) | 1u << 12 | WIDE_TOL};

        tcr_sv_twin_clock(adc_word(clock), 2, bus.access, bus.write, bus.addr, bus.data, bus.strb);

        if (tcr_sv_twin_out(TCR_SV_EVT_SAM_FOUND) && clock < result_clock[0])
            early_sam++;
        if (tcr_sv_twin_out(TCR_SV_EVT_LOST)) {
            lost_events++;
            lost_seen |= clock == lost_clock;
        }
        if (!tcr_sv_twin_out(TCR_SV_VALID))
            continue;
        results_seen++;
        for (int k = 1; k <= LAST; k++) {
            int coasted = k == 6 || k >= 12;
            uint32_t expected = k == 1 ? wedge_number(1) : coasted ? (uint32_t)k - 2 : wedge_number(k);
            if (clock != result_clock[k])
                continue;
            got_result[k] = 1;
            snprintf(what, sizeof what, "second run wedge %d", k);
            check(tcr_sv_twin_out(TCR_SV_COASTED) == (uint32_t)coasted &&
                      tcr_sv_twin_out(TCR_SV_MODE) == (k == 1 ? 1u : 2u) &&
                      tcr_sv_twin_out(TCR_SV_LOST) == (k == 13),
                  what, tcr_sv_twin_out(TCR_SV_COASTED), coasted);
            snprintf(what, sizeof what, "second run wedge %d number", k);
            check(tcr_sv_twin_out(TCR_SV_WEDGE) == expected, what, tcr_sv_twin_out(TCR_SV_WEDGE), expected);
            if (!coasted && k != 9) {
                snprintf(what, sizeof what, "second run wedge %d mismatch", k);
                check(tcr_sv_twin_out(TCR_SV_WEDGE_MISMATCH) == (k > 1), what,
                      tcr_sv_twin_out(TCR_SV_WEDGE_MISMATCH), k > 1);
            }
            if (k == 13)
                check(tcr_sv_twin_out(TCR_SV_ZERO_DEN) && !tcr_sv_twin_out(TCR_SV_A) && !tcr_sv_twin_out(TCR_SV_D),
                      "no burst samples before evt_miss", tcr_sv_twin_out(TCR_SV_A), 0);
            if (k == 2)
                check(tcr_sv_twin_out(TCR_SV_INTERVAL) == (uint32_t)(anchor[2] - anchor[1]),
                      "interval after the SEARCH wedge", tcr_sv_twin_out(TCR_SV_INTERVAL), anchor[2] - anchor[1]);
        }
    }

    check(early_sam == 0, "SAM dropped by a restart", early_sam, 0);
    for (int k = 1; k <= LAST; k++) {
        snprintf(what, sizeof what, "second run wedge %d result", k);
        check(got_result[k], what, 0, result_clock[k]);
    }
    check(results_seen == LAST, "second run result count", results_seen, LAST);
    check(lost_seen && lost_events == 1, "lost above MISS_LIMIT", lost_events, 1);
}

int main(void)
{
    static const double pairs[2][4] = {{1.0, 0.45, 0.85, 0.25}, {0.4, 0.9, 0.3, 0.7}};
    int64_t anchor[SEARCH_WEDGES], result_clock[SEARCH_WEDGES];
    int64_t zone_clock = -1, restart_clock = -1, disable_clock = -1, prev_gate = 0;
    int zone = 2, found = 0, coasted = 0, timeouts = 0;
    uint32_t prdata_result0 = 0, prdata_anchor = 0;
    int64_t result0_clock = -1;
    probe_t probes[16];
    int probe_count = 0;

    /* Field */
    flags[6] = MISSING;
    flags[9] = PARITY;
    flags[12] = flags[13] = flags[14] = MISSING;
    flags[17] = WRONG_NUMBER;
    for (int k = 0; k < SEARCH_WEDGES; k++)
        memcpy(burst_amp[k], pairs[k & 1], sizeof pairs[0]);
    for (int k = 0; k < WEDGES; k++)
        write_wedge(k);
    render();

    /* Expected anchors and result clocks */
    for (int k = 0; k < SEARCH_WEDGES; k++) {
        anchor[k] = anchor_of(k);
        result_clock[k] = end_clock_of(anchor[k]) + RESULT_LATENCY;
    }

    /* Counters and sticky bits against events of the same clock */
    probes[probe_count++] = (probe_t){result_clock[0], {1, 0, R_EVENTS, 0, 0}, 0x7F, 0x01, "EVENTS in a result clock"};
    probes[probe_count++] = (probe_t){result_clock[0] + 1, {1, 0, R_EVENTS, 0, 0}, 0x7F, 0x03, "EVENTS after a result"};
    probes[probe_count++] = (probe_t){result_clock[3], {1, 0, R_CNT_WEDGES, 0, 0}, ~0u, 3, "CNT_WEDGES in a result clock"};
    probes[probe_count++] = (probe_t){result_clock[3] + 1, {1, 0, R_CNT_WEDGES, 0, 0}, ~0u, 4, "CNT_WEDGES after a result"};
    probes[probe_count++] = (probe_t){result_clock[4], {1, 1, R_CNT_WEDGES, 0xF, 0}, 0, 0, NULL};
    probes[probe_count++] = (probe_t){result_clock[4] + 1, {1, 0, R_CNT_WEDGES, 0, 0}, ~0u, 0, "CNT_WEDGES cleared with a result"};
    probes[probe_count++] = (probe_t){result_clock[5], {1, 1, R_EVENTS, 0xF, 0x02}, 0, 0, NULL};
    probes[probe_count++] = (probe_t){result_clock[5] + 1, {1, 0, R_EVENTS, 0, 0}, 0x02, 0x02, "EVENTS W1C with a result"};

    tcr_sv_twin_reset();
    for (int64_t clock = 0; clock < CLOCKS + 2000; clock++) {
        apb_t bus = {0, 0, 0, 0xF, 0};

        /* Register programming and probes */
        switch (clock) {
        case 0: bus = (apb_t){1, 0, R_ID, 0, 0}; break;
        case 1: bus = (apb_t){1, 1, R_ZONE_PERIOD(2), 0xF, PERIOD_CELLS * SPC << 8}; break;
        case 2: bus = (apb_t){1, 1, R_SAM, 0xF, (WEDGE_COUNT << 16) | SAM_PATTERN}; break;
        case 3: bus = (apb_t){1, 1, R_ZONE_PERIOD(3), 0xF, PERIOD_CELLS * SPC << 8}; break;
        case 4: bus = (apb_t){1, 1, R_ZONE_FREQ(3), 0xF, (1u << 24) / SPC}; break;
        case 5: bus = (apb_t){1, 0, 0x044, 0, 0}; break;
        case 6: bus = (apb_t){1, 0, 0x006, 0, 0}; break;
        case 7: bus = (apb_t){1, 1, R_FORMAT, 0x0, 0x12345678}; break;
        case 8: bus = (apb_t){1, 0, R_FORMAT, 0, 0}; break;
        case 9: bus = (apb_t){1, 0, R_TB_LO, 0, 0}; break;
        case 10: bus = (apb_t){1, 1, R_ZONE_FREQ(2), 0xF, (1u << 24) / SPC}; break;
        case 11: bus = (apb_t){1, 1, R_GATE_LEAD, 0xF, GATE_LEAD}; break;
        case 12: bus = (apb_t){1, 0, R_WINDOW, 0, 0}; break;
        case 13: bus = (apb_t){1, 1, R_WINDOW, 0xF, WINDOW_TEST}; break;
        default: break;
        }
        for (int i = 0; i < probe_count; i++)
            if (clock == probes[i].clock)
                bus = probes[i].bus;
        if (clock == (FIRST_CELL - 300) * SPC / 8 - 5)
            bus = (apb_t){1, 1, R_CTRL, 0xF, 1};
        if (clock == result_clock[2])
            bus = (apb_t){1, 0, R_RESULT0, 0, 0};
        if (clock == result_clock[2] + 1)
            bus = (apb_t){1, 0, R_RESULT7, 0, 0};
        if (clock == result_clock[20] - 200) {
            zone = 3;
            zone_clock = clock;
        }
        if (clock == result_clock[20] - 150 || clock == strobe_clock_of(anchor[21]) + SAM_LATENCY)
            bus = (apb_t){1, 1, R_CTRL, 0xF, 3};
        if (clock == result_clock[22] - RESULT_LATENCY + 20) {
            bus = (apb_t){1, 1, R_CTRL, 0xF, 3};
            restart_clock = clock;
        }
        if (clock == result_clock[23] + 10)
            bus = (apb_t){1, 1, R_WINDOW, 0xF, (2u << 16) | (3u << 12) | SAM_TOL};
        if (clock == CLOCKS + 1500) {
            bus = (apb_t){1, 1, R_CTRL, 0xF, 0};
            disable_clock = clock;
        }

        tcr_sv_twin_clock(adc_word(clock), zone, bus.access, bus.write, bus.addr, bus.data, bus.strb);

        /* Port record */
        if (tcr_sv_twin_out(TCR_SV_GATE) && !prev_gate && rise_count < MAX_RESULTS * 2)
            rises[rise_count++] = clock;
        if (!tcr_sv_twin_out(TCR_SV_GATE) && prev_gate && fall_count < MAX_RESULTS * 2)
            falls[fall_count++] = clock;
        prev_gate = tcr_sv_twin_out(TCR_SV_GATE);
        for (int e = 0; e < 7; e++)
            if (tcr_sv_twin_out(TCR_SV_EVT_SAM_FOUND + e) && event_count[e] < MAX_EDGES)
                event_clock[e][event_count[e]++] = clock;
        if (tcr_sv_twin_out(TCR_SV_VALID) && result_count < MAX_RESULTS) {
            results[result_count].clock = clock;
            for (int f = 0; f < TCR_SV_FIELDS; f++)
                results[result_count].field[f] = tcr_sv_twin_out(f);
            result_count++;
        }
        if (disable_clock >= 0 && clock > disable_clock) {
            check(!tcr_sv_twin_out(TCR_SV_GATE) && !tcr_sv_twin_out(TCR_SV_VALID), "idle after disable",
                  clock, disable_clock);
        }

        /* Register answers */
        switch (clock) {
        case 0: check(tcr_sv_twin_out(TCR_SV_PRDATA) == 0x54435356u, "ID", tcr_sv_twin_out(TCR_SV_PRDATA), 0x54435356); break;
        case 5:
        case 6: check(tcr_sv_twin_out(TCR_SV_PSLVERR) == 1, "pslverr", 0, 1); break;
        case 8: check(tcr_sv_twin_out(TCR_SV_PRDATA) == 0x00082010u, "FORMAT after a strobeless write", tcr_sv_twin_out(TCR_SV_PRDATA), 0x00082010); break;
        case 9: check(tcr_sv_twin_out(TCR_SV_PRDATA) == 72u, "TB_LO", tcr_sv_twin_out(TCR_SV_PRDATA), 72); break;
        case 12: check(tcr_sv_twin_out(TCR_SV_PRDATA) == WINDOW_RESET, "WINDOW reset", tcr_sv_twin_out(TCR_SV_PRDATA), WINDOW_RESET); break;
        default: break;
        }
        for (int i = 0; i < probe_count; i++) {
            uint32_t got = tcr_sv_twin_out(TCR_SV_PRDATA) & probes[i].mask;
            if (clock == probes[i].clock && probes[i].name)
                check(got == probes[i].want, probes[i].name, got, probes[i].want);
        }
        if (clock == result_clock[2]) {
            prdata_result0 = tcr_sv_twin_out(TCR_SV_PRDATA);
            result0_clock = clock;
        }
        if (clock == result_clock[2] + 1)
            prdata_anchor = tcr_sv_twin_out(TCR_SV_PRDATA);
    }

    /* SEARCH AND TRACK WEDGES */
    for (int k = 0; k < SEARCH_WEDGES; k++) {
        const record_t *r = result_at(result_clock[k]);
        int search = k == 0 || k == 15 || k == 21 || k == 22 || k == 23;
        int missing = k >= WEDGES || (flags[k] & MISSING);
        char what[64];
        uint32_t number = wedge_number(k);

        snprintf(what, sizeof what, "wedge %d result", k);
        check(r != NULL, what, 0, result_clock[k]);
        if (!r)
            continue;

        if (!search) {
            int64_t expect_rise = rise_of(anchor[k]);
            int seen = 0;
            for (int i = 0; i < rise_count; i++)
                seen |= rises[i] == expect_rise;
            snprintf(what, sizeof what, "wedge %d gate rise", k);
            check(seen, what, 0, expect_rise);
        }
        {
            int seen = 0;
            for (int i = 0; i < fall_count; i++)
                seen |= falls[i] == result_clock[k] - RESULT_LATENCY + 1;
            snprintf(what, sizeof what, "wedge %d gate fall", k);
            check(seen, what, 0, result_clock[k] - RESULT_LATENCY + 1);
        }

        snprintf(what, sizeof what, "wedge %d anchor", k);
        check(r->field[TCR_SV_ANCHOR] == (uint32_t)anchor[k], what, r->field[TCR_SV_ANCHOR], anchor[k]);
        snprintf(what, sizeof what, "wedge %d mode", k);
        check(r->field[TCR_SV_MODE] == (search ? 1u : 2u), what, r->field[TCR_SV_MODE], search ? 1 : 2);

        if (missing) {
            int64_t miss = close_clock_of(anchor[k], SAM_TOL) + SAM_LATENCY;
            int lost = k == 14 || k == 26;
            coasted++;
            snprintf(what, sizeof what, "wedge %d coasted", k);
            check(r->field[TCR_SV_COASTED] && !r->field[TCR_SV_FOUND], what, r->field[TCR_SV_COASTED], 1);
            snprintf(what, sizeof what, "wedge %d evt_miss", k);
            check(find_event(2, miss), what, 0, miss);
            snprintf(what, sizeof what, "wedge %d lost", k);
            check(r->field[TCR_SV_LOST] == (uint32_t)lost && find_event(3, miss) == lost, what,
                  r->field[TCR_SV_LOST], lost);
            snprintf(what, sizeof what, "wedge %d expected number", k);
            check(r->field[TCR_SV_WEDGE] == number, what, r->field[TCR_SV_WEDGE], number);
            check(r->field[TCR_SV_TRACK] == 0 && r->field[TCR_SV_REL_MIN] == 0, "coasted track", 0, 0);
            if (k >= WEDGES) {
                check(r->field[TCR_SV_ZERO_DEN] == 1, "zero denominator on an erased wedge",
                      r->field[TCR_SV_ZERO_DEN], 1);
                continue;
            }
        } else {
            int64_t strobe_clock = strobe_clock_of(anchor[k]);
            uint32_t written = (flags[k] & WRONG_NUMBER) ? (number + 5) % WEDGE_COUNT : number;
            found++;
            snprintf(what, sizeof what, "wedge %d evt_sam_found", k);
            check(find_event(0, strobe_clock + SAM_LATENCY), what, 0, strobe_clock + SAM_LATENCY);
            snprintf(what, sizeof what, "wedge %d track", k);
            check(r->field[TCR_SV_FOUND] && r->field[TCR_SV_TRACK] == TRACK_NUMBER, what,
                  r->field[TCR_SV_TRACK], TRACK_NUMBER);
            snprintf(what, sizeof what, "wedge %d number", k);
            check(r->field[TCR_SV_WEDGE] == written, what, r->field[TCR_SV_WEDGE], written);
            snprintf(what, sizeof what, "wedge %d parity", k);
            check(r->field[TCR_SV_PARITY_ERR] == ((flags[k] & PARITY) != 0), what,
                  r->field[TCR_SV_PARITY_ERR], (flags[k] & PARITY) != 0);
            snprintf(what, sizeof what, "wedge %d mismatch", k);
            check(r->field[TCR_SV_WEDGE_MISMATCH] == ((flags[k] & WRONG_NUMBER) != 0), what,
                  r->field[TCR_SV_WEDGE_MISMATCH], (flags[k] & WRONG_NUMBER) != 0);
            {
                int measured = !search && k > 0 && !(flags[k - 1] & MISSING);
                uint32_t interval = measured ? (uint32_t)(anchor[k] - anchor[k - 1]) : 0;
                snprintf(what, sizeof what, "wedge %d interval", k);
                check(r->field[TCR_SV_INTERVAL] == interval, what, r->field[TCR_SV_INTERVAL], interval);
            }
            snprintf(what, sizeof what, "wedge %d reliability", k);
            check(r->field[TCR_SV_REL_MIN] > 20, what, r->field[TCR_SV_REL_MIN], 21);
        }

        /* PES */
        for (int pair = 0; pair < 2; pair++) {
            double a = burst_amp[k][2 * pair], b = burst_amp[k][2 * pair + 1];
            int32_t want = (int32_t)lround((a - b) / (a + b) * 16384.0);
            uint32_t ua = r->field[TCR_SV_A + 2 * pair], ub = r->field[TCR_SV_A + 2 * pair + 1];
            int32_t diff = (int32_t)(r->field[TCR_SV_N + pair] << 15) >> 15;
            int32_t pes = (int16_t)r->field[TCR_SV_PES_N + pair];
            int32_t exact = (diff < 0 ? -1 : 1) * (int32_t)(((int64_t)abs(diff) << 14) / (ua + ub));
            snprintf(what, sizeof what, "wedge %d PES %c", k, pair ? 'Q' : 'N');
            check(diff == (int32_t)ua - (int32_t)ub && pes == exact && abs(pes - want) < 400, what, pes, want);
        }
    }

    /* Zone change, restart, timeouts */
    check(find_event(6, zone_clock + 1), "evt_zone_change", 0, zone_clock + 1);
    {
        const record_t *r = result_at(result_clock[20]);
        const record_t *s = result_at(result_clock[21]);
        check(r && r->field[TCR_SV_ZONE_CHANGE] && r->field[TCR_SV_RESTART] && r->field[TCR_SV_ZONE] == 2,
              "zone change and restart flags", 0, 1);
        check(s && s->field[TCR_SV_ZONE] == 3, "zone after the change", s ? s->field[TCR_SV_ZONE] : 0, 3);
        check(s && s->field[TCR_SV_RESTART] && !s->field[TCR_SV_ZONE_CHANGE] && s->field[TCR_SV_MODE] == 1,
              "CTRL.search with evt_sam_found", 0, 1);
    }
    {
        int64_t want[3] = {restart_clock + 5, result_clock[20] - RESULT_LATENCY + 1 + RESTART_LOW,
                           result_clock[21] - RESULT_LATENCY + 1 + RESTART_LOW};
        static const char *const names[3] = {"SEARCH rise after CTRL.search", "SEARCH rise after a flagged wedge",
                                             "SEARCH rise after CTRL.search with evt_sam_found"};
        for (int j = 0; j < 3; j++) {
            int seen = 0;
            for (int i = 0; i < rise_count; i++)
                seen |= rises[i] == want[j];
            check(seen, names[j], 0, want[j]);
        }
    }
    for (int i = 1; i < event_count[4]; i++)
        check(event_clock[4][i] - event_clock[4][i - 1] == 132, "timeout spacing",
              event_clock[4][i] - event_clock[4][i - 1], 132);
    timeouts = event_count[4];
    check(timeouts >= 3, "search timeouts", timeouts, 3);
    check(result_count == SEARCH_WEDGES, "result count", result_count, SEARCH_WEDGES);

    /* Last result and holding set */
    {
        const record_t *r = result_at(result0_clock);
        check(r && (prdata_result0 & 1) == r->field[TCR_SV_FOUND] &&
                  (prdata_result0 >> 8 & 3) == r->field[TCR_SV_MODE],
              "RESULT0 in the result clock", prdata_result0, 0);
        check(r && prdata_anchor == r->field[TCR_SV_ANCHOR], "RESULT7 from the holding set", prdata_anchor,
              r ? r->field[TCR_SV_ANCHOR] : 0);
    }

    /* Counters and events through APB */
    {
        static const struct {
            int addr;
            uint32_t want;
            const char *name;
        } reads[] = {
            {R_CNT_WEDGES, SEARCH_WEDGES - 5, "CNT_WEDGES"}, /* cleared with result 4 */
            {R_CNT_SAMS, 20, "CNT_SAMS"},
            {R_CNT_MISSES, 7, "CNT_MISSES"},
            {R_CNT_PARITY, 1, "CNT_PARITY"},
            {R_CNT_LOST, 2, "CNT_LOST"},
            {R_EVENTS, 0x5F, "EVENTS"},
            {R_STATUS, 0, "STATUS"}, /* mode, gate, misses and held only */
        };
        for (size_t i = 0; i < sizeof reads / sizeof reads[0]; i++) {
            tcr_sv_twin_clock(0, zone, 1, 0, reads[i].addr, 0, 0);
            uint32_t got = tcr_sv_twin_out(TCR_SV_PRDATA);
            if (reads[i].addr == R_STATUS)
                got &= 0x1FF;
            check(got == reads[i].want, reads[i].name, got, reads[i].want);
        }
        tcr_sv_twin_clock(0, zone, 1, 1, R_EVENTS, 0x7F, 0);
        tcr_sv_twin_clock(0, zone, 1, 0, R_EVENTS, 0, 0);
        check(tcr_sv_twin_out(TCR_SV_PRDATA) == 0, "EVENTS after W1C", tcr_sv_twin_out(TCR_SV_PRDATA), 0);
        tcr_sv_twin_clock(0, zone, 1, 1, R_CNT_WEDGES, 0, 0);
        tcr_sv_twin_clock(0, zone, 1, 0, R_CNT_WEDGES, 0, 0);
        check(tcr_sv_twin_out(TCR_SV_PRDATA) == 0, "counter cleared by a write", tcr_sv_twin_out(TCR_SV_PRDATA), 0);
    }

    second_run(anchor);

    printf("servo twin: %d results (%d found, %d coasted), %d timeouts, %d late gates, %d failures\n",
           result_count, found, coasted, timeouts, event_count[5], failures);
    return failures ? 1 : 0;
}
