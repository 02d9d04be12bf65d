#include <ctype.h>
#include <dirent.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../sw/tcr_regs.h"
#include "tcr_chan_track.h"
#include "tcr_model.h"
#include "tcr_twin_units.h"

#define LATENCY 1344
#define BEATS 512
#define ZONE_PARTS 32
#define NOISE_OFF 200.0
#define DENSITY 2.0
#define OMEGA 1.005
#define CASE_DIR "dv/tests/cases"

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
    int failures;
} bench = {.output_first = -1, .last_tlast = -1};

typedef struct {
    long long first_bit;
    long long last_tap_cycle;
    int seq;
    int fail;
    int overrun_before;
    unsigned char user[TWIN_USER_BYTES];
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

/* Four 256-bit words in hex, word 0 first, most significant digit first. A
   comment line may give the equalizer delay. */
static int load_zone(const char *path, uint32_t *part)
{
    FILE *file = fopen(path, "r");
    char line[512];
    int words = 0;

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
            if (delay)
                decision_delay = atoi(delay + strlen("Equalizer delay "));
            if (density)
                channel_density = atof(density + strlen("--density "));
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

static void check_delivered(void)
{
    const expected_t *e = &expected[expected_head++];
    int mismatches = 0;

    printf("sector seq %d: D %lld, c(k_last) %lld, first beat %lld, tlast %lld\n", tcr_twin_seq(),
           tcr_twin_first_bit(), e->last_tap_cycle, bench.output_first, bench.cycle);
    for (int i = 0; i < TWIN_USER_BYTES; i++)
        mismatches += tcr_twin_byte(i) != e->user[i];
    check(mismatches == 0, "user bytes differing", mismatches, 0);
    check(tcr_twin_fail() == e->fail, "sts_fail", tcr_twin_fail(), e->fail);
    check(tcr_twin_seq() == e->seq, "sts_seq", tcr_twin_seq(), e->seq);
    check(tcr_twin_overrun_before() == e->overrun_before, "sts_overrun_before", tcr_twin_overrun_before(),
          e->overrun_before);
    check(tcr_twin_first_bit() == e->first_bit, "first data bit D", tcr_twin_first_bit(), e->first_bit);
    check(tcr_twin_corrected() == 0 && tcr_twin_erasures() == 0, "sts_corrected and sts_erasures",
          tcr_twin_corrected() + tcr_twin_erasures(), 0);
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
} plan_t;

static void load_zone_table(int zone, const uint32_t *part)
{
    for (int w = 0; w < 4; w++)
        for (int d = 0; d < 8; d++)
            apb(TCR_ZONE_ADDR(TCR_ZONE_SHADOW, zone, w, d), part[8 * w + d]);
    apb(TCR_ZONE_COMMIT, 1u << zone);
}

static void flip_symbol(unsigned char *user, int p, int value)
{
    for (int b = 0; b < 10; b++) {
        int n = 10 * p + b;
        if (((value >> (9 - b)) & 1) && n < 8 * TWIN_USER_BYTES)
            user[n / 8] ^= (unsigned char)(0x80 >> (n % 8));
    }
}

static void run_read(const uint32_t *part, const plan_t *plan)
{
    long long omega = zone_field(part, TCR_F_OMEGA, TCR_W_OMEGA);
    long long phase = zone_field(part, TCR_F_START_PHASE, TCR_W_START_PHASE);
    long long start = bench.cycle;
    int seq_base = tcr_twin_event_count(0);
    long long last_tap[16];

    tcr_chan_reset(plan->seed);
    tcr_chan_set_channel(NOISE_OFF, channel_density, 1.0, 0.0);
    tcr_chan_set_rate((double)omega / 16777216.0, 0.0);
    tcr_chan_add_gap(300);
    for (int s = 0; s < plan->sectors; s++) {
        if (s > 0)
            tcr_chan_add_gap(64);
        tcr_chan_add_sector(512, plan->seed * 16 + s);
    }
    tcr_chan_add_gap(200);
    if (plan->corrupt) {
        tcr_chan_corrupt_symbol(0, 100, 0x155);
        tcr_chan_corrupt_symbol(1, 3300, 0x001);
    }
    if (plan->mark_flips)
        tcr_chan_corrupt_mark(0, plan->mark_flips);
    if (plan->bad_word)
        tcr_chan_set_codeword(0, 5, 0x00);

    /* ADC word t is on the port in cycle t, and read bit k is track bit k */
    tcr_chan_render(8.0 * (double)(start + 20) + (double)phase / 16777216.0);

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

    int searched = (bench.zone_valid >> plan->zone_first & 1) && plan->mark_flips <= 2;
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
        e->fail = (plan->corrupt && s < 2) || (plan->bad_word && s == 0);
        for (int i = 0; i < TWIN_USER_BYTES; i++)
            e->user[i] = (unsigned char)tcr_chan_user_byte(s, i);
        if (plan->corrupt && s == 0)
            flip_symbol(e->user, 100, 0x155);
        if (plan->bad_word && s == 0)
            e->user[2] &= 0xF0;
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

static int run_suite(const uint32_t *part, const char *source, int mtr_detector)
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

    memset(&bench, 0, sizeof bench);
    bench.output_first = -1;
    bench.last_tlast = -1;
    expected_count = 0;
    expected_head = 0;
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

    /* Two flipped mark bits break the MTR rule, which only a detector that
       ignores the code (the designed zone) reads back as written. */
    if (!mtr_detector) {
        run_read(part, &two_mark_errors);
        expect_counts("mark with two bit errors", (const int[]){21, 1, 20, 1, 1, 1});
    }

    /* a reset between reads restarts the counts and the sequence number */
    for (int i = 0; i < 3; i++)
        step(0, 0, 0, 0);
    idle(70);
    load_zone_table(0, part);
    bench.zone_valid = 1u << 0;
    apb(TCR_ZONE_VALID, bench.zone_valid);
    run_read(part, &after_reset);
    expect_counts("two back-to-back sectors after a reset", (const int[]){2, 0, 2, 0, 0, 0});

    check(tcr_twin_debug_count(0) == 0, "pslverr mismatches", tcr_twin_debug_count(0), 0);
    check(tcr_twin_debug_count(1) == 0, "twin internal errors", tcr_twin_debug_count(1), 0);
    check(tcr_twin_debug_count(2) == 0, "tlast with no sector in a slot", tcr_twin_debug_count(2), 0);

    printf("%lld cycles, %d sectors checked: %s\n", bench.cycle, expected_count,
           bench.failures ? "FAIL" : "PASS");
    return bench.failures;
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
    int failures = 0;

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
        design_zone(part);
        failures += run_suite(part, "designed zone", 0) != 0;
    } else {
        for (int i = 1; i < argc && count < 64; i++)
            found[count++] = strdup(argv[i]);
    }

    for (int i = 0; i < count; i++) {
        decision_delay = 0;
        channel_density = DENSITY;
        if (load_zone(found[i], part) <= 0) {
            printf("cannot read zone case %s\n", found[i]);
            failures++;
        } else {
            failures += run_suite(part, found[i], 1) != 0;
        }
        free(found[i]);
    }
    return failures ? 1 : 0;
}
