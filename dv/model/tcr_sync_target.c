/* Every model C file is linked into the simulator and the self-tests, so the
   program is compiled only with TCR_SYNC_TARGET_MAIN defined. */
#ifdef TCR_SYNC_TARGET_MAIN

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../sw/tcr_regs.h"
#include "tcr_chan_track.h"
#include "tcr_float.h"
#include "tcr_model.h"
#include "tcr_twin_units.h"

#define PREAMBLES 2000
#define TARGET 0.995
#define SNR_DB 24.06      /* BER 1e-3 of zone d20, from make ber */
#define PPM_RANGE 2000.0
#define PREAMBLE_BITS 512
#define GAP_BITS 200
#define CHECK_BITS 256    /* data bits compared after the mark */
#define CHECK_ERRORS 16   /* more than this is a wrong bit position */
#define LOCK_LIMIT 0.25   /* bit phase error counted as a lost lock */
#define IDLE_CYCLES 12
#define CYCLE_LIMIT 1200

enum { HIT, NO_QUALIFICATION, NO_MARK_LOCK, NO_MARK, WRONG_BIT, KINDS };
static const char *kind_name[KINDS] = {"found at the exact bit", "no qualification",
                                       "no mark, lock lost", "no mark, mark errors", "mark at a wrong bit"};

/* BENCH */
static long long cycle;
static int gate;
static int marks_given;

static void step(int apb_write, unsigned addr, unsigned data)
{
    int found = tcr_twin_event_count(0) > marks_given;

    marks_given += found;
    tcr_twin_cycle(1, tcr_chan_adc_word(cycle), gate, 0, apb_write, (int)addr, data, 15, 0, 0, found);
    cycle++;
}

static void idle(int cycles)
{
    for (int i = 0; i < cycles; i++)
        step(0, 0, 0);
}

static void load_zone(const uint32_t *part)
{
    tcr_twin_reset();
    for (int i = 0; i < 4; i++) {
        tcr_twin_cycle(0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0);
        cycle++;
    }
    idle(70);
    for (int w = 0; w < 4; w++)
        for (int d = 0; d < 8; d++)
            step(1, TCR_ZONE_ADDR(TCR_ZONE_SHADOW, 0, w, d), part[8 * w + d]);
    step(1, TCR_ZONE_COMMIT, 1);
    idle(20);
    step(1, TCR_ZONE_VALID, 1);
    idle(20);
}

static uint64_t mix64(uint64_t z)
{
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
}

static double uniform(uint64_t key)
{
    return (double)(mix64(key) >> 11) / 9007199254740992.0;
}

/* Bit phase error of the latest interpolated bit against the track. */
static double phase_error(const twin_read_t *read, double first_bit_sample, double step_samples)
{
    int64_t bit = read->loop.next_bit - 1;
    double sample = 8.0 * (double)(read->start_cycle + TWIN_ITR_START_DELAY) +
                    (double)read->position[bit & (TWIN_BIT_RING - 1)] / 16777216.0;
    double track = (sample - first_bit_sample) / step_samples;
    return track - floor(track + 0.5);
}

typedef struct {
    int kind;
    double phase;
    double ppm;
    int seed;
    long long detail;
    double lock;
    int mark_errors; /* NRZI bits of the mark decided wrong, -1 if not seen */
} outcome_t;

/* Decisions of the mark's 24 NRZI bits and the level before them, found
   through the position at which each decision's bit was interpolated. */
typedef struct {
    int level[25];
    int seen[25];
    int64_t next;
} mark_log_t;

static void log_mark(const twin_read_t *read, mark_log_t *log, int delay, long long mark_track,
                     double first_bit_sample, double step_samples)
{
    for (; log->next < 8 * read->det_word; log->next++) {
        int64_t bit = log->next - delay;
        if (bit < 0 || bit < read->loop.next_bit - TWIN_BIT_RING)
            continue;
        double sample = 8.0 * (double)(read->start_cycle + TWIN_ITR_START_DELAY) +
                        (double)read->position[bit & (TWIN_BIT_RING - 1)] / 16777216.0;
        long long track = (long long)floor((sample - first_bit_sample) / step_samples + 0.5);
        int index = (int)(track - mark_track + 1);
        if (index >= 0 && index < 25) {
            log->level[index] = read->decision[log->next & (TWIN_BIT_RING - 1)];
            log->seen[index] = 1;
        }
    }
}

static int mark_errors(const mark_log_t *log, long long mark_track)
{
    int errors = 0;
    for (int i = 0; i < 25; i++)
        if (!log->seen[i])
            return -1;
    for (int i = 1; i < 25; i++)
        errors += (log->level[i] ^ log->level[i - 1]) !=
                  (tcr_chan_track_level(mark_track + i - 1) ^ tcr_chan_track_level(mark_track + i - 2));
    return errors;
}

static outcome_t read_preamble(int index, int base_seed, double snr, const tcr_float_zone_t *zone,
                               const twin_fields_t *fields, int ideal, int gap_start)
{
    mark_log_t mark_log;
    outcome_t out = {.kind = NO_QUALIFICATION, .seed = base_seed * 100000 + index};
    uint64_t key = (uint64_t)(uint32_t)out.seed << 8;
    double omega = (double)fields->omega / 16777216.0;
    int lead = gap_start ? -8 - (int)(uniform(key + 3) * 57.0) : 4 + (int)(uniform(key + 3) * 21.0);

    out.phase = ideal ? 0.0 : uniform(key + 1);
    out.ppm = ideal ? 0.0 : (2.0 * uniform(key + 2) - 1.0) * PPM_RANGE;

    tcr_chan_reset(out.seed);
    tcr_chan_set_channel(snr, zone->density, 1.0, 0.0);
    tcr_chan_set_rate(omega, out.ppm);
    tcr_chan_add_gap(GAP_BITS);
    tcr_chan_add_sector(PREAMBLE_BITS, out.seed);
    tcr_chan_add_gap(GAP_BITS);

    /* read bit 0 lies lead bits into the preamble, phase bits off a bit centre */
    long long rise = cycle + 2;
    double step_samples = omega / (1.0 + out.ppm * 1e-6);
    long long first_track = tcr_chan_sector_bit(0, 0) + lead;
    double first_bit_sample = 8.0 * (double)(rise + TWIN_ITR_START_DELAY) + (double)fields->start_phase / 16777216.0 +
                              (out.phase - (double)first_track) * step_samples;
    long long data_track = tcr_chan_sector_bit(0, 2);
    long long mark_track = tcr_chan_sector_bit(0, 1);
    tcr_chan_render(first_bit_sample);
    memset(&mark_log, 0, sizeof mark_log);

    idle((int)(rise - cycle));
    gate = 1;
    const twin_read_t *read = twin_current_read();
    int marks = tcr_twin_event_count(0);
    int timeouts = tcr_twin_event_count(1);
    int qualified = 0;
    long long stop = cycle + CYCLE_LIMIT;

    while (cycle < stop) {
        step(0, 0, 0);
        log_mark(read, &mark_log, zone->delay, mark_track, first_bit_sample, step_samples);
        if (read->sync.state == SYNC_SEARCH && !qualified) {
            qualified = 1;
            out.lock = phase_error(read, first_bit_sample, step_samples);
        }
        if (tcr_twin_event_count(1) > timeouts) {
            out.kind = !qualified ? NO_QUALIFICATION : fabs(out.lock) > LOCK_LIMIT ? NO_MARK_LOCK : NO_MARK;
            out.lock = phase_error(read, first_bit_sample, step_samples);
            break;
        }
        if (tcr_twin_event_count(0) > marks && read->sync.state == SYNC_DATA &&
            read->det_word * 8 > read->sync.data_first + CHECK_BITS + 8)
            break;
    }

    if (tcr_twin_event_count(0) > marks) {
        long long first = tcr_twin_sector_first_bit(marks);
        double slip = (tcr_twin_sector_first_sample(marks) - tcr_chan_bit_sample(data_track + zone->delay)) / step_samples;
        int errors = 0;
        for (int j = 0; j < CHECK_BITS; j++)
            errors += read->sync.field[j] != tcr_chan_track_level(data_track + j);
        out.lock = phase_error(read, first_bit_sample, step_samples);
        out.kind = fabs(slip) < 0.5 && errors <= CHECK_ERRORS ? HIT : WRONG_BIT;
        out.detail = out.kind == HIT ? errors : (long long)floor(slip + 0.5);
        (void)first;
    }

    out.mark_errors = mark_errors(&mark_log, mark_track);

    gate = 0;
    idle(TWIN_FLUSH_CYCLES + IDLE_CYCLES);
    return out;
}

int main(int argc, char **argv)
{
    const char *path = argc > 1 ? argv[1] : "dv/tests/cases/zone_d20.hex";
    double snr = argc > 2 ? atof(argv[2]) : SNR_DB;
    int count = argc > 3 ? atoi(argv[3]) : PREAMBLES;
    int base_seed = argc > 4 ? atoi(argv[4]) : 1;
    int ideal = argc > 5 && strcmp(argv[5], "ideal") == 0;
    int gap_start = argc > 5 && strcmp(argv[5], "gap") == 0;
    uint32_t part[TWIN_ZONE_PARTS];
    twin_zone_t packed;
    twin_fields_t fields;
    tcr_float_zone_t zone;
    int kinds[KINDS] = {0};
    int wrong_marks = 0;
    long long check_errors = 0;

    if (!tcr_float_load(path, part, &zone)) {
        fprintf(stderr, "tcr_sync_target: cannot read zone case %s\n", path);
        return 2;
    }
    memcpy(packed.part, part, sizeof packed.part);
    twin_fields_decode(&packed, &fields);
    load_zone(part);
    if (ideal)
        step(1, TCR_LOOP_CFG, TCR_LOOP_FREEZE_TIMING);

    if (ideal)
        printf("zone %s at %.2f dB: %d preambles of %d bits on the bit centres at the zone's rate, timing loop frozen\n",
               path, snr, count, PREAMBLE_BITS);
    else
        printf("zone %s at %.2f dB: %d preambles of %d bits, offset within +/-%.0f ppm, seeds %d00000 on%s\n", path,
               snr, count, PREAMBLE_BITS, PPM_RANGE, base_seed,
               gap_start ? ", read starting 8 to 64 bits before the preamble" : "");
    for (int i = 0; i < count; i++) {
        outcome_t out = read_preamble(i, base_seed, snr, &zone, &fields, ideal, gap_start);
        kinds[out.kind]++;
        if (out.mark_errors > 2)
            wrong_marks++;

        if (out.kind == HIT)
            check_errors += out.detail;
        else
            printf("miss %4d: seed %d, phase %.3f bit, offset %+7.1f ppm, %s, bit phase error %+.2f, %d mark bits wrong%s\n",
                   i, out.seed, out.phase, out.ppm, kind_name[out.kind], out.lock, out.mark_errors,
                   out.kind == WRONG_BIT ? (out.detail ? ", slipped" : ", data errors") : "");
    }

    printf("\n");
    for (int k = 0; k < KINDS; k++)
        printf("%-24s %5d\n", kind_name[k], kinds[k]);
    double share = (double)kinds[HIT] / (double)count;
    printf("bit errors in the first %d data bits after a found mark: %lld\n", CHECK_BITS, check_errors);
    printf("marks decided with more than %d NRZI bits wrong: %d\n", TWIN_SYNC_MAX_ERR, wrong_marks);
    printf("sync at the exact bit: %d of %d (%.2f%%, target %.1f%%): %s\n", kinds[HIT], count, 100.0 * share,
           100.0 * TARGET, share >= TARGET ? "PASS" : "FAIL");
    if (tcr_twin_debug_count(1))
        printf("twin internal errors: %lld\n", tcr_twin_debug_count(1));
    return share >= TARGET && !tcr_twin_debug_count(1) ? 0 : 1;
}

#endif
