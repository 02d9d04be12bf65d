#include <ctype.h>
#include <dirent.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../sw/tcr_regs.h"
#include "tcr_chan_track.h"
#include "tcr_code.h"
#include "tcr_model.h"
#include "tcr_twin_units.h"

#define LATENCY 1344
#define BEATS 512
#define ZONE_PARTS 32
#define NOISE_OFF 200.0
#define DENSITY 2.0
#define OMEGA 1.005
#define CASE_DIR "dv/tests/cases"
#define SYMBOLS 3440
#define INTERLEAVES 4
#define RELIABILITY_UNIT 0.1 /* noise sigma per reliability step */
#define NOISY_BER 1.5e-3      /* case file check BER allowed for the noisy scenario */

/* BENCH STATE */
static struct {
    long long cycle;
    int read_gate;
    int zone_sel;
    unsigned zone_valid;
    int seen_given;
    long long output_first; /* first beat of the sector being output, -1 if none */
    int beats;
    long long last_tlast;
    long long stall_until; /* tready low before this cycle */
    int erase_cfg;
    int failures;
} bench = {.output_first = -1, .last_tlast = -1};

typedef struct {
    long long first_bit;
    long long last_tap_cycle;
    int seq;
    int fail;
    int overrun_before;
    int corrected;   /* -1 where the bench cannot tell */
    int erasures;
    int erase_cfg;
    int noisy;
    int candidates[4];     /* invalid-codeword candidates per interleave, ascending */
    short candidate[4][64];
    int boundary_symbol;   /* first symbol after a failed block, -1 if none */
    int list_count[4];     /* lists from the bench's own detector run */
    short list[4][40];
    unsigned char user[TWIN_USER_BYTES];
    unsigned char care[TWIN_USER_BYTES];
} expected_t;

static expected_t expected[64];
static int expected_count;
static int expected_head;

static void check(int ok, const char *what, long long got, long long want)
{
    if (!ok) {
        bench.failures++;
        if (bench.failures <= 20)
            printf("FAIL %s: got %lld, expected %lld\n", what, got, want);
    }
}

/* ZONE FIELDS */
static void put_field(uint32_t *part, int offset, int width, long long value)
{
    for (int b = 0; b < width; b++) {
        int bit = offset + b;
        uint32_t mask = 1u << (bit % 32);
        if ((value >> b) & 1)
            part[bit / 32] |= mask;
        else
            part[bit / 32] &= ~mask;
    }
}

/* Interpolator output per NRZ level a[k - i]: 4 LSB per ADC LSB times half
   the 16 LSB transition peak, over the two transitions next to the bit. */
static double lorentz_step(int i)
{
    double half_width = DENSITY / 2.0;
    double x0 = i / half_width;
    double x1 = (i - 1) / half_width;
    return 32.0 * (1.0 / (1.0 + x0 * x0) - 1.0 / (1.0 + x1 * x1));
}

/* Least-squares equalizer to the target G (a[k-2] - a[k-4]) on the noiseless
   Lorentzian response. The detector reads a[k] from z[k+2], so decisions line
   up with the written bits. */
static void design_equalizer(double *tap)
{
    const double gain = 40.0;
    double normal[10][11] = {{0}};

    for (int i = -60; i < 75; i++) {
        double row[10];
        double target = i == 2 ? gain : i == 4 ? -gain : 0.0;
        for (int t = 0; t < 10; t++)
            row[t] = lorentz_step(i - t);
        for (int r = 0; r < 10; r++) {
            for (int c = 0; c < 10; c++)
                normal[r][c] += row[r] * row[c];
            normal[r][10] += row[r] * target;
        }
    }
    for (int p = 0; p < 10; p++) {
        for (int r = p + 1; r < 10; r++) {
            double f = normal[r][p] / normal[p][p];
            for (int c = p; c <= 10; c++)
                normal[r][c] -= f * normal[p][c];
        }
    }
    for (int r = 9; r >= 0; r--) {
        double sum = normal[r][10];
        for (int c = r + 1; c < 10; c++)
            sum -= normal[r][c] * tap[c];
        tap[r] = sum / normal[r][r];
    }
}

static void design_zone(uint32_t *part)
{
    double tap[10];

    memset(part, 0, ZONE_PARTS * sizeof *part);
    design_equalizer(tap);
    put_field(part, TCR_F_OMEGA, TCR_W_OMEGA, llround(OMEGA * 16777216.0));
    put_field(part, TCR_F_START_PHASE, TCR_W_START_PHASE, 0x4C0000);
    for (int t = 0; t < 10; t++)
        put_field(part, TCR_F_EQ_TAP(t), TCR_W_EQ_TAP, lround(tap[t] * 256.0));
    put_field(part, TCR_F_EQ_GAIN, TCR_W_EQ_GAIN, 256);
    put_field(part, TCR_F_SLICE_THR, TCR_W_SLICE_THR, 40);
    put_field(part, TCR_F_DET_Q(0, 2), TCR_W_DET_Q, 128);
    put_field(part, TCR_F_RESP(2), TCR_W_RESP, 40);
    put_field(part, TCR_F_RESP(4), TCR_W_RESP, -40);
    put_field(part, TCR_F_DTAB(0), TCR_W_DTAB, 0xAAAAAAAAll);
    put_field(part, TCR_F_DTAB(1), TCR_W_DTAB, 0xAAAAAAAAll);
}

/* Decisions lag the written bits by this many bits (equalizer delay). */
static int decision_delay;
static double channel_density = DENSITY;
static double design_snr;
static double noisy_snr; /* 0 when the zone has no check run to go by */

/* Four 256-bit words in hex, word 0 first, most significant digit first. A
   comment line may give the equalizer delay. */
static int load_zone(const char *path, uint32_t *part)
{
    FILE *file = fopen(path, "r");
    char line[512];
    int words = 0;
    double check_bits = 0.0;

    if (!file)
        return 0;
    memset(part, 0, ZONE_PARTS * sizeof *part);
    while (words < 4 && fgets(line, sizeof line, file)) {
        char digits[80];
        int count = 0;
        char *p = line;
        while (isspace((unsigned char)*p))
            p++;
        if (*p == '#' || *p == '/' || *p == '\0') {
            const char *delay = strstr(p, "Equalizer delay ");
            const char *density = strstr(p, "--density ");
            const char *snr = strstr(p, "--snr ");
            const char *bits = strstr(p, "check runs of ");
            double check_snr;
            int errors;
            if (delay)
                decision_delay = atoi(delay + strlen("Equalizer delay "));
            if (density)
                channel_density = atof(density + strlen("--density "));
            if (snr)
                design_snr = atof(snr + strlen("--snr "));
            if (bits)
                check_bits = atof(bits + strlen("check runs of "));
            if (sscanf(p, "// %lf dB: %d bit errors", &check_snr, &errors) == 2 && check_bits > 0.0 &&
                errors <= NOISY_BER * check_bits && (noisy_snr == 0.0 || check_snr < noisy_snr))
                noisy_snr = check_snr;
            continue;
        }
        if (p[0] == '0' && (p[1] == 'x' || p[1] == 'X'))
            p += 2;
        for (; *p && count < 70; p++) {
            if (isxdigit((unsigned char)*p))
                digits[count++] = *p;
            else if (*p != '_')
                break;
        }
        if (count != 64) {
            fclose(file);
            return -1;
        }
        for (int d = 0; d < 8; d++) {
            char chunk[9];
            memcpy(chunk, digits + 56 - 8 * d, 8);
            chunk[8] = '\0';
            part[8 * words + d] = (uint32_t)strtoul(chunk, NULL, 16);
        }
        words++;
    }
    fclose(file);
    return words == 4 ? 1 : -1;
}

static long long zone_field(const uint32_t *part, int offset, int width)
{
    long long value = 0;
    for (int b = 0; b < width; b++)
        value |= (long long)((part[(offset + b) / 32] >> ((offset + b) % 32)) & 1u) << b;
    return value;
}

/* RELIABILITY SCALE */
static int dtab_bit(const twin_fields_t *f, int c, int y)
{
    return (int)((f->dtab[c] >> y) & 1u);
}

static long long threshold(const twin_fields_t *f, int h, int b)
{
    int m = b < 2 ? 0 : b < 4 ? 1 : 2;
    long long t = 128LL * f->det_thr[h & 1][b];
    for (int j = 0; j < 3; j++)
        for (int i = 1; i + j <= 4; i++)
            t += (long long)f->det_q[m][j] * f->resp[i + j] * (((h >> (i - 1)) & 1) ? 1 : -1);
    return t;
}

/* Decisions and reliabilities recomputed from z for a read's ready words,
   which begin at word 16. */
static int check_reliability(const twin_fields_t *f, const signed char *z, const unsigned char *decision,
                             const unsigned char *reliability, long long bits)
{
    int h = 0;
    int previous = 0;
    int differing = 0;

    for (long long k = 8 * 16; k + 2 < bits; k++) {
        long long filter[3];
        int y = 0;
        int y_flipped = 0;
        int c = h & 1;

        for (int m = 0; m < 3; m++)
            filter[m] = (long long)f->det_q[m][0] * z[k] + (long long)f->det_q[m][1] * z[k + 1] +
                        (long long)f->det_q[m][2] * z[k + 2];
        for (int b = 0; b < 5; b++) {
            long long value = filter[b < 2 ? 0 : b < 4 ? 1 : 2];
            y |= (value >= threshold(f, h, b)) << b;
            y_flipped |= (value >= threshold(f, h ^ 1, b)) << b;
        }
        int a = dtab_bit(f, c, y);
        int r = 15;
        for (int b = 0; b < 5; b++) {
            if (dtab_bit(f, c, y ^ (1 << b)) == a)
                continue;
            long long distance = llabs(filter[b < 2 ? 0 : b < 4 ? 1 : 2] - threshold(f, h, b));
            long long mu = (distance * f->rel_scale[b]) >> (7 + f->rel_shift);
            if (mu < r)
                r = (int)mu;
        }
        if (dtab_bit(f, c ^ 1, y_flipped) != a && previous < r)
            r = previous;

        differing += a != decision[k] || r != reliability[k];
        h = ((h << 1) | a) & 15;
        previous = r;
    }
    return differing;
}

static void calibrate_reliability(uint32_t *part)
{
    static unsigned char decision[60000];
    static unsigned char reliability[60000];
    static signed char z_clean[60000];
    static signed char z_noisy[60000];
    twin_fields_t fields;
    twin_zone_t zone;
    twin_run_log_t log = {.decision = decision, .reliability = reliability};
    int given = 0;

    memcpy(zone.part, part, sizeof zone.part);
    twin_fields_decode(&zone, &fields);
    for (int b = 0; b < 5; b++)
        given |= fields.rel_scale[b] != 0;

    tcr_chan_reset(99);
    tcr_chan_set_rate((double)fields.omega / 16777216.0, 0.0);
    tcr_chan_add_gap(300);
    tcr_chan_add_sector(512, 99);
    tcr_chan_add_gap(200);
    log.bits = tcr_chan_track_length() + decision_delay;

    /* read bit k is track bit k */
    for (int pass = 0; pass < 2; pass++) {
        tcr_chan_set_channel(pass ? design_snr : NOISE_OFF, channel_density, 1.0, 0.0);
        tcr_chan_render((double)fields.start_phase / 16777216.0);
        log.z = pass ? z_noisy : z_clean;
        twin_run_detector(&fields, tcr_chan_adc_sample, &log);
    }
    if (!given) {
        twin_reliability_scale(&fields, z_clean, z_noisy, tcr_chan_sector_bit(0, 2),
                               tcr_chan_sector_bit(0, 3), RELIABILITY_UNIT);
        for (int b = 0; b < 5; b++)
            put_field(part, TCR_F_REL_SCALE(b), TCR_W_REL_SCALE, fields.rel_scale[b]);
        put_field(part, TCR_F_REL_SHIFT, TCR_W_REL_SHIFT, fields.rel_shift);
        twin_run_detector(&fields, tcr_chan_adc_sample, &log);
    }
    printf("reliability scale at %g dB: rel_scale %d %d %d %d %d, rel_shift %d\n", design_snr,
           fields.rel_scale[0], fields.rel_scale[1], fields.rel_scale[2], fields.rel_scale[3],
           fields.rel_scale[4], fields.rel_shift);

    int differing = check_reliability(&fields, z_noisy, decision, reliability, log.bits);
    check(differing == 0, "detector bits differing from the recomputation", differing, 0);
}

/* ONE CYCLE */
static void start_output(void)
{
    const expected_t *e = &expected[expected_head];
    long long first = e->last_tap_cycle + LATENCY;

    if (bench.last_tlast >= 0 && bench.last_tlast + 1 > first)
        first = bench.last_tlast + 1;
    if (bench.cycle < first)
        return;

    check(tcr_twin_pending() > 0, "sector predicted by its first beat", tcr_twin_pending(), 1);
    if (tcr_twin_pending() > 0)
        check(tcr_twin_first_beat_cycle() == first, "first beat cycle", tcr_twin_first_beat_cycle(), first);
    bench.output_first = bench.cycle;
    bench.beats = 0;
}

/* EXPECTED ERASURE LISTS */
#define RUN_BITS 262144

static unsigned char run_decision[RUN_BITS];
static unsigned char run_reliability[RUN_BITS];
static long long run_offset;

static int shifted_sample(long long m)
{
    return tcr_chan_adc_sample(m + run_offset);
}

static void run_detector(const uint32_t *part, long long first_sample)
{
    twin_zone_t zone;
    twin_fields_t fields;
    twin_run_log_t log = {.decision = run_decision, .reliability = run_reliability};

    memcpy(zone.part, part, sizeof zone.part);
    twin_fields_decode(&zone, &fields);
    run_offset = first_sample;
    log.bits = tcr_chan_track_length() + decision_delay + 64;
    if (log.bits > RUN_BITS)
        log.bits = RUN_BITS;
    twin_run_detector(&fields, shifted_sample, &log);
}

/* The streaming rule leaves the cap candidates of lowest score, the earlier
   symbol first among equal scores, so the bench sorts instead. */
static void expect_lists(expected_t *e)
{
    static int score[SYMBOLS];
    static int candidate[SYMBOLS];
    int nibble_score[8600];
    int nibble_invalid[8600];
    int edc_failed[215];
    const unsigned char *bit = run_decision + e->first_bit;
    const unsigned char *rel = run_reliability + e->first_bit;
    int thr_edc = e->erase_cfg & 15;
    int thr_low = (e->erase_cfg >> 4) & 15;
    int cap = (e->erase_cfg >> 8) & 63;
    int previous = bit[-1];
    int count = 0;

    if (cap > 40)
        cap = 40;
    for (int block = 0; block < 215; block++) {
        int syndrome = 0;
        int levels = 0;
        for (int w = 0; w < 41; w++) {
            int word = 0;
            int lowest = 15;
            for (int b = 0; b < 5; b++) {
                int n = 205 * block + 5 * w + b;
                int nrzi_rel = rel[n] < rel[n - 1] ? rel[n] : rel[n - 1];
                word = (word << 1) | (bit[n] ^ previous);
                previous = bit[n];
                if (w < 40)
                    syndrome = tcr_code_edc_step(syndrome, bit[n]);
                else
                    levels = (levels << 1) | bit[n];
                lowest = nrzi_rel < lowest ? nrzi_rel : lowest;
            }
            if (w < 40) {
                int value;
                nibble_invalid[count] = !tcr_code_decode(word, &value);
                nibble_score[count++] = lowest;
            }
        }
        edc_failed[block] = tcr_code_edc_final(syndrome, levels) != 0;
    }

    for (int p = 0; p < SYMBOLS; p++) {
        int invalid = 0;
        score[p] = 15;
        for (int v = 10 * p / 4; v <= (10 * p + 9) / 4; v++) {
            score[p] = nibble_score[v] < score[p] ? nibble_score[v] : score[p];
            invalid |= nibble_invalid[v];
        }
        int failed = edc_failed[p / 16] || (p % 16 == 0 && p > 0 && edc_failed[p / 16 - 1]);
        candidate[p] = (failed && score[p] <= thr_edc) || score[p] <= thr_low || invalid;
    }

    e->erasures = 0;
    for (int i = 0; i < INTERLEAVES; i++) {
        int n = 0;
        for (int level = 0; level <= 15 && n < cap; level++)
            for (int p = i; p < SYMBOLS && n < cap; p += INTERLEAVES)
                if (candidate[p] && score[p] == level)
                    e->list[i][n++] = (short)(p / INTERLEAVES);
        for (int a = 1; a < n; a++)
            for (int b = a; b > 0 && e->list[i][b - 1] > e->list[i][b]; b--) {
                short t = e->list[i][b];
                e->list[i][b] = e->list[i][b - 1];
                e->list[i][b - 1] = t;
            }
        e->list_count[i] = n;
        e->erasures += n;
    }
}

/* Lists hold ascending indices within the cap, and add up to sts_erasures. */
static void check_lists(const expected_t *e)
{
    int cap = (e->erase_cfg >> TCR_ERASE_CAP_SHIFT) & 63;
    int total = 0;
    int ordered = 1;
    int differing = 0;

    if (cap > 40)
        cap = 40;
    for (int i = 0; i < INTERLEAVES; i++) {
        int count = tcr_twin_erasure_count(i);
        int found = 0;

        check(count >= 0 && count <= cap, "erasure list length", count, cap);
        total += count;
        differing += count != e->list_count[i];
        for (int n = 0; n < count; n++) {
            if (n > 0)
                ordered &= tcr_twin_erasure_index(i, n) > tcr_twin_erasure_index(i, n - 1);
            if (n < e->list_count[i])
                differing += tcr_twin_erasure_index(i, n) != e->list[i][n];
            for (int c = 0; c < e->candidates[i]; c++)
                found += tcr_twin_erasure_index(i, n) == e->candidate[i][c];
        }

        /* invalid codewords are candidates whatever their score */
        if (!e->noisy && e->erase_cfg == TCR_ERASE_CFG_RESET)
            check(found == e->candidates[i], "invalid codewords on the erasure list", found,
                  e->candidates[i]);
    }
    if (e->boundary_symbol >= 0) {
        int listed = 0;
        int i = e->boundary_symbol % INTERLEAVES;
        for (int n = 0; n < tcr_twin_erasure_count(i); n++)
            listed |= tcr_twin_erasure_index(i, n) == e->boundary_symbol / INTERLEAVES;
        check(listed, "first symbol after a failed block on the erasure list", listed, 1);
    }
    check(ordered, "erasure list order", 0, 1);
    check(differing == 0, "erasure list entries differing from the bench", differing, 0);
    check(total == tcr_twin_erasures(), "erasure lists against sts_erasures", total, tcr_twin_erasures());

    if (e->noisy) {
        const twin_result_t *r = twin_head_result();
        printf("  %s: lists %d %d %d %d, corrected %d (%d on a list), EDC failures %d\n",
               tcr_twin_fail() ? "FAILED" : "decoded", tcr_twin_erasure_count(0), tcr_twin_erasure_count(1),
               tcr_twin_erasure_count(2), tcr_twin_erasure_count(3), tcr_twin_corrected(),
               r ? r->corrected_on_list : -1, r ? r->edc_failures : -1);
    }
}

static void check_delivered(void)
{
    const expected_t *e = &expected[expected_head++];
    int mismatches = 0;

    printf("sector seq %d: D %lld, c(k_last) %lld, first beat %lld, tlast %lld\n", tcr_twin_seq(),
           tcr_twin_first_bit(), e->last_tap_cycle, bench.output_first, bench.cycle);
    for (int i = 0; i < TWIN_USER_BYTES; i++)
        mismatches += e->care[i] && tcr_twin_byte(i) != e->user[i];
    check(mismatches == 0, "user bytes differing", mismatches, 0);
    check(tcr_twin_fail() == e->fail, "sts_fail", tcr_twin_fail(), e->fail);
    check(tcr_twin_seq() == e->seq, "sts_seq", tcr_twin_seq(), e->seq);
    check(tcr_twin_overrun_before() == e->overrun_before, "sts_overrun_before", tcr_twin_overrun_before(),
          e->overrun_before);
    check(tcr_twin_first_bit() == e->first_bit, "first data bit D", tcr_twin_first_bit(), e->first_bit);
    if (e->corrected >= 0)
        check(tcr_twin_corrected() == e->corrected, "sts_corrected", tcr_twin_corrected(), e->corrected);
    if (e->erasures >= 0)
        check(tcr_twin_erasures() == e->erasures, "sts_erasures", tcr_twin_erasures(), e->erasures);
    check(tcr_twin_erase_cfg() == e->erase_cfg, "ERASE_CFG of the sector", tcr_twin_erase_cfg(),
          e->erase_cfg);
    check_lists(e);
}

/* The output side is modelled here from the written sectors alone: first beat
   at c(k_last) + L or after the previous tlast, 512 beats taken while tready is
   high. evt_sync_found is answered one cycle after the twin counts a mark. */
static void step(int rst_n, int apb_write, unsigned paddr, unsigned pwdata)
{
    int sync_seen = 0;
    int tlast = 0;

    if (!rst_n) {
        bench.output_first = -1;
        bench.last_tlast = -1;
        bench.seen_given = 0;
        expected_head = expected_count;
    } else if (tcr_twin_event_count(0) > bench.seen_given) {
        sync_seen = 1;
        bench.seen_given++;
    }

    if (rst_n && bench.output_first < 0 && expected_head < expected_count)
        start_output();
    if (bench.output_first >= 0 && bench.cycle >= bench.stall_until && ++bench.beats == BEATS)
        tlast = 1;

    long long adc = tcr_chan_adc_word(bench.cycle);
    tcr_twin_cycle(rst_n, adc, bench.read_gate, bench.zone_sel, apb_write, (int)paddr, pwdata, 15, 0,
                   tlast, sync_seen);

    if (tlast) {
        check_delivered();
        tcr_twin_pop();
        bench.output_first = -1;
        bench.last_tlast = bench.cycle;
    }
    bench.cycle++;
}

static void idle(int cycles)
{
    for (int i = 0; i < cycles; i++)
        step(1, 0, 0, 0);
}

static void apb(unsigned addr, unsigned data)
{
    step(1, 1, addr, data);
    step(1, 0, 0, 0);
}

/* SCENARIOS */
typedef struct {
    int sectors;
    int seed;
    int zone_first;
    int zone_after; /* zone_sel from the middle of the first sector on */
    int cut;        /* gate falls at c(k_last) + cut_delta of sector cut - 1, 0 after the track */
    int cut_delta;
    int corrupt;    /* sector 0 gets a data symbol error, sector 1 a check symbol error */
    int stall;      /* tready low until sector 2 of 4 is dropped */
    int mark_flips; /* NRZI bits flipped in the mark of sector 0 */
    int bad_word;   /* sector 0 codeword 5 replaced by the invalid word 00000 */
    int errors;     /* 20 symbol errors per interleave in sector 0, 21 in interleave 2 of sector 1 */
    int erasures;   /* 40 invalid codewords in interleave 3 of sector 0, in interleave 0 of sector 1 */
    int capped;     /* ERASE_CFG cap 8 against 12 invalid codewords in interleave 1 */
    int boundary;   /* sector 0 gets a flipped last level of a block */
    int erase_cfg;  /* ERASE_CFG of the read, 0 for its reset value */
    double snr;     /* 0 for no noise */
} plan_t;

/* FAULTS */
typedef struct {
    int original[SYMBOLS];
    int received[SYMBOLS]; /* as the detector reads it back */
    int fails[INTERLEAVES];
    int miscorrects;       /* interleave 0 decodes to a wrong word */
    int boundary_symbol;
    int candidates[INTERLEAVES];
    short candidate[INTERLEAVES][64];
} fault_t;

static void symbol_error(fault_t *f, int sector, int p, int value)
{
    tcr_chan_corrupt_symbol(sector, p, value);
    f->received[p] ^= value;
}

static void add_candidate(fault_t *f, int p)
{
    int i = p % INTERLEAVES;
    int n = f->candidates[i]++;

    while (n > 0 && f->candidate[i][n - 1] > p / INTERLEAVES) {
        f->candidate[i][n] = f->candidate[i][n - 1];
        n--;
    }
    f->candidate[i][n] = (short)(p / INTERLEAVES);
}

/* Replaces a codeword that carries bits of symbol p alone by 00000. */
static void invalid_word(fault_t *f, int sector, int p)
{
    int first = (10 * p + (p & 1 ? 2 : 0)) / 4;
    int shift = p & 1 ? 4 : 6;

    tcr_chan_set_codeword(sector, first + first / 40, 0x00);
    f->received[p] &= ~(15 << shift);
    add_candidate(f, p);
}

static void apply_faults(const plan_t *plan, fault_t *fault)
{
    for (int s = 0; s < 2 && s < plan->sectors; s++)
        for (int p = 0; p < SYMBOLS; p++)
            fault[s].original[p] = fault[s].received[p] = tcr_chan_disk_symbol(s, p);

    if (plan->corrupt) {
        symbol_error(&fault[0], 0, 100, 0x155);
        symbol_error(&fault[1], 1, 3300, 0x001);
    }
    if (plan->bad_word) {
        tcr_chan_set_codeword(0, 5, 0x00);
        fault[0].received[2] &= ~(15 << 6);
        add_candidate(&fault[0], 2);
    }

    /* at the reach of the code, pad and check symbols included */
    if (plan->errors) {
        for (int i = 0; i < INTERLEAVES; i++)
            for (int n = 0; n < 20; n++)
                symbol_error(&fault[0], 0, 4 * ((819 + 37 * n) % 860) + i, 1 + (97 * n + 13 * i) % 1023);
        for (int n = 0; n < 21; n++)
            symbol_error(&fault[1], 1, 4 * ((5 + 41 * n) % 860) + 2, 0x2A5);
        for (int n = 0; n < 3; n++)
            symbol_error(&fault[1], 1, 4 * (100 + 300 * n), 0x0F0);
        fault[1].fails[2] = 1;
    }

    /* 40 erasures with a pad symbol, then 40 erasures and one error */
    if (plan->erasures) {
        invalid_word(&fault[0], 0, 4 * 819 + 3);
        for (int n = 0; n < 39; n++)
            invalid_word(&fault[0], 0, 4 * (20 * n + 5) + 3);
        for (int n = 0; n < 40; n++)
            invalid_word(&fault[1], 1, 4 * (21 * n + 2));
        symbol_error(&fault[1], 1, 4 * 850, 0x001);
        fault[1].miscorrects = 1;
    }

    if (plan->capped) {
        for (int n = 0; n < 12; n++)
            invalid_word(&fault[0], 0, 4 * (60 * n + 30) + 1);
    }

    fault[0].boundary_symbol = fault[1].boundary_symbol = -1;
    if (plan->boundary) {
        int block = tcr_chan_flip_block_end(0, 50);
        check(block >= 50, "block with a flippable last level", block, 50);
        if (block >= 50) {
            fault[0].boundary_symbol = 16 * (block + 1);
            fault[0].received[16 * (block + 1)] ^= 1;
        }
    }
}

static void expect_sector(expected_t *e, const fault_t *f)
{
    int out[SYMBOLS];

    e->corrected = 0;
    e->fail = f->miscorrects;
    e->boundary_symbol = f->boundary_symbol;
    memcpy(e->candidates, f->candidates, sizeof e->candidates);
    memcpy(e->candidate, f->candidate, sizeof e->candidate);
    memset(e->user, 0, sizeof e->user);
    memset(e->care, 1, sizeof e->care);
    for (int i = 0; i < INTERLEAVES; i++)
        e->fail |= f->fails[i];
    for (int p = 0; p < SYMBOLS; p++) {
        int i = p % INTERLEAVES;
        out[p] = f->fails[i] ? f->received[p] : f->original[p];
        if (!f->fails[i])
            e->corrected += f->received[p] != f->original[p];
        if (f->miscorrects && i == 0 && p < 3277) {
            e->care[p * 10 / 8] = 0;
            e->care[(p * 10 + 9) / 8] = 0;
        }
    }
    if (f->miscorrects)
        e->corrected = -1;
    for (int n = 0; n < 8 * TWIN_USER_BYTES; n++)
        if ((out[n / 10] >> (9 - n % 10)) & 1)
            e->user[n / 8] |= (unsigned char)(0x80 >> (n % 8));
}

static void load_zone_table(int zone, const uint32_t *part)
{
    for (int w = 0; w < 4; w++)
        for (int d = 0; d < 8; d++)
            apb(TCR_ZONE_ADDR(TCR_ZONE_SHADOW, zone, w, d), part[8 * w + d]);
    apb(TCR_ZONE_COMMIT, 1u << zone);
}

static void run_read(const uint32_t *part, const plan_t *plan)
{
    long long omega = zone_field(part, TCR_F_OMEGA, TCR_W_OMEGA);
    long long phase = zone_field(part, TCR_F_START_PHASE, TCR_W_START_PHASE);
    int erase_cfg = plan->capped ? 0x0826 : plan->erase_cfg ? plan->erase_cfg : (int)TCR_ERASE_CFG_RESET;
    static fault_t fault[2];

    if (bench.erase_cfg != erase_cfg) {
        apb(TCR_ERASE_CFG, (unsigned)erase_cfg);
        bench.erase_cfg = erase_cfg;
    }

    long long start = bench.cycle;
    int seq_base = tcr_twin_event_count(0);
    long long last_tap[16];

    memset(fault, 0, sizeof fault);
    tcr_chan_reset(plan->seed);
    tcr_chan_set_channel(plan->snr > 0.0 ? plan->snr : NOISE_OFF, channel_density, 1.0, 0.0);
    tcr_chan_set_rate((double)omega / 16777216.0, 0.0);
    tcr_chan_add_gap(300);
    for (int s = 0; s < plan->sectors; s++) {
        if (s > 0)
            tcr_chan_add_gap(64);
        tcr_chan_add_sector(512, plan->seed * 16 + s);
    }
    tcr_chan_add_gap(200);
    apply_faults(plan, fault);
    if (plan->mark_flips)
        tcr_chan_corrupt_mark(0, plan->mark_flips);

    /* ADC word t is on the port in cycle t, and read bit k is track bit k */
    tcr_chan_render(8.0 * (double)(start + 20) + (double)phase / 16777216.0);
    run_detector(part, 8 * (start + 20));

    for (int s = 0; s < plan->sectors; s++) {
        long long position = phase + (tcr_chan_sector_bit(s, 3) + decision_delay) * omega;
        last_tap[s] = start + 20 + (((position >> 24) + 4) >> 3);
    }

    long long end_bit = tcr_chan_track_length() - 1;
    long long gate_low = start + 20 + ((((phase + end_bit * omega) >> 24) + 4) >> 3);
    if (plan->cut > 0)
        gate_low = last_tap[plan->cut - 1] + plan->cut_delta;

    if (plan->stall)
        bench.stall_until = last_tap[1] + LATENCY + 200;

    int searched = (bench.zone_valid >> plan->zone_first & 1) && plan->mark_flips <= TWIN_SYNC_MAX_ERR;
    for (int s = 0; s < plan->sectors && searched; s++) {
        if (last_tap[s] >= gate_low)
            break;
        if (plan->stall && s == 2)
            continue;
        expected_t *e = &expected[expected_count++];
        e->overrun_before = plan->stall && s == 3;
        e->first_bit = tcr_chan_sector_bit(s, 2) + decision_delay;
        e->last_tap_cycle = last_tap[s];
        e->seq = (seq_base + s) & 0xFFFF;
        e->erase_cfg = erase_cfg;
        e->noisy = plan->snr > 0.0;
        if (s < 2) {
            expect_sector(e, &fault[s]);
        } else {
            e->fail = 0;
            e->corrected = 0;
            e->boundary_symbol = -1;
            memset(e->candidates, 0, sizeof e->candidates);
            memset(e->care, 1, sizeof e->care);
            for (int i = 0; i < TWIN_USER_BYTES; i++)
                e->user[i] = (unsigned char)tcr_chan_user_byte(s, i);
        }
        expect_lists(e);
        if (e->noisy)
            e->corrected = -1;
    }

    bench.zone_sel = plan->zone_first;
    bench.read_gate = 1;
    while (bench.cycle < gate_low) {
        if (bench.cycle == last_tap[0] - 2000)
            bench.zone_sel = plan->zone_after;
        idle(1);
    }
    bench.read_gate = 0;
    idle(LATENCY + BEATS + 100);
}

static void expect_counts(const char *name, const int *want)
{
    static const char *kind[6] = {"sync found", "sync timeout", "sector end", "abort", "overrun",
                                  "zone error"};
    char what[128];

    for (int k = 0; k < 6; k++) {
        snprintf(what, sizeof what, "%s: %s events", name, kind[k]);
        check(tcr_twin_event_count(k) == want[k], what, tcr_twin_event_count(k), want[k]);
    }
    snprintf(what, sizeof what, "%s: sectors delivered", name);
    check(expected_head == expected_count, what, expected_head, expected_count);
    snprintf(what, sizeof what, "%s: sectors left pending", name);
    check(tcr_twin_pending() == 0, what, tcr_twin_pending(), 0);
}

static int run_suite(uint32_t *part, const char *source)
{
    static const plan_t single = {.sectors = 1, .seed = 1};
    static const plan_t three = {.sectors = 3, .seed = 2};
    static const plan_t zone_switch = {.sectors = 2, .seed = 3, .zone_after = 5};
    static const plan_t corrupted = {.sectors = 2, .seed = 4, .corrupt = 1};
    static const plan_t abort_at_last_tap = {.sectors = 2, .seed = 5, .cut = 2};
    static const plan_t cut_after_last_tap = {.sectors = 2, .seed = 6, .cut = 2, .cut_delta = 1};
    static const plan_t invalid_zone = {.sectors = 1, .seed = 7, .zone_first = 7, .zone_after = 7};
    static const plan_t overrun = {.sectors = 4, .seed = 8, .stall = 1};
    static const plan_t one_mark_error = {.sectors = 2, .seed = 10, .mark_flips = 1};
    static const plan_t two_mark_errors = {.sectors = 2, .seed = 13, .mark_flips = 2};
    static const plan_t three_mark_errors = {.sectors = 2, .seed = 11, .mark_flips = 3};
    static const plan_t invalid_word = {.sectors = 1, .seed = 12, .bad_word = 1};
    static const plan_t after_reset = {.sectors = 2, .seed = 9};
    static const plan_t symbol_errors = {.sectors = 2, .seed = 14, .errors = 1};
    static const plan_t erasures = {.sectors = 2, .seed = 15, .erasures = 1};
    static const plan_t capped = {.sectors = 1, .seed = 16, .capped = 1};
    static const plan_t every_symbol = {.sectors = 1, .seed = 18, .erase_cfg = 0x28F6};
    static const plan_t block_boundary = {.sectors = 2, .seed = 19, .boundary = 1, .erase_cfg = 0x282F};
    const plan_t noisy = {.sectors = 4, .seed = 17, .snr = noisy_snr};

    memset(&bench, 0, sizeof bench);
    bench.output_first = -1;
    bench.last_tlast = -1;
    expected_count = 0;
    expected_head = 0;
    calibrate_reliability(part);
    printf("zone: %s, density %g, omega 0x%07llx, start_phase 0x%06llx, decision delay %d\n", source,
           channel_density, zone_field(part, TCR_F_OMEGA, TCR_W_OMEGA),
           zone_field(part, TCR_F_START_PHASE, TCR_W_START_PHASE), decision_delay);

    /* reset, then the table clear */
    tcr_twin_reset();
    for (int i = 0; i < 4; i++)
        step(0, 0, 0, 0);
    idle(70);
    load_zone_table(0, part);
    load_zone_table(5, part);
    bench.zone_valid = (1u << 0) | (1u << 5);
    apb(TCR_ZONE_VALID, bench.zone_valid);
    idle(100);

    run_read(part, &single);
    expect_counts("single sector", (const int[]){1, 0, 1, 0, 0, 0});
    run_read(part, &three);
    expect_counts("three back-to-back sectors", (const int[]){4, 0, 4, 0, 0, 0});
    run_read(part, &zone_switch);
    expect_counts("back-to-back with a zone switch", (const int[]){6, 0, 6, 0, 0, 0});
    run_read(part, &corrupted);
    expect_counts("corrupted symbols", (const int[]){8, 0, 8, 0, 0, 0});
    run_read(part, &abort_at_last_tap);
    expect_counts("gate low at c(k_last)", (const int[]){10, 0, 9, 1, 0, 0});
    run_read(part, &cut_after_last_tap);
    expect_counts("gate low at c(k_last) + 1", (const int[]){12, 0, 11, 1, 0, 0});
    run_read(part, &invalid_zone);
    expect_counts("invalid zone", (const int[]){12, 0, 11, 1, 0, 1});
    run_read(part, &overrun);
    expect_counts("output stalled past both slots", (const int[]){16, 0, 15, 1, 1, 1});
    run_read(part, &one_mark_error);
    expect_counts("mark with one bit error", (const int[]){18, 0, 17, 1, 1, 1});
    run_read(part, &three_mark_errors);
    expect_counts("mark with three bit errors", (const int[]){18, 1, 17, 1, 1, 1});
    run_read(part, &invalid_word);
    expect_counts("invalid codeword", (const int[]){19, 1, 18, 1, 1, 1});
    run_read(part, &symbol_errors);
    expect_counts("symbol errors at and beyond reach", (const int[]){21, 1, 20, 1, 1, 1});
    run_read(part, &erasures);
    expect_counts("40 erasures, then 40 erasures and an error", (const int[]){23, 1, 22, 1, 1, 1});
    run_read(part, &capped);
    expect_counts("erasure list cap", (const int[]){24, 1, 23, 1, 1, 1});
    run_read(part, &every_symbol);
    expect_counts("every symbol a candidate", (const int[]){25, 1, 24, 1, 1, 1});

    run_read(part, &two_mark_errors);
    expect_counts("mark with two bit errors", (const int[]){27, 1, 26, 1, 1, 1});

    /* a reset between reads restarts the counts and the sequence number */
    for (int i = 0; i < 3; i++)
        step(0, 0, 0, 0);
    idle(70);
    bench.erase_cfg = TCR_ERASE_CFG_RESET;
    load_zone_table(0, part);
    bench.zone_valid = 1u << 0;
    apb(TCR_ZONE_VALID, bench.zone_valid);
    run_read(part, &after_reset);
    expect_counts("two back-to-back sectors after a reset", (const int[]){2, 0, 2, 0, 0, 0});
    run_read(part, &block_boundary);
    expect_counts("decision error on a block's last bit", (const int[]){4, 0, 4, 0, 0, 0});

    if (noisy_snr > 0.0) {
        printf("four sectors at %g dB:\n", noisy_snr);
        run_read(part, &noisy);
        expect_counts("sectors with noise", (const int[]){8, 0, 8, 0, 0, 0});
    }

    check(tcr_twin_debug_count(0) == 0, "pslverr mismatches", tcr_twin_debug_count(0), 0);
    check(tcr_twin_debug_count(1) == 0, "twin internal errors", tcr_twin_debug_count(1), 0);
    check(tcr_twin_debug_count(2) == 0, "tlast with no sector in a slot", tcr_twin_debug_count(2), 0);

    printf("%lld cycles, %d sectors checked: %s\n", bench.cycle, expected_count,
           bench.failures ? "FAIL" : "PASS");
    return bench.failures;
}

/* CLOSED LOOPS */
/* The suites above expect the open-loop positions, so they run with the loop
   fields cleared. */
static void open_loop(uint32_t *part)
{
    put_field(part, TCR_F_KP_ACQ, TCR_W_LOOP_SHIFT, 0);
    put_field(part, TCR_F_LMS_SHIFT, TCR_W_ADAPT_SHIFT, 0);
    put_field(part, TCR_F_GAIN_SHIFT, TCR_W_ADAPT_SHIFT, 0);
    put_field(part, TCR_F_DC_SHIFT, TCR_W_ADAPT_SHIFT, 0);
}

typedef struct {
    double ppm;
    double offset;  /* bit 0 this many bits after a bit centre */
    double snr;     /* 0 for no noise */
    int sectors;
    int seed;
    int frozen;     /* timing loop frozen from the rise */
    double burst;   /* noise in LSB over blocks 40 to 51 of sector 0, 0 for none */
} loop_plan_t;

#define PREDICTIONS 64

/* Output side driven from the twin's own first-beat cycles; each sector is
   checked against the written data and the track geometry. */
static int loop_output(const loop_plan_t *plan, double step_samples, int *beats)
{
    int checked = 0;

    if (tcr_twin_pending() == 0 || bench.cycle < tcr_twin_first_beat_cycle())
        return 0;
    if (++*beats < BEATS)
        return 0;
    *beats = 0;

    int seq = tcr_twin_seq();
    for (int s = 0; s < plan->sectors; s++) {
        long long data = tcr_chan_sector_bit(s, 2);
        double slip = (tcr_twin_sector_first_sample(seq) - tcr_chan_bit_sample(data + decision_delay)) / step_samples;
        if (slip < -0.5 || slip > 0.5)
            continue;
        int mismatches = 0;
        for (int i = 0; i < TWIN_USER_BYTES; i++)
            mismatches += tcr_twin_byte(i) != tcr_chan_user_byte(s, i);
        double last = tcr_chan_bit_sample(tcr_chan_sector_bit(s, 3) + decision_delay);
        long long estimate = ((long long)floor(last) + 4) >> 3;
        long long last_tap = tcr_twin_last_tap_cycle();
        int burst = plan->burst != 0.0 && s == 0;
        check(mismatches == 0 || ((plan->snr != 0.0 || burst) && tcr_twin_fail()), "closed loop: bytes differing",
              mismatches, 0);
        if (burst) {
            /* A slip of the loop would turn every symbol after the burst. The
               equalizer's recovery can cost a few blocks right after it. */
            int wrong = 0;
            for (int p = 16 * 60; p < SYMBOLS; p++)
                wrong += tcr_twin_received_symbol(p) != tcr_chan_disk_symbol(s, p);
            check(tcr_twin_fail(), "closed loop: sts_fail of the burst sector", tcr_twin_fail(), 1);
            check(wrong <= 16, "closed loop: symbols wrong after the burst", wrong, 0);
        } else
            check(plan->snr != 0.0 || !tcr_twin_fail(), "closed loop: sts_fail", tcr_twin_fail(), 0);
        check(tcr_twin_first_beat_cycle() == last_tap + LATENCY || tcr_twin_first_beat_cycle() == bench.last_tlast + 1,
              "closed loop: first beat from c(k_last)", tcr_twin_first_beat_cycle(), last_tap + LATENCY);
        if (plan->frozen) {
            check(last_tap == estimate, "frozen loop: c(k_last) of the open loop", last_tap, estimate);
        } else {
            check(last_tap >= estimate - 1 && last_tap <= estimate + 1, "closed loop: c(k_last) against the track",
                  last_tap, estimate);
        }
        printf("  sector %d: D %lld, %+.3f bits from the track's first data bit, c(k_last) %lld (track %lld), %s\n", s,
               tcr_twin_first_bit(), slip, last_tap, estimate, tcr_twin_fail() ? "failed" : "decoded");
        checked = 1;
        break;
    }
    check(checked, "closed loop: delivered sector on a track sector", 0, 1);
    tcr_twin_pop();
    bench.last_tlast = bench.cycle;
    return 1;
}

static void run_loop_read(const uint32_t *part, const loop_plan_t *plan)
{
    long long omega = zone_field(part, TCR_F_OMEGA, TCR_W_OMEGA);
    long long phase = zone_field(part, TCR_F_START_PHASE, TCR_W_START_PHASE);
    double step_samples = (double)omega / 16777216.0 / (1.0 + plan->ppm * 1e-6);
    long long predicted_bit[PREDICTIONS];
    long long predicted_cycle[PREDICTIONS];
    int predictions = 0;
    int mispredicted = 0;
    int delivered = 0;
    int beats = 0;

    if (plan->frozen)
        apb(TCR_LOOP_CFG, TCR_LOOP_FREEZE_TIMING);
    tcr_chan_reset(plan->seed);
    double snr = plan->snr < 0.0 ? design_snr : plan->snr > 0.0 ? plan->snr : NOISE_OFF;
    tcr_chan_set_channel(snr, channel_density, 1.0, 0.0);
    tcr_chan_set_rate((double)omega / 16777216.0, plan->ppm);
    tcr_chan_add_gap(300);
    for (int s = 0; s < plan->sectors; s++) {
        if (s > 0)
            tcr_chan_add_gap(64);
        tcr_chan_add_sector(512, plan->seed * 16 + s);
    }
    tcr_chan_add_gap(200);
    if (plan->burst != 0.0)
        tcr_chan_add_burst(tcr_chan_sector_bit(0, 2) + 40 * 205, 12 * 205, plan->burst);

    /* Read bit k lies plan->offset bits after track bit k + 10 of the first
       preamble. A read that starts in the gap can see its 2T detection straddle
       the preamble's start, which the sync target measures separately. */
    long long start = bench.cycle;
    double first = 8.0 * (double)(start + 20) + (double)phase / 16777216.0 -
                   ((double)(tcr_chan_sector_bit(0, 0) + 10) + plan->offset) * step_samples;
    tcr_chan_render(first);
    long long last = tcr_chan_bit_sample(tcr_chan_sector_bit(plan->sectors - 1, 3) + decision_delay);
    long long gate_low = (last + 4) / 8 + 16;

    bench.zone_sel = 0;
    bench.read_gate = 1;
    bench.last_tlast = -1;
    while (bench.cycle < gate_low + LATENCY + 2 * BEATS + 200) {
        const twin_read_t *read = twin_current_read();
        if (bench.cycle == gate_low)
            bench.read_gate = 0;

        /* c(k) three ADC words ahead, against the value once interpolated */
        if (read->active && read->timing_valid && read->loop.next_bit > 0 && predictions < PREDICTIONS &&
            bench.cycle % 97 == 0) {
            long long bit = read->loop.next_bit + 20;
            long long at = tcr_twin_bit_cycle(bit);
            if (at >= 0) {
                predicted_bit[predictions] = bit;
                predicted_cycle[predictions++] = at;
            }
        }
        for (int i = 0; i < predictions; i++) {
            if (predicted_bit[i] >= 0 && read->active && predicted_bit[i] < read->loop.next_bit) {
                mispredicted += tcr_twin_bit_cycle(predicted_bit[i]) != predicted_cycle[i];
                predicted_bit[i] = -1;
            }
        }

        int sync_seen = 0;
        if (tcr_twin_event_count(0) > bench.seen_given) {
            sync_seen = 1;
            bench.seen_given++;
        }
        int tlast = loop_output(plan, step_samples, &beats);
        delivered += tlast;
        tcr_twin_cycle(1, tcr_chan_adc_word(bench.cycle), bench.read_gate, 0, 0, 0, 0, 0, 0, tlast, sync_seen);
        bench.cycle++;
    }
    check(delivered == plan->sectors, "closed loop: sectors delivered", delivered, plan->sectors);
    check(predictions > 0 && mispredicted == 0, "closed loop: c(k) predicted ahead and later seen", mispredicted, 0);

    double error = ((double)tcr_twin_loop_freq() / 16777216.0 / step_samples - 1.0) * 1e6;
    printf("  LOOP_FREQ 0x%07llx, %+.1f ppm from the written rate; EQ_GAIN %d, EQ_DC %d; %d predictions\n",
           tcr_twin_loop_freq(), error, tcr_twin_eq_gain(), tcr_twin_eq_dc(), predictions);
    if (plan->frozen) {
        check(tcr_twin_loop_freq() == omega, "frozen loop: LOOP_FREQ", tcr_twin_loop_freq(), omega);
        apb(TCR_LOOP_CFG, 0);
    } else {
        check(fabs(error) < 300.0, "closed loop: LOOP_FREQ within 300 ppm of the rate", (long long)error, 0);
    }
}

/* Twin out of reset with zone 0 valid. */
static void start_suite(const uint32_t *part)
{
    memset(&bench, 0, sizeof bench);
    bench.output_first = -1;
    bench.last_tlast = -1;
    tcr_twin_reset();
    for (int i = 0; i < 4; i++)
        step(0, 0, 0, 0);
    idle(70);
    load_zone_table(0, part);
    apb(TCR_ZONE_VALID, 1);
}

static int run_loop_suite(const uint32_t *part, const char *source)
{
    static const loop_plan_t plans[] = {
        {.ppm = 2000.0, .offset = 0.2, .sectors = 2, .seed = 31},
        {.ppm = -2000.0, .offset = 0.7, .sectors = 2, .seed = 32},
        {.ppm = 0.0, .offset = 0.5, .sectors = 1, .seed = 33},
        {.ppm = 1000.0, .offset = 0.4, .snr = -1.0, .sectors = 2, .seed = 34},
        {.ppm = 0.0, .offset = 0.0, .sectors = 1, .seed = 35, .frozen = 1},
        {.ppm = 0.0, .offset = 0.8, .sectors = 2, .seed = 36, .burst = 10.0},
    };

    printf("closed loops: %s, loop fields from the zone\n", source);
    start_suite(part);
    idle(100);
    for (size_t i = 0; i < sizeof plans / sizeof plans[0]; i++) {
        printf("read %zu: %+.0f ppm, bit 0 %.1f bits off a centre%s%s%s\n", i, plans[i].ppm, plans[i].offset,
               plans[i].snr < 0.0 ? ", design SNR" : "", plans[i].frozen ? ", timing loop frozen" : "",
               plans[i].burst != 0.0 ? ", noise burst in sector 0" : "");
        run_loop_read(part, &plans[i]);
    }
    check(tcr_twin_debug_count(1) == 0, "twin internal errors", tcr_twin_debug_count(1), 0);
    printf("closed loops: %s\n", bench.failures ? "FAIL" : "PASS");
    return bench.failures;
}

/* 2T DETECTION AT A FIELD END */
typedef struct {
    int field_2t;   /* last field bits written as the 2T pattern */
    int gap;        /* gap bits before the next preamble */
    int gap_2t;     /* first gap bits that carry the pattern on */
    int preamble;
    int old_detect; /* w_d - w_s expected for the first sector */
} end_plan_t;

#define END_WORDS 16384
#define END_K_LAST 44422 /* lane 6 of word 5,552 */

static int level_2t(long long bit, long long preamble)
{
    return ((bit - preamble) & 3) < 2;
}

/* Returns the track bit of the first sector's first data bit. */
static long long end_track(const end_plan_t *plan, int seed)
{
    static unsigned char level[TWIN_FIELD_BITS + 1024];

    tcr_chan_reset(seed);
    tcr_chan_add_run(400);
    tcr_chan_add_sector(0, seed);
    long long field = tcr_chan_sector_bit(0, 2);
    long long length = tcr_chan_track_length();
    long long preamble = length + plan->gap;
    for (long long t = 0; t < field; t++)
        level[t] = (unsigned char)tcr_chan_track_level(t);
    for (long long t = field; t < length; t++)
        level[t] = (unsigned char)(t < length - plan->field_2t ? ((t - field) / 5) & 1
                                                                : level_2t(t, preamble));
    for (long long t = length; t < length + plan->gap_2t; t++)
        level[t] = (unsigned char)level_2t(t, preamble);

    /* The first sector goes back as plain levels, so the channel's sector 0 is
       the second one. */
    tcr_chan_reset(seed);
    tcr_chan_add_levels(level, (int)(length + plan->gap_2t));
    tcr_chan_add_gap(plan->gap - plan->gap_2t);
    tcr_chan_add_sector(plan->preamble, seed + 1);
    tcr_chan_add_gap(200);
    return field;
}

/* The first sector has no preamble and a field of 5-bit runs, so its only 2T
   run is the one written over the field's end. */
static void run_end_read(const uint32_t *part, const end_plan_t *plan, int seed)
{
    static long long gain[END_WORDS];
    static long long dc[END_WORDS];
    long long omega = zone_field(part, TCR_F_OMEGA, TCR_W_OMEGA);
    long long detect[2] = {-1, -1};
    long long detect_adc[2] = {-1, -1};
    long long jump_start[4];
    long long jump_end[4];
    int starts = 0;
    int ends = 0;
    long long first_acq = -1;
    twin_span_t span[2];
    long long words = 0;
    int beats = 0;
    int delivered = 0;

    long long field = end_track(plan, seed);
    tcr_chan_set_channel(NOISE_OFF, channel_density, 1.0, 0.0);
    tcr_chan_set_rate((double)omega / 16777216.0, 0.0);

    /* read bit 0 placed so that the first field is framed from D = k_last - 44,074 */
    long long start = bench.cycle;
    long long first_track_bit = field - (END_K_LAST - TWIN_FIELD_BITS + 1) + decision_delay;
    tcr_chan_render(8.0 * (double)(start + 20) - ((double)first_track_bit + 0.3) * (double)omega / 16777216.0);
    long long gate_low = ((long long)tcr_chan_bit_sample(tcr_chan_sector_bit(0, 3) + decision_delay) + 4) / 8 + 16;

    bench.read_gate = 1;
    memset(span, 0, sizeof span);
    while (bench.cycle < gate_low + LATENCY + 2 * BEATS + 200) {
        int sync_seen = 0;
        int tlast = 0;
        if (bench.cycle == gate_low)
            bench.read_gate = 0;
        if (tcr_twin_event_count(0) > bench.seen_given) {
            sync_seen = 1;
            bench.seen_given++;
        }
        if (tcr_twin_pending() && bench.cycle >= tcr_twin_first_beat_cycle() && ++beats == BEATS)
            tlast = 1;
        tcr_twin_cycle(1, tcr_chan_adc_word(bench.cycle), bench.read_gate, 0, 0, 0, 0, 0, 0, tlast, sync_seen);
        if (tlast) {
            tcr_twin_pop();
            beats = 0;
            delivered++;
        }
        bench.cycle++;

        /* at most one word and one ADC word a cycle */
        const twin_read_t *read = twin_current_read();
        if (!read->active || !read->timing_valid)
            continue;
        if (read->next_word > 0 && read->next_word <= END_WORDS) {
            words = read->next_word;
            gain[words - 1] = read->acc_gain;
            dc[words - 1] = read->acc_dc;
        }
        for (int i = 0; i < 2 && i < read->spans; i++) {
            span[i] = read->span[i];
            if (detect[i] < 0 && span[i].detect >= 0) {
                detect[i] = span[i].detect;
                detect_adc[i] = read->word_adc[detect[i] & (TWIN_WORD_RING - 1)];
            }
        }
        const twin_loop_t *loop = &read->loop;
        if (loop->jump_state == JUMP_HOLD && starts < 4 && (!starts || jump_start[starts - 1] != loop->jump_word))
            jump_start[starts++] = loop->jump_word;
        if (loop->jump_end >= 0 && ends < 4 && (!ends || jump_end[ends - 1] != loop->jump_end))
            jump_end[ends++] = loop->jump_end;
        for (int i = 0; i < TWIN_ERROR_RING; i++) {
            long long due = loop->acquisition[i].word;
            if (due >= 0 && (first_acq < 0 || due < first_acq))
                first_acq = due;
        }
    }

    long long w_s = span[1].start;
    long long k_last = span[0].data_first + TWIN_FIELD_BITS - 1;
    long long hold_end = detect[1] + TWIN_DETECT_RUN + TWIN_EQ_WORDS;
    long long reload = w_s + TWIN_EQ_SWITCH_WORDS;
    long long zone_gain = zone_field(part, TCR_F_EQ_GAIN, TCR_W_EQ_GAIN) << 16;
    long long zone_dc = (long long)(signed char)zone_field(part, TCR_F_EQ_DC, TCR_W_EQ_DC) * 65536;
    int updates = 0;
    long long first_update = -1;
    for (long long v = w_s; v < words; v++) {
        int changed = v == reload ? gain[v] != zone_gain || dc[v] != zone_dc
                                  : gain[v] != gain[v - 1] || dc[v] != dc[v - 1];
        if (changed && v < hold_end)
            updates++;
        if (changed && v >= hold_end && first_update < 0)
            first_update = v;
    }
    printf("  k_last %lld, w_s %lld, w_d %lld and %lld, jumps in %lld to %lld and %lld to %lld, "
           "first acquisition error in %lld, first gain or DC update in word %lld, sectors delivered %d\n",
           k_last, w_s, detect[0], detect[1], starts > 0 ? jump_start[0] : -1, ends > 0 ? jump_end[0] : -1,
           starts > 1 ? jump_start[1] : -1, ends > 1 ? jump_end[1] : -1, first_acq, first_update, delivered);

    check(k_last == END_K_LAST, "field end: k_last", k_last, END_K_LAST);
    check(detect[0] == w_s + plan->old_detect, "field end: first sector's w_d", detect[0], w_s + plan->old_detect);
    if (plan->gap_2t == plan->gap)
        check(detect[1] == w_s + 3, "field end: second sector's w_d", detect[1], w_s + 3);
    else
        check(detect[1] >= w_s + TWIN_DET_READY_B2B, "field end: second sector's w_d after its words not ready",
              detect[1], w_s + TWIN_DET_READY_B2B);

    /* Both jumps are made, the first one ending before the second starts. */
    check(starts == 2 && ends == 2, "field end: jumps made", starts, 2);
    if (starts == 2 && ends == 2) {
        check(jump_start[0] == detect_adc[0] + TWIN_JUMP_LATENCY, "field end: first jump's m_z", jump_start[0],
              detect_adc[0] + TWIN_JUMP_LATENCY);
        check(jump_start[1] == detect_adc[1] + TWIN_JUMP_LATENCY, "field end: second jump's m_z", jump_start[1],
              detect_adc[1] + TWIN_JUMP_LATENCY);
        check(jump_end[0] < jump_start[1], "field end: first jump's m_e", jump_end[0], jump_start[1] - 1);
        check(first_acq >= jump_end[1] + 2 + TWIN_ACQ_LATENCY, "field end: first acquisition error", first_acq,
              jump_end[1] + 2 + TWIN_ACQ_LATENCY);
    }

    check(updates == 0, "field end: gain and DC updates before the second sector's w_d + 4", updates, 0);
    check(first_update >= 0, "field end: gain and DC updates after the second sector's w_d + 4", first_update,
          hold_end);
}

static int run_end_suite(const uint32_t *zone, const char *source)
{
    static const end_plan_t plans[] = {
        {.field_2t = 28, .gap = 64, .gap_2t = 64, .preamble = 448, .old_detect = -1},
        {.field_2t = 36, .gap = 64, .gap_2t = 64, .preamble = 448, .old_detect = -2},
        {.field_2t = 28, .gap = 560, .gap_2t = 8, .preamble = 256, .old_detect = -1},
    };
    uint32_t part[ZONE_PARTS];

    /* The first sector has no preamble to qualify on, and tracking waits for
       the acquisition of a sector detected late. */
    memcpy(part, zone, sizeof part);
    put_field(part, TCR_F_TRACK_DELAY, TCR_W_TRACK_DELAY, 64);
    put_field(part, TCR_F_OMEGA, TCR_W_OMEGA, ((long long)1 << 24) + 1);
    put_field(part, TCR_F_START_PHASE, TCR_W_START_PHASE, 0);
    printf("2T detection at a field end: %s\n", source);
    start_suite(part);
    apb(TCR_SYNC_QUAL, 0);
    idle(100);
    for (size_t i = 0; i < sizeof plans / sizeof plans[0]; i++) {
        printf("read %zu: %d field bits and %d of %d gap bits as 2T\n", i, plans[i].field_2t, plans[i].gap_2t,
               plans[i].gap);
        run_end_read(part, &plans[i], 40 + (int)i);
        bench.read_gate = 0;
        idle(100);
    }
    check(tcr_twin_debug_count(1) == 0, "twin internal errors", tcr_twin_debug_count(1), 0);
    printf("2T detection at a field end: %s\n", bench.failures ? "FAIL" : "PASS");
    return bench.failures;
}

/* SYNC MARK DISTANCE */
#define MARK_BITS 24
#define MARK_MASK 0xFFFFFFu
#define WINDOW_LEVELS 25 /* the window's 24 levels and the one before it */
#define FORMS 3          /* both forms, NRZI alone, NRZ alone */
#define ERROR_LIMIT 6    /* largest error count searched */
#define EXAMPLE_GAP 142  /* bits between the example window and the mark */

static const char *const form_name[FORMS] = {"correlator", "NRZI form", "NRZ forms"};
static const int form_floor[FORMS] = {4, 4, 6};

/* A window is held as 25 levels, bit 0 being the end bit e and bit 24 the
   level before the window's first bit. */
static int window_distance(uint32_t window, int form, uint32_t mark_levels)
{
    uint32_t nrzi = (window ^ (window >> 1)) & MARK_MASK;
    uint32_t levels = window & MARK_MASK;

    /* Each form is isolated by giving the other one an input at distance
       12 or 24, far beyond the tolerance. */
    if (form == 1)
        levels = mark_levels ^ 0xFFFu;
    else if (form == 2)
        nrzi = ~TWIN_SYNC_MARK & MARK_MASK;
    return twin_sync_distance(nrzi, levels);
}

static uint32_t next_pattern(uint32_t pattern)
{
    uint32_t low = pattern & (~pattern + 1);
    uint32_t ripple = pattern + low;
    return (((ripple ^ pattern) >> 2) / low) | ripple;
}

/* Fewest level flips that bring the window within the tolerance, or
   ERROR_LIMIT + 1 if none up to the limit does. */
static int fewest_errors(uint32_t window, int form, uint32_t mark_levels, uint32_t *example)
{
    for (int weight = 0; weight <= ERROR_LIMIT; weight++) {
        uint32_t pattern = (1u << weight) - 1;
        while (pattern < (1u << WINDOW_LEVELS)) {
            if (window_distance(window ^ pattern, form, mark_levels) <= TWIN_SYNC_MAX_ERR) {
                *example = pattern;
                return weight;
            }
            if (pattern == 0)
                break;
            pattern = next_pattern(pattern);
        }
    }
    return ERROR_LIMIT + 1;
}

/* Preamble from its first bit, then the mark in NRZI from the last level. */
static void preamble_and_mark(int preamble, unsigned char *level)
{
    for (int i = 0; i < preamble; i++)
        level[i] = (i & 3) < 2;
    for (int j = 0; j < MARK_BITS; j++)
        level[preamble + j] = level[preamble + j - 1] ^ ((TWIN_SYNC_MARK >> (MARK_BITS - 1 - j)) & 1);
}

static uint32_t window_at(const unsigned char *level, int end)
{
    uint32_t window = 0;
    for (int k = end - (WINDOW_LEVELS - 1); k <= end; k++)
        window = (window << 1) | level[k];
    return window;
}

/* Every window that ends before the mark's last bit, at each of the four
   phases in which a preamble can end. A window wholly in the preamble
   repeats every 4 bits, so the search starts 4 bits before the mark. */
static int mark_distance_suite(void)
{
    unsigned char level[600];
    int histogram[FORMS][ERROR_LIMIT + 2] = {{0}};
    int fewest[FORMS] = {ERROR_LIMIT + 1, ERROR_LIMIT + 1, ERROR_LIMIT + 1};
    int windows = 0;
    int before = bench.failures;
    uint32_t mark_levels = 0;
    uint32_t example = 0;

    for (int j = MARK_BITS - 1, previous = 0; j >= 0; j--) {
        previous ^= (TWIN_SYNC_MARK >> j) & 1;
        mark_levels = (mark_levels << 1) | (uint32_t)previous;
    }

    for (int phase = 0; phase < 4; phase++) {
        int preamble = 512 + phase;
        preamble_and_mark(preamble, level);
        for (int end = preamble - 4; end < preamble + MARK_BITS - 1; end++) {
            uint32_t window = window_at(level, end);
            windows++;
            for (int form = 0; form < FORMS; form++) {
                int errors = fewest_errors(window, form, mark_levels, &example);
                histogram[form][errors]++;
                if (errors < fewest[form]) {
                    fewest[form] = errors;
                    if (form == 0)
                        printf("mark distance: %d errors reach the mark from the window ending on bit %d, "
                               "mark from bit %d, levels flipped 0x%07x\n",
                               errors, end, preamble, example);
                }
            }
        }
    }

    for (int form = 0; form < FORMS; form++) {
        printf("mark distance, %s: %d windows, fewest errors", form_name[form], windows);
        for (int errors = 0; errors <= ERROR_LIMIT; errors++)
            if (histogram[form][errors])
                printf(", %d in %d", errors, histogram[form][errors]);
        printf(", more than %d in %d\n", ERROR_LIMIT, histogram[form][ERROR_LIMIT + 1]);
        check(fewest[form] == form_floor[form], form_name[form], fewest[form], form_floor[form]);
    }

    /* The design review's example, levels numbered from 1 at the window's first bit */
    preamble_and_mark(512, level);
    {
        static const int flips[4] = {4, 6, 15, 16};
        uint32_t window = window_at(level, 512 - EXAMPLE_GAP - 1);
        for (int i = 0; i < 4; i++)
            window ^= 1u << (MARK_BITS - flips[i]);
        check(window_distance(window, 0, mark_levels) == TWIN_SYNC_MAX_ERR, "distance of the review's example",
              window_distance(window, 0, mark_levels), TWIN_SYNC_MAX_ERR);
    }

    printf("mark distance: %s\n", bench.failures > before ? "FAIL" : "PASS");
    return bench.failures - before;
}

static int compare_names(const void *a, const void *b)
{
    return strcmp(*(const char *const *)a, *(const char *const *)b);
}

/* With no arguments the designed zone runs, then every zone case file in the
   case directory. */
int main(int argc, char **argv)
{
    uint32_t part[ZONE_PARTS];
    char *found[64];
    int count = 0;
    int failures = mark_distance_suite() != 0;

    if (argc == 1) {
        DIR *dir = opendir(CASE_DIR);
        struct dirent *entry;
        while (dir && (entry = readdir(dir)) && count < 64) {
            size_t length = strlen(entry->d_name);
            if (strncmp(entry->d_name, "zone_", 5) == 0 && length > 4 &&
                strcmp(entry->d_name + length - 4, ".hex") == 0) {
                found[count] = malloc(strlen(CASE_DIR) + length + 2);
                sprintf(found[count++], "%s/%s", CASE_DIR, entry->d_name);
            }
        }
        if (dir)
            closedir(dir);
        qsort(found, (size_t)count, sizeof *found, compare_names);

        decision_delay = 0;
        channel_density = DENSITY;
        design_snr = 24.0;
        noisy_snr = 0.0;
        design_zone(part);
        failures += run_suite(part, "designed zone") != 0;
    } else {
        for (int i = 1; i < argc && count < 64; i++)
            found[count++] = strdup(argv[i]);
    }

    for (int i = 0; i < count; i++) {
        decision_delay = 0;
        channel_density = DENSITY;
        design_snr = 24.0;
        noisy_snr = 0.0;
        if (load_zone(found[i], part) <= 0) {
            printf("cannot read zone case %s\n", found[i]);
            failures++;
        } else {
            uint32_t closed[ZONE_PARTS];
            memcpy(closed, part, sizeof closed);
            open_loop(part);
            failures += run_suite(part, found[i]) != 0;
            failures += run_loop_suite(closed, found[i]) != 0;
            failures += run_end_suite(closed, found[i]) != 0;
        }
        free(found[i]);
    }
    return failures ? 1 : 0;
}
