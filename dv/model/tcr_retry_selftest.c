#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../sw/tcr_regs.h"
#include "tcr_chan_track.h"
#include "tcr_float.h"
#include "tcr_model.h"
#include "tcr_retry_model.h"
#include "tcr_rs.h"
#include "tcr_twin_units.h"

#define SYMBOLS 3440
#define INTERLEAVES 4
#define USER_BYTES 4096
#define USER_BITS 32768
#define SYMBOL_BITS 10
#define FIELD_FIRST_BIT 836 /* 300 gap, 512 preamble and 24 mark bits */
#define ZONE_CASE "dv/tests/cases/zone_d20.hex"
#define START_PHASE 0x4C0000
#define K_CAND 63

static int failures;
static int checks;

static void check(int ok, const char *what, long long got, long long want)
{
    checks++;
    if (!ok) {
        failures++;
        if (failures <= 40)
            printf("FAIL %s: got %lld, expected %lld\n", what, got, want);
    }
}

/* RANDOM NUMBERS */
static uint64_t test_state;

static int random_below(int limit)
{
    test_state += 0x9E3779B97F4A7C15ull;
    uint64_t z = test_state;
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    z ^= z >> 31;
    return (int)(z % (uint64_t)limit);
}

static int random_error(void)
{
    return 1 + random_below(1023);
}

/* SECTOR EDITS */
static int position(int u, int j)
{
    return INTERLEAVES * j + u;
}

/* Received symbol p as the written one xor flip, with its flag and score. */
static void put(int h, int p, int flip, int cand, int score)
{
    tcr_rm_set_sym(h, p, (cand << 14) | (score << 10) | (tcr_rm_written_sym(h, p) ^ flip));
}

static int output_equals_written(int h)
{
    for (int i = 0; i < USER_BYTES; i++)
        if (tcr_rm_out_byte(h, i) != tcr_rm_written_byte(h, i))
            return 0;
    return 1;
}

static int output_equals_received(int h)
{
    for (int i = 0; i < USER_BYTES; i++) {
        int byte = 0;
        for (int b = 0; b < 8; b++) {
            int n = 8 * i + b;
            int value = tcr_rm_get_sym(h, n / SYMBOL_BITS) & 0x3FF;
            byte = (byte << 1) | ((value >> (SYMBOL_BITS - 1 - n % SYMBOL_BITS)) & 1);
        }
        if (tcr_rm_out_byte(h, i) != byte)
            return 0;
    }
    return 1;
}

typedef struct {
    int count;
    long long k;
    int suspect;
} table_t;

/* Entries as pairs of k and suspect bit. */
static table_t table_of(int count, const int *entry)
{
    table_t t = {count, 0, 0};
    for (int e = 0; e < count; e++) {
        t.k |= (long long)(entry[2 * e] & 63) << (6 * e);
        t.suspect |= (entry[2 * e + 1] & 1) << e;
    }
    return t;
}

static void decode(int h, int cap, int margin, int window, table_t t)
{
    tcr_rm_decode(h, cap, margin, window, t.count, t.k, t.suspect);
}

static void expect_status(const char *name, int h, int fail, int corrected, int k_total, int iterations,
                          int trials, int recovered)
{
    char what[160];

    snprintf(what, sizeof what, "%s fail", name);
    check(tcr_rm_fail(h) == fail, what, tcr_rm_fail(h), fail);
    if (corrected >= 0) {
        snprintf(what, sizeof what, "%s corrected", name);
        check(tcr_rm_corrected(h) == corrected, what, tcr_rm_corrected(h), corrected);
    }
    if (k_total >= 0) {
        snprintf(what, sizeof what, "%s k total", name);
        check(tcr_rm_k_total(h) == k_total, what, tcr_rm_k_total(h), k_total);
    }
    snprintf(what, sizeof what, "%s iterations", name);
    check(tcr_rm_iterations(h) == iterations, what, tcr_rm_iterations(h), iterations);
    snprintf(what, sizeof what, "%s trials", name);
    check(tcr_rm_trials(h) == trials, what, tcr_rm_trials(h), trials);
    snprintf(what, sizeof what, "%s recovered", name);
    check(tcr_rm_recovered(h) == recovered, what, tcr_rm_recovered(h), recovered);
    snprintf(what, sizeof what, "%s data", name);
    if (!fail)
        check(output_equals_written(h), what, 0, 1);
}

/* SYMBOLS AGAINST THE TWIN */
static twin_fields_t fields;
static int delay;

static int open_zone(void)
{
    uint32_t part[TWIN_ZONE_PARTS];
    twin_zone_t packed;
    tcr_float_zone_t zone;

    if (!tcr_float_load(ZONE_CASE, part, &zone))
        return 0;
    memcpy(packed.part, part, sizeof packed.part);
    twin_fields_decode(&packed, &fields);
    fields.start_phase = START_PHASE;
    delay = zone.delay;
    return 1;
}

/* The channel model still holds the read's track, so the twin's own
   modulation decoder and erasure marker can run on the same decisions. */
static void compare_with_twin(int h, int cap)
{
    static unsigned char decision[50000];
    static unsigned char reliability[50000];
    static twin_result_t result;
    twin_run_log_t log = {.bits = 46000, .decision = decision, .reliability = reliability};
    int first = FIELD_FIRST_BIT + delay;

    twin_run_detector(&fields, tcr_chan_adc_sample, &log);
    uint32_t erase_cfg = (TCR_ERASE_CFG_RESET & ~(63u << TCR_ERASE_CAP_SHIFT)) | ((uint32_t)cap << TCR_ERASE_CAP_SHIFT);
    twin_decode_field(decision + first, reliability + first, decision[first - 1], reliability[first - 1],
                      erase_cfg, &result);

    int values = 0;
    int flags = 0;
    for (int p = 0; p < SYMBOLS; p++) {
        int packed = tcr_rm_get_sym(h, p);
        values += (packed & 0x3FF) == result.received[p];
        flags += ((packed >> 10) & 15) == result.score[p] && ((packed >> 14) & 1) == result.candidate[p];
    }
    check(values == SYMBOLS, "symbol values equal to the twin's", values, SYMBOLS);
    check(flags == SYMBOLS, "scores and candidate flags equal to the twin's", flags, SYMBOLS);
    check(tcr_rm_channel_fail(h, cap) == result.fail, "channel fail equal to the twin's",
          tcr_rm_channel_fail(h, cap), result.fail);

    /* the first c entries by rank key are the twin's list */
    for (int u = 0; u < INTERLEAVES; u++) {
        unsigned char listed[860];
        int count = 0;
        memset(listed, 0, sizeof listed);
        for (int key = 0; key < 16 && count < cap; key++)
            for (int j = 0; j < 860 && count < cap; j++) {
                int packed = tcr_rm_get_sym(h, position(u, j));
                if (((packed >> 14) & 1) && ((packed >> 10) & 15) == key) {
                    listed[j] = 1;
                    count++;
                }
            }
        int same = count == result.list_count[u];
        for (int e = 0; e < result.list_count[u]; e++)
            same &= listed[result.list[u][e]];
        check(same, "candidate list equal to the twin's", count, result.list_count[u]);
    }
}

/* TRIAL 0 AGAINST THE CHANNEL */
static void channel_suite(void)
{
    static const double snr[] = {23.2, 23.4, 23.6, 23.8};
    static const int caps[] = {40, 20, 8};
    static const int entry[] = {36, 0, 36, 1, 30, 0, 30, 1, 24, 0, 20, 1};
    static const int reset_entry[] = {32, 0, 24, 0, 16, 0, 8, 0, 0, 0, 36, 1, 20, 1, 8, 1};
    table_t none = {0, 0, 0};
    table_t tables[2] = {table_of(6, entry), table_of(8, reset_entry)};
    int margins[2] = {4, 2};
    int sectors = 0;
    int channel_failed = 0;
    int zone = open_zone();

    check(zone, "zone case read", zone, 1);
    for (int s = 0; s < 4; s++) {
        for (int i = 0; i < 40; i++) {
            int h = tcr_rm_sector_read(7000 + 100 * s + i, snr[s]);
            int cap = caps[i % 3];
            if (zone && i < 10)
                compare_with_twin(h, cap);

            int channel = tcr_rm_channel_fail(h, cap);
            decode(h, cap, 4, 1, none);
            check(tcr_rm_fail(h) == channel, "trial 0 alone fails as the channel", tcr_rm_fail(h), channel);
            check(tcr_rm_trials(h) == 4, "trial 0 alone, trials", tcr_rm_trials(h), 4);
            if (!tcr_rm_fail(h))
                check(output_equals_written(h), "trial 0 alone, data", 0, 1);

            for (int t = 0; t < 2; t++) {
                decode(h, cap, margins[t], 1, tables[t]);
                if (!channel) {
                    check(!tcr_rm_fail(h) && output_equals_written(h), "channel-corrected sector, data", 0, 1);
                    check(tcr_rm_trials(h) == 4, "channel-corrected sector, trials", tcr_rm_trials(h), 4);
                    check(tcr_rm_iterations(h) == 1, "channel-corrected sector, iterations", tcr_rm_iterations(h),
                          1);
                    check(!tcr_rm_recovered(h), "channel-corrected sector, recovered", tcr_rm_recovered(h), 0);
                } else if (!tcr_rm_fail(h)) {
                    check(output_equals_written(h), "recovered sector, data", 0, 1);
                    check(tcr_rm_recovered(h), "recovered sector, recovered", tcr_rm_recovered(h), 1);
                }
            }
            sectors++;
            channel_failed += channel;
            tcr_rm_sector_free(h);
        }
    }
    printf("channel: %d read sectors, %d failed by the channel\n", sectors, channel_failed);

    /* a read is a function of its seed and SNR */
    int first = tcr_rm_sector_read(77, 23.4);
    int again = tcr_rm_sector_read(77, 23.4);
    int same = 0;
    for (int p = 0; p < SYMBOLS; p++)
        same += tcr_rm_get_sym(first, p) == tcr_rm_get_sym(again, p);
    check(same == SYMBOLS, "read repeated from its seed", same, SYMBOLS);
    tcr_rm_sector_free(first);
    tcr_rm_sector_free(again);
}

/* REOPEN AND PROVISIONAL CASES */
static const int plain_36_30[] = {36, 0, 30, 0};

/* Interleave 0 holds 42 candidates with 10 errors first and `outside` errors
   that are not candidates, so trial 0 takes 40 erasures and miscorrects. */
static int over_list_sector(int seed, int outside)
{
    int h = tcr_rm_sector_clean(seed);
    for (int j = 10; j < 52; j++)
        put(h, position(0, j), j < 20 ? random_error() : 0, 1, j < 20 ? 0 : 1);
    for (int e = 0; e < outside; e++)
        put(h, position(0, 300 + 7 * e), random_error(), 0, 15);
    return h;
}

static void reopen_suite(void)
{
    table_t table = table_of(2, plain_36_30);

    int h = over_list_sector(101, 1);
    check(tcr_rm_channel_fail(h, 40), "over-long list, channel fails", tcr_rm_channel_fail(h, 40), 1);
    tcr_rm_trace(1);
    decode(h, 40, 4, 1, table);
    tcr_rm_trace(0);
    expect_status("reopen", h, 0, 11, 30, 2, 6, 1);
    tcr_rm_sector_free(h);

    h = over_list_sector(102, 12);
    decode(h, 40, 4, 1, table);
    expect_status("reopen fails", h, 1, 0, 0, 2, 6, 0);
    check(output_equals_received(h), "reopen fails, received data", 0, 1);
    tcr_rm_sector_free(h);

    /* no provisional interleave to reopen */
    h = tcr_rm_sector_clean(103);
    int data[TCR_RS_K] = {0};
    int parity[TCR_RS_PARITY];
    data[500] = 0x155;
    tcr_rs_encode(data, parity);
    for (int j = 0; j < 860; j++) {
        int value = j < TCR_RS_K ? data[j] : parity[j - TCR_RS_K];
        if (value)
            put(h, position(2, j), value, 0, 15);
    }
    decode(h, 40, 4, 1, table);
    expect_status("CRC mismatch without provisional", h, 1, 0, 0, 1, 4, 0);
    check(output_equals_received(h), "CRC mismatch without provisional, received data", 0, 1);
    tcr_rm_sector_free(h);
}

static void provisional_suite(void)
{
    static const int plain_first[] = {0, 0, 36, 1, 30, 0, 30, 1};
    static const int suspect_first[] = {36, 1, 36, 0};
    table_t tables[3] = {table_of(2, plain_36_30), table_of(4, plain_first), table_of(2, suspect_first)};

    for (int t = 0; t < 3; t++) {
        for (int window = 0; window <= 3; window++) {
            int h = tcr_rm_sector_clean(200 + t);
            put(h, 400, random_error(), 0, 15);
            for (int j = 100; j < 140; j++)
                put(h, position(1, j), j < 130 ? random_error() : 0, 1, (j - 100) % 8);
            check(tcr_rm_channel_fail(h, 40) == 0, "trial 0 next to a correction, channel corrects", tcr_rm_channel_fail(h, 40), 0);
            decode(h, 40, 4, window, tables[t]);
            expect_status(t == 1 ? "table from plain k 0" : "trial 0 next to a correction", h, 0, 31, 40, 1, 4, 0);
            tcr_rm_sector_free(h);
        }
    }
}

static void plain_among_suspects(void)
{
    static const int both[] = {36, 1, 36, 0};
    static const int plain_first[] = {36, 0, 36, 1};

    for (int t = 0; t < 2; t++) {
        int h = tcr_rm_sector_clean(300 + t);
        for (int j = 200; j < 220; j++)
            put(h, position(0, j), random_error(), 1, 0);
        for (int j = 500; j < 536; j++)
            put(h, position(1, j), j < 530 ? random_error() : 0, 0, 3);
        decode(h, 40, 4, 1, table_of(2, t ? plain_first : both));
        expect_status(t ? "plain entry first" : "plain entry after a suspect entry", h, 0, 50, 56, 1, t ? 5 : 6, 1);
        tcr_rm_sector_free(h);
    }
}

/* CAP, SUSPECTS AND WINDOW */
static void cap_suite(void)
{
    static const int caps[] = {5, 10, 14, 15, 40, 50, 0};
    static const int k_expected[] = {5, 10, 14, 15, 15, 15, 0};

    for (int c = 0; c < 7; c++) {
        int h = tcr_rm_sector_clean(400);
        for (int j = 0; j < 15; j++)
            put(h, position(2, j), j < 10 ? random_error() : 0, 1, j < 10 ? 1 : 2);
        decode(h, caps[c], 4, 1, table_of(0, NULL));
        char name[64];
        snprintf(name, sizeof name, "cap %d", caps[c]);
        expect_status(name, h, 0, 10, k_expected[c], 1, 4, 0);
        check(tcr_rm_channel_fail(h, caps[c]) == 0, "cap, channel corrects", tcr_rm_channel_fail(h, caps[c]), 0);
        tcr_rm_sector_free(h);
    }

    /* 20 errors ranked behind 14 clean candidates: cap 20 leaves 14 of them
       outside the erasures */
    for (int c = 0; c < 3; c++) {
        int cap = c == 0 ? 20 : c == 1 ? 30 : 40;
        int h = tcr_rm_sector_clean(401);
        for (int j = 0; j < 42; j++)
            put(h, position(3, j), j >= 14 && j < 34 ? random_error() : 0, 1, j < 14 ? 0 : 1);
        int channel = tcr_rm_channel_fail(h, cap);
        decode(h, cap, 4, 1, table_of(0, NULL));
        check(tcr_rm_fail(h) == channel, "cap with more candidates, as the channel", tcr_rm_fail(h), channel);
        check(tcr_rm_k_total(h) == (tcr_rm_fail(h) ? 0 : cap), "cap with more candidates, k total",
              tcr_rm_k_total(h), tcr_rm_fail(h) ? 0 : cap);
        check(tcr_rm_fail(h) == (cap == 20), "cap with more candidates, fail", tcr_rm_fail(h), cap == 20);
        tcr_rm_sector_free(h);
    }
}

static void suspect_suite(void)
{
    static const int entries[] = {30, 0, 30, 1};
    table_t table = table_of(2, entries);

    /* errors next to corrections of interleave 0, out of the rank list's reach */
    int h = tcr_rm_sector_clean(500);
    for (int j = 100; j < 125; j++) {
        put(h, position(0, j), random_error(), 1, 0);
        put(h, position(1, j), random_error(), 0, 15);
    }
    decode(h, 40, 4, 1, table);
    expect_status("suspect trial needed", h, 0, 50, 55, 1, 6, 1);
    decode(h, 40, 4, 0, table);
    expect_status("suspect trial needed, window 0", h, 1, 25, 25, 2, 7, 0);
    tcr_rm_sector_free(h);

    /* a provisional interleave gives suspects */
    h = tcr_rm_sector_clean(504);
    for (int j = 100; j < 140; j++)
        put(h, position(0, j), j < 125 ? random_error() : 0, 1, 0);
    for (int j = 100; j < 125; j++)
        put(h, position(1, j), random_error(), 0, 15);
    decode(h, 40, 4, 1, table);
    expect_status("suspects of a provisional interleave", h, 0, 50, 70, 1, 6, 1);
    tcr_rm_sector_free(h);

    /* an iteration whose only acceptances are provisional is followed by another */
    h = tcr_rm_sector_clean(505);
    for (int u = 1; u < INTERLEAVES; u++)
        for (int j = 100; j < 140; j++)
            put(h, position(u, j), u == 1 && j < 125 ? random_error() : 0, 1, 0);
    for (int j = 100; j < 125; j++)
        put(h, position(0, j), random_error(), 0, 15);
    decode(h, 40, 4, 1, table);
    expect_status("provisional acceptances only", h, 0, 50, 150, 2, 7, 1);
    tcr_rm_sector_free(h);

    /* interleave 0 waits for interleave 1 */
    h = tcr_rm_sector_clean(501);
    for (int j = 300; j < 325; j++) {
        put(h, position(1, j), random_error(), 1, 0);
        put(h, position(0, j), random_error(), 0, 15);
    }
    decode(h, 40, 4, 1, table);
    expect_status("second iteration", h, 0, 50, 55, 2, 7, 1);
    tcr_rm_sector_free(h);

    /* chain 3, 2, 1, 0 in four iterations, with even indices so that the
       suspects that interleave 3 gives interleave 0 are clean */
    static const int chain_entries[] = {36, 0, 36, 1};
    h = tcr_rm_sector_clean(502);
    for (int i = 0; i < 11; i++) {
        int j = 300 + 2 * i;
        put(h, position(3, j), random_error(), 1, 0);
        for (int u = 0; u < 3; u++)
            put(h, position(u, j), random_error(), 0, 15);
    }
    for (int u = 0; u < 3; u++)
        for (int j = 600; j < 620; j++)
            put(h, position(u, j), 0, 1, 0);
    decode(h, 40, 4, 1, table_of(2, chain_entries));
    expect_status("four iterations", h, 0, 44, 119, 4, 16, 1);
    tcr_rm_sector_free(h);

    /* more suspect entries and count above 8 */
    static const int eight[] = {30, 0, 62, 1, 30, 1, 41, 0, 20, 1, 20, 0, 10, 1, 0, 0};
    table_t full = table_of(8, eight);
    h = tcr_rm_sector_clean(503);
    for (int j = 300; j < 325; j++) {
        put(h, position(1, j), random_error(), 1, 0);
        put(h, position(0, j), random_error(), 0, 15);
    }
    full.count = 15;
    decode(h, 40, 4, 1, full);
    /* iteration 1: interleave 0 runs 6 entries, iteration 2 its first suspect entry 2 */
    expect_status("count above 8", h, 0, 50, 55, 2, 3 + 1 + 6 + 1, 1);
    tcr_rm_sector_free(h);
}

/* Interleave 0 has 11 errors at an offset from corrections of another
   interleave, and 14 errors on its first candidates. */
static void window_suite(void)
{
    static const int entries[] = {36, 0, 36, 1};
    static const int source_of[] = {1, 2, 1, 3, 3, 2};
    static const int offset_of[] = {-1, -2, 3, 1, -3, 2};
    table_t table = table_of(2, entries);

    for (int c = 0; c < 6; c++) {
        int source = source_of[c];
        int offset = offset_of[c];
        int distance = offset < 0 ? -offset : offset;
        for (int window = 0; window <= 3; window++) {
            int h = tcr_rm_sector_clean(600 + c);
            for (int i = 0; i < 11; i++) {
                int j = 100 + 5 * i;
                int p = position(source, j);
                put(h, p, random_error(), 1, 0);
                put(h, p + offset, random_error(), 0, 15);
            }
            for (int j = 600; j < 620; j++)
                put(h, position(0, j), j < 614 ? random_error() : 0, 1, j < 614 ? 0 : 1);

            decode(h, 40, 4, window, table);
            int recovered = distance <= window;
            char name[64];
            snprintf(name, sizeof name, "window %d, interleave %d offset %d", window, source, offset);
            expect_status(name, h, !recovered, recovered ? 36 : 11, recovered ? 47 : 11, 2, 3 + 3 + 1, recovered);
            tcr_rm_sector_free(h);
        }
    }
}

/* Fifty suspects at window 3, of which the list keeps the lowest 40 and a
   trial of 36 reaches the 36 errors. */
static void suspect_cap(void)
{
    static const int entries[] = {36, 0, 36, 1};
    int h = tcr_rm_sector_clean(650);

    for (int i = 0; i < 25; i++)
        put(h, position(1, 100 + 2 * i), random_error(), 1, 0);
    for (int j = 100; j < 136; j++)
        put(h, position(0, j), random_error(), 0, 15);
    decode(h, 40, 4, 3, table_of(2, entries));
    expect_status("fifty suspects", h, 0, 61, 61, 2, 7, 1);
    tcr_rm_sector_free(h);
}

/* FORMAT CORNERS */
static void corner_suite(void)
{
    table_t table = table_of(2, plain_36_30);

    /* exactly 40 erasures and no errors, then 40 errors on them */
    for (int errors = 0; errors <= 40; errors += 40) {
        int h = tcr_rm_sector_clean(700);
        for (int j = 0; j < 40; j++)
            put(h, position(3, 100 + 15 * j), errors ? random_error() : 0, 1, j % 16);
        check(tcr_rm_channel_fail(h, 40) == 0, "40 erasures, channel corrects", tcr_rm_channel_fail(h, 40), 0);
        for (int margin = 0; margin <= 15; margin += 5) {
            decode(h, 40, margin, 1, table);
            expect_status(errors ? "40 erasures all wrong" : "40 erasures no errors", h, 0, errors, 40, 1, 4, 0);
        }
        tcr_rm_sector_free(h);
    }

    /* pad and check symbols */
    int h = tcr_rm_sector_clean(701);
    put(h, 3276, 0x3, 0, 15);
    put(h, 3277, random_error(), 0, 15);
    put(h, 3278, random_error(), 1, 2);
    put(h, 3279, random_error(), 0, 15);
    for (int p = 3280; p < SYMBOLS; p += 9)
        put(h, p, random_error(), p % 2, 4);
    int expected = 4 + (SYMBOLS - 3280 + 8) / 9;
    check(tcr_rm_channel_fail(h, 40) == 0, "pad and check errors, channel corrects", tcr_rm_channel_fail(h, 40), 0);
    decode(h, 40, 4, 1, table);
    expect_status("pad and check errors", h, 0, expected, -1, 1, 4, 0);
    tcr_rm_sector_free(h);

    /* an open interleave keeps its pad error, and its second iteration runs no trial */
    h = tcr_rm_sector_clean(702);
    for (int j = 0; j < 22; j++)
        put(h, position(1, 700 + j), random_error(), 0, 15);
    put(h, 3277, random_error(), 0, 15);
    decode(h, 40, 4, 1, table);
    expect_status("open interleave with a pad error", h, 1, 0, 0, 2, 6, 0);
    check(output_equals_received(h), "open interleave with a pad error, received data", 0, 1);
    tcr_rm_sector_free(h);
}

/* CAND AND SKIPPED ENTRIES */
static void entry_suite(void)
{
    static const int entries[] = {K_CAND, 0, 41, 0, 62, 1, 39, 0, 38, 1, 37, 0, 0, 1, 20, 0};
    table_t table = table_of(8, entries);
    static const int margins[] = {0, 1, 2, 3, 10, 15};
    static const int runs[] = {7, 7, 7, 5, 4, 4};

    /* 30 errors that no trial reaches, no candidates */
    for (int m = 0; m < 6; m++) {
        int h = tcr_rm_sector_clean(800);
        for (int j = 0; j < 30; j++)
            put(h, position(0, 400 + j), random_error(), 0, 15);
        decode(h, 40, margins[m], 1, table);
        char name[64];
        snprintf(name, sizeof name, "skipped entries, margin %d", margins[m]);
        /* the suspect entries 4 and 6 run again in iteration 2 unless skipped */
        expect_status(name, h, 1, 0, 0, 2, 4 + runs[m], 0);
        tcr_rm_sector_free(h);
    }

    /* a table trial accepted in a failing sector is not a recovery */
    static const int plain_30[] = {30, 0};
    int h = tcr_rm_sector_clean(803);
    for (int j = 0; j < 30; j++)
        put(h, position(0, 400 + j), random_error(), 0, 15);
    for (int j = 0; j < 22; j++)
        put(h, position(3, j), random_error(), 0, 15);
    decode(h, 40, 4, 1, table_of(1, plain_30));
    expect_status("table trial in a failing sector", h, 1, 22, 30, 2, 6, 0);
    tcr_rm_sector_free(h);

    /* CAND with 39 candidates is skipped at margin 2 and runs at margin 1 acting as 2 */
    static const int cand_only[] = {K_CAND, 0, 36, 0};
    h = tcr_rm_sector_clean(801);
    for (int j = 0; j < 39; j++)
        put(h, position(2, 200 + j), j < 30 ? random_error() : 0, 1, 5);
    for (int j = 0; j < 3; j++)
        put(h, position(2, 600 + j), random_error(), 0, 15);
    decode(h, 40, 1, 1, table_of(2, cand_only));
    expect_status("CAND above the margin", h, 1, 0, 0, 2, 5, 0);

    /* with 30 candidates the CAND entry runs and repeats trial 0 */
    for (int j = 30; j < 39; j++)
        put(h, position(2, 200 + j), 0, 0, 15);
    for (int j = 0; j < 3; j++)
        put(h, position(2, 600 + j), 0, 0, 15);
    for (int j = 0; j < 6; j++)
        put(h, position(2, 700 + j), random_error(), 0, 15);
    decode(h, 40, 4, 1, table_of(2, cand_only));
    expect_status("CAND below the margin", h, 1, 0, 0, 2, 6, 0);
    tcr_rm_sector_free(h);

    /* a CAND suspect entry takes k = c with suspects first */
    static const int cand_suspect[] = {K_CAND, 1};
    h = tcr_rm_sector_clean(802);
    for (int i = 0; i < 11; i++) {
        int j = 100 + 5 * i;
        put(h, position(1, j), random_error(), 1, 0);
        put(h, position(0, j), random_error(), 0, 15);
    }
    for (int j = 600; j < 620; j++)
        put(h, position(0, j), j < 614 ? random_error() : 0, 1, j < 614 ? 0 : 1);
    decode(h, 40, 4, 1, table_of(1, cand_suspect));
    expect_status("CAND suspect entry", h, 0, 36, 31, 2, 6, 1);
    tcr_rm_sector_free(h);
}

int main(void)
{
    test_state = 12345;
    channel_suite();
    reopen_suite();
    provisional_suite();
    plain_among_suspects();
    cap_suite();
    suspect_suite();
    window_suite();
    suspect_cap();
    corner_suite();
    entry_suite();

    printf("retry model self-test: %d checks, %d failed\n", checks, failures);
    printf("%s\n", failures ? "FAIL" : "PASS");
    return failures != 0;
}
