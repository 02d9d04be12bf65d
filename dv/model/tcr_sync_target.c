/* Every model C file is linked into the simulator and the self-tests, so the
   program is compiled only with TCR_SYNC_TARGET_MAIN defined. */
#ifdef TCR_SYNC_TARGET_MAIN

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../sw/tcr_regs.h"
#include "tcr_ber.h"
#include "tcr_chan_track.h"
#include "tcr_float.h"
#include "tcr_model.h"
#include "tcr_twin_units.h"

#define PREAMBLES 2000
#define TARGET 0.995
#define PPM_RANGE 2000.0
#define PREAMBLE_BITS 512
#define GAP_BITS 200
#define CHECK_BITS 256    /* data bits compared after the mark */
#define CHECK_ERRORS 16   /* more than this is a wrong bit position */
#define LOCK_LIMIT 0.25   /* bit phase error counted as a lost lock */
#define IDLE_CYCLES 12
#define CYCLE_LIMIT 1200
#define MARK_BITS 24

/* Every read rises in this ADC word of the track's sample scale, so a
   preamble's noise depends on its seed alone and not on the reads before it. */
#define RISE_WORD 4096
static long long rise_word = RISE_WORD;

/* ERROR PROFILE */
#define BEFORE_BITS 64                        /* preamble bits before the mark */
#define PROFILE_BITS (BEFORE_BITS + MARK_BITS + CHECK_BITS)
#define MIDDLE_FIRST 20480                    /* field bits of the middle window */
#define MIDDLE_BITS 4096
#define MIDDLE_EVERY 10                       /* preambles read on to the middle */
#define READY_BITS 64                         /* first ready bits of a read */
#define LOG_BITS 2048                         /* read bits kept for the search window */
#define MARK_MASK 0xFFFFFFu

enum { HIT, NO_QUALIFICATION, NO_MARK_LOCK, NO_MARK, WRONG_BIT, KINDS };
static const char *kind_name[KINDS] = {"found at the exact bit", "no qualification",
                                       "no mark, lock lost", "no mark, mark errors", "mark at a wrong bit"};

/* BENCH */
static long long cycle;
static long long adc_shift;
static int gate;
static int marks_given;

static void step(int apb_write, unsigned addr, unsigned data)
{
    int found = tcr_twin_event_count(0) > marks_given;

    marks_given += found;
    tcr_twin_cycle(1, tcr_chan_adc_word(cycle + adc_shift), gate, 0, apb_write, (int)addr, data, 15, 0, 0,
                   found);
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

/* READ GEOMETRY */
typedef struct {
    double first_bit_sample; /* on the bench's cycle scale */
    double step_samples;
    long long mark_track;
    long long data_track;
    int delay;
} geometry_t;

static double bit_sample(const twin_read_t *read, int64_t bit)
{
    return 8.0 * (double)(read->start_cycle + TWIN_ITR_START_DELAY) +
           (double)read->position[bit & (TWIN_BIT_RING - 1)] / 16777216.0;
}

/* Bit phase error of the latest interpolated bit against the track. */
static double phase_error(const twin_read_t *read, const geometry_t *g)
{
    double track = (bit_sample(read, read->loop.next_bit - 1) - g->first_bit_sample) / g->step_samples;
    return track - floor(track + 0.5);
}

/* Track bit of the latest interpolated bit, to the nearest bit. */
static long long latest_track(const twin_read_t *read, const geometry_t *g)
{
    return (long long)floor((bit_sample(read, read->loop.next_bit - 1) - g->first_bit_sample) / g->step_samples + 0.5);
}

/* DECISION LOG */
/* Each decision is placed on the track bit at which its read bit was
   interpolated, so a slip of the loop shows as errors and not as a shift. */
typedef struct {
    signed char profile[PROFILE_BITS]; /* 1 wrong, 0 right, -1 not decided */
    float phase[PROFILE_BITS];         /* bit phase error of each profile bit */
    int middle_errors;
    int middle_seen;
    int ready_errors;
    int ready_seen;
    int64_t next;
    int64_t first_ready; /* read bit, -1 until seen */
    int64_t next_word;   /* next word for the tracking counts */
    int track_words;
    int held_words;      /* tracking words whose delta I is held */

    /* read-bit order, for the mark distance at every window end */
    unsigned char level[LOG_BITS];
    signed char tentative[LOG_BITS];
    unsigned char ready[LOG_BITS];
    long long track[LOG_BITS];
    uint32_t nrzi;
    uint32_t levels;
    int previous;
    long long data_windows; /* window ends in the middle window */
    long long data_matches;
} decision_log_t;

static void log_decisions(const twin_read_t *read, decision_log_t *log, const geometry_t *g)
{
    for (; log->next < 8 * read->det_word; log->next++) {
        int64_t bit = log->next - g->delay;
        int decision = read->decision[log->next & (TWIN_BIT_RING - 1)];

        log->nrzi = ((log->nrzi << 1) | (uint32_t)(decision ^ log->previous)) & MARK_MASK;
        log->levels = ((log->levels << 1) | (uint32_t)decision) & MARK_MASK;
        log->previous = decision;
        if (log->next < LOG_BITS) {
            log->level[log->next] = (unsigned char)decision;
            log->tentative[log->next] = (signed char)read->tentative[log->next & (TWIN_BIT_RING - 1)];
            log->ready[log->next] = read->word_ready[(log->next >> 3) & (TWIN_WORD_RING - 1)];
            log->track[log->next] = -1;
        }
        if (bit < 0 || bit < read->loop.next_bit - TWIN_BIT_RING)
            continue;
        long long track = (long long)floor((bit_sample(read, bit) - g->first_bit_sample) / g->step_samples + 0.5);
        int wrong = decision != tcr_chan_track_level(track);
        if (log->next < LOG_BITS)
            log->track[log->next] = track;
        long long index = track - g->mark_track + BEFORE_BITS;
        long long field = track - g->data_track;
        int ready = read->word_ready[(log->next >> 3) & (TWIN_WORD_RING - 1)];

        if (index >= 0 && index < PROFILE_BITS) {
            log->profile[index] = (signed char)wrong;
            log->phase[index] = (float)((bit_sample(read, bit) - g->first_bit_sample) / g->step_samples - track);
        }
        if (field >= MIDDLE_FIRST && field < MIDDLE_FIRST + MIDDLE_BITS) {
            log->middle_errors += wrong;
            log->middle_seen++;
            log->data_windows++;
            log->data_matches += twin_sync_distance(log->nrzi, log->levels) <= TWIN_SYNC_MAX_ERR;
        }
        if (ready && log->first_ready < 0)
            log->first_ready = log->next;
        if (ready && log->next - log->first_ready < READY_BITS && track < g->mark_track - BEFORE_BITS) {
            log->ready_errors += wrong;
            log->ready_seen++;
        }
    }
}

/* Tracking words and those of them whose residual holds the integrator. */
static void count_held(const twin_read_t *read, decision_log_t *log)
{
    for (; log->next_word < read->det_word; log->next_word++) {
        int64_t w = log->next_word;
        int slot = (int)(w & (TWIN_WORD_RING - 1));
        const twin_span_t *span = &read->span[0];
        if (w < 0 || read->result_word[slot] != w || span->track < 0 || w < span->track)
            continue;
        log->track_words++;
        log->held_words += read->result_residual[slot] >= TWIN_TRACK_HOLD;
    }
}

/* NRZI bits of the mark decided wrong, -1 if a level is missing. */
static int mark_errors(const decision_log_t *log, const geometry_t *g)
{
    int errors = 0;
    for (int i = -1; i < MARK_BITS; i++)
        if (log->profile[BEFORE_BITS + i] < 0)
            return -1;
    for (int i = 0; i < MARK_BITS; i++) {
        long long t = g->mark_track + i;
        int right = tcr_chan_track_level(t) ^ tcr_chan_track_level(t - 1);
        int decided = right ^ log->profile[BEFORE_BITS + i] ^ log->profile[BEFORE_BITS + i - 1];
        errors += decided != right;
    }
    return errors;
}

/* FALSE MATCHES */
/* Every end bit of the search window other than the mark's own, split at the
   mark's last bit: before it the windows hold preamble and mark, after it
   data. */
typedef struct {
    long long before;
    long long before_matches;
    long long after;
    long long after_matches;
} false_count_t;

static void false_matches(const twin_read_t *read, const decision_log_t *log, const geometry_t *g,
                          false_count_t *count)
{
    int64_t first = read->sync.qual_bit + 1;
    int64_t last = read->sync.qual_bit + read->sync.search_window;
    int64_t mark_end = -1;

    for (int64_t r = 0; r < LOG_BITS && r < log->next; r++)
        if (log->track[r] == g->mark_track + MARK_BITS - 1) {
            mark_end = r;
            break;
        }
    if (mark_end < 0 || first < MARK_BITS + 1)
        return;
    for (int64_t e = first; e <= last && e < log->next && e < LOG_BITS; e++) {
        uint32_t nrzi = 0;
        uint32_t levels = 0;
        if (e == mark_end)
            continue;
        for (int64_t k = e - (MARK_BITS - 1); k <= e; k++) {
            nrzi = (nrzi << 1) | (uint32_t)(log->level[k] ^ log->level[k - 1]);
            levels = (levels << 1) | log->level[k];
        }
        int match = twin_sync_distance(nrzi, levels) <= TWIN_SYNC_MAX_ERR;
        if (e < mark_end) {
            count->before++;
            count->before_matches += match;
        } else {
            count->after++;
            count->after_matches += match;
        }
    }
}

/* Share of all 2^25 level sequences (a level and the 24 after it) that match. */
static double random_match_rate(void)
{
    long long matches = 0;
    for (uint32_t v = 0; v < (1u << (MARK_BITS + 1)); v++) {
        uint32_t levels = v & MARK_MASK;
        uint32_t nrzi = (v ^ (v >> 1)) & MARK_MASK;
        matches += twin_sync_distance(nrzi, levels) <= TWIN_SYNC_MAX_ERR;
    }
    return (double)matches / (double)(1u << (MARK_BITS + 1));
}

/* ONE PREAMBLE */
typedef struct {
    int kind;
    double phase;
    double ppm;
    int seed;
    int lead;
    long long detail;
    double lock;
    int mark_errors; /* NRZI bits of the mark decided wrong, -1 if not seen */

    /* loops as the mark's last bit is decided */
    int at_mark;
    double mark_phase;
    double mark_ppm;  /* integrator against the true bit period */
    int mark_gain;    /* gain and DC against the zone's fields */
    int mark_dc;
    int mark_tap;     /* largest tap change against the zone */
    long long track_lead; /* tracking start to the mark's first bit, bits */
    int at_end;
    double end_phase; /* as the profile's last data bit is decided */
    int at_middle;
    double middle_phase; /* at the end of the middle window */

    /* acquisition span in interpolated read bits, for the trace */
    long long acq_first;
    long long acq_last;
    double acq_last_ppm;
} outcome_t;

typedef struct {
    int ideal;
    int gap_start;
    int profile;
    int dump;
    int trace;
} options_t;

/* MISS TRACE */
#define APPLIED_LIMIT 512

/* Loop errors in the order the NCO applies them, by the first read bit of
   their ADC word, with P in bits. */
typedef struct {
    int count;
    char kind[APPLIED_LIMIT];
    long long bit[APPLIED_LIMIT];
    double step[APPLIED_LIMIT];
} applied_t;

static applied_t applied;

static void note_applied(const twin_read_t *read, double omega)
{
    int64_t m = read->loop.word;
    const twin_loop_error_t *errors[2] = {&read->loop.acquisition[m & (TWIN_ERROR_RING - 1)],
                                          &read->loop.tracking[m & (TWIN_ERROR_RING - 1)]};

    for (int i = 0; i < 2; i++)
        if (errors[i]->word == m && applied.count < APPLIED_LIMIT) {
            applied.kind[applied.count] = i ? 'T' : 'A';
            applied.bit[applied.count] = read->loop.next_bit;
            applied.step[applied.count] = (double)errors[i]->step / 16777216.0 / omega;
            applied.count++;
        }
}

/* Mark distance of the window ending at read bit e, -1 outside the log. */
static int window_distance(const decision_log_t *log, int64_t e)
{
    uint32_t nrzi = 0;
    uint32_t levels = 0;

    if (e < MARK_BITS || e >= LOG_BITS || e >= log->next)
        return -1;
    for (int64_t k = e - (MARK_BITS - 1); k <= e; k++) {
        nrzi = (nrzi << 1) | (uint32_t)(log->level[k] ^ log->level[k - 1]);
        levels = (levels << 1) | log->level[k];
    }
    return twin_sync_distance(nrzi, levels);
}

static void trace_miss(const twin_read_t *read, const decision_log_t *log, const geometry_t *g, const outcome_t *out,
                       int found)
{
    int64_t first = read->sync.qual_bit + 1;
    int64_t last = read->sync.qual_bit + read->sync.search_window;
    int64_t mark_end = -1;
    int64_t framed = found ? read->sync.data_first - 1 : -1;
    int before = 0;
    int before_seen = 0;

    for (int64_t r = 0; r < LOG_BITS && r < log->next; r++)
        if (log->track[r] == g->mark_track + MARK_BITS - 1) {
            mark_end = r;
            break;
        }
    for (int i = 0; i < BEFORE_BITS; i++)
        if (log->profile[i] >= 0) {
            before += log->profile[i];
            before_seen++;
        }

    printf("trace %d: qualified at read bit %lld, window %lld to %lld, decision delay %d bits\n", out->seed,
           (long long)read->sync.qual_bit, (long long)first, (long long)last, g->delay);

    /* qualification run recomputed from the logged tentative decisions */
    unsigned run = 0;
    int64_t qualified = -1;
    printf("trace %d: run breaks after the first ready bit:", out->seed);
    for (int64_t k = 2; k < LOG_BITS && k < log->next && qualified < 0; k++) {
        int ready = log->ready[k];
        int t = log->tentative[k];
        if (ready && t != 0 && t == -log->tentative[k - 2]) {
            run++;
        } else {
            if (ready && log->first_ready >= 0 && k >= log->first_ready)
                printf(" %lld", (long long)k);
            run = 0;
        }
        if (ready && run >= read->sync.qual_len)
            qualified = k;
    }
    printf(", run of %u qualifies on %lld\n", read->sync.qual_len, (long long)qualified);
    printf("trace %d: 2T detection in word %lld, acquisition on read bits %lld to %lld (integrator %+.1f ppm "
           "at its end), tracking from word %lld (bit %lld)\n",
           out->seed, (long long)read->span[0].detect, out->acq_first, out->acq_last, out->acq_last_ppm,
           (long long)read->span[0].track, 8LL * (long long)read->span[0].track);
    printf("trace %d: loop errors applied, by read bit, P in bits:", out->seed);
    for (int i = 0; i < applied.count; i++)
        if (applied.bit[i] >= mark_end - 120 && applied.bit[i] <= mark_end + 320)
            printf(" %c%lld:%+.3f", applied.kind[i], applied.bit[i], applied.step[i]);
    printf("\n");
    printf("trace %d: mark's last bit is read bit %lld, distance %d\n", out->seed, (long long)mark_end,
           window_distance(log, mark_end));
    if (found)
        printf("trace %d: framed at end bit %lld (track bit %lld, %+lld from the mark's last bit), distance %d\n",
               out->seed, (long long)framed, framed >= 0 && framed < LOG_BITS ? log->track[framed] : -1LL,
               framed >= 0 && framed < LOG_BITS && log->track[framed] >= 0
                   ? log->track[framed] - (g->mark_track + MARK_BITS - 1)
                   : 0LL,
               window_distance(log, framed));
    else
        printf("trace %d: no mark framed\n", out->seed);

    printf("trace %d: window end bits at distance 4 or less:", out->seed);
    for (int64_t e = first; e <= last && e < log->next && e < LOG_BITS; e++) {
        int d = window_distance(log, e);
        if (d >= 0 && d <= 4)
            printf(" %lld:%d", (long long)e, d);
    }
    printf("\n");
    printf("trace %d: decision errors, %d of the last %d preamble bits, %d NRZI bits of the mark\n", out->seed, before,
           before_seen, out->mark_errors);

    if (found) {
        int errors = 0;
        int first_error = -1;
        for (int j = 0; j < CHECK_BITS; j++)
            if (read->sync.field[j] != tcr_chan_track_level(g->data_track + j)) {
                errors++;
                if (first_error < 0)
                    first_error = j;
            }
        printf("trace %d: framed field against the track, %d of the first %d bits wrong, the first at field bit %d\n",
               out->seed, errors, CHECK_BITS, first_error);
    }
    printf("trace %d: bit phase error by track bit from the mark's first bit:", out->seed);
    for (int i = -BEFORE_BITS; i < CHECK_BITS + MARK_BITS; i += 16)
        if (log->profile[i + BEFORE_BITS] >= 0)
            printf(" %d:%+.2f", i, log->phase[i + BEFORE_BITS]);
    printf("\n");
}

static void loops_at_mark(const twin_read_t *read, const geometry_t *g, const twin_fields_t *fields,
                          outcome_t *out)
{
    double integrator = (double)read->loop.integ_last / 1099511627776.0;
    long long mark_read = g->mark_track - (latest_track(read, g) - (read->loop.next_bit - 1));

    out->at_mark = 1;
    out->mark_phase = phase_error(read, g);
    out->mark_ppm = (integrator / g->step_samples - 1.0) * 1e6;
    out->mark_gain = twin_eq_gain(read) - fields->eq_gain;
    out->mark_dc = twin_eq_dc(read) - fields->eq_dc;
    out->mark_tap = 0;
    for (int t = 0; t < 10; t++)
        if (abs(twin_eq_tap(read, t) - fields->eq_tap[t]) > out->mark_tap)
            out->mark_tap = abs(twin_eq_tap(read, t) - fields->eq_tap[t]);
    out->track_lead = read->span[0].track >= 0 ? mark_read - 8 * read->span[0].track : -1;
}

static outcome_t read_preamble(int index, int base_seed, double snr, const tcr_float_zone_t *zone,
                               const twin_fields_t *fields, const options_t *opt, decision_log_t *log,
                               false_count_t *false_count)
{
    outcome_t out = {.kind = NO_QUALIFICATION, .seed = base_seed * 100000 + index, .mark_errors = -1,
                     .acq_first = -1, .acq_last = -1};
    uint64_t key = (uint64_t)(uint32_t)out.seed << 8;
    double omega = (double)fields->omega / 16777216.0;
    int middle = opt->profile && index % MIDDLE_EVERY == 0;
    geometry_t g;

    out.lead = opt->gap_start ? -8 - (int)(uniform(key + 3) * 57.0) : 4 + (int)(uniform(key + 3) * 21.0);
    out.phase = opt->ideal ? 0.0 : uniform(key + 1);
    out.ppm = opt->ideal ? 0.0 : (2.0 * uniform(key + 2) - 1.0) * PPM_RANGE;

    tcr_chan_reset(out.seed);
    tcr_chan_set_channel(snr, zone->density, 1.0, 0.0);
    tcr_chan_set_rate(omega, out.ppm);
    tcr_chan_add_gap(GAP_BITS);
    tcr_chan_add_sector(PREAMBLE_BITS, out.seed);
    tcr_chan_add_gap(GAP_BITS);

    /* read bit 0 lies lead bits into the preamble, phase bits off a bit centre */
    long long rise = cycle + 2;
    long long first_track = tcr_chan_sector_bit(0, 0) + out.lead;
    adc_shift = rise_word - rise;
    g.step_samples = omega / (1.0 + out.ppm * 1e-6);
    g.first_bit_sample = 8.0 * (double)(rise + TWIN_ITR_START_DELAY) + (double)fields->start_phase / 16777216.0 +
                         (out.phase - (double)first_track) * g.step_samples;
    g.mark_track = tcr_chan_sector_bit(0, 1);
    g.data_track = tcr_chan_sector_bit(0, 2);
    g.delay = zone->delay;
    tcr_chan_render(g.first_bit_sample + 8.0 * (double)adc_shift);
    memset(log, 0, sizeof *log);
    memset(log->profile, -1, sizeof log->profile);
    log->first_ready = -1;

    idle((int)(rise - cycle));
    gate = 1;
    const twin_read_t *read = twin_current_read();
    int marks = tcr_twin_event_count(0);
    int timeouts = tcr_twin_event_count(1);
    int qualified = 0;
    int settled = 0;
    long long stop = cycle + CYCLE_LIMIT;
    long long middle_stop = cycle + (MIDDLE_FIRST + MIDDLE_BITS + 2 * PREAMBLE_BITS) / 7;

    int acq_state = ACQ_NONE;

    applied.count = 0;
    for (;;) {
        if (opt->trace)
            note_applied(read, omega);
        step(0, 0, 0);
        log_decisions(read, log, &g);
        count_held(read, log);
        if (read->loop.acq_state != acq_state) {
            if (read->loop.acq_state == ACQ_RUN && out.acq_first < 0)
                out.acq_first = read->loop.next_bit;
            if (acq_state == ACQ_RUN && out.acq_last < 0) {
                out.acq_last = read->loop.next_bit;
                out.acq_last_ppm = ((double)read->loop.integ_last / 1099511627776.0 / g.step_samples - 1.0) * 1e6;
            }
            acq_state = read->loop.acq_state;
        }
        if (!out.at_mark && log->profile[BEFORE_BITS + MARK_BITS - 1] >= 0)
            loops_at_mark(read, &g, fields, &out);
        if (!out.at_end && log->profile[PROFILE_BITS - 1] >= 0) {
            out.at_end = 1;
            out.end_phase = phase_error(read, &g);
        }
        if (read->sync.state == SYNC_SEARCH && !qualified) {
            qualified = 1;
            out.lock = phase_error(read, &g);
        }
        if (!settled && tcr_twin_event_count(1) > timeouts) {
            out.kind = !qualified ? NO_QUALIFICATION : fabs(out.lock) > LOCK_LIMIT ? NO_MARK_LOCK : NO_MARK;
            out.lock = phase_error(read, &g);
            settled = 1;
        }
        if (!settled && tcr_twin_event_count(0) > marks && read->sync.state == SYNC_DATA &&
            read->det_word * 8 > read->sync.data_first + CHECK_BITS + 8)
            settled = 1;

        /* the profile needs the bits after the mark even when it was missed */
        int profiled = log->profile[PROFILE_BITS - 1] >= 0;
        if (settled && (!opt->profile || profiled) && !middle)
            break;
        if (middle && (log->middle_seen >= MIDDLE_BITS || cycle >= middle_stop)) {
            out.at_middle = log->middle_seen >= MIDDLE_BITS;
            out.middle_phase = phase_error(read, &g);
            break;
        }
        if (!middle && cycle >= stop)
            break;
    }

    if (tcr_twin_event_count(0) > marks) {
        double first_sample = tcr_twin_sector_first_sample(marks);
        double slip = (first_sample - (tcr_chan_bit_sample(g.data_track + zone->delay) - 8.0 * (double)adc_shift)) /
                      g.step_samples;
        int errors = 0;
        for (int j = 0; j < CHECK_BITS; j++)
            errors += read->sync.field[j] != tcr_chan_track_level(g.data_track + j);
        out.lock = phase_error(read, &g);
        out.kind = fabs(slip) < 0.5 && errors <= CHECK_ERRORS ? HIT : WRONG_BIT;
        out.detail = out.kind == HIT ? errors : (long long)floor(slip + 0.5);
    }
    out.mark_errors = mark_errors(log, &g);
    if (qualified)
        false_matches(read, log, &g, false_count);
    if (opt->trace && out.kind != HIT)
        trace_miss(read, log, &g, &out, tcr_twin_event_count(0) > marks);

    gate = 0;
    idle(TWIN_FLUSH_CYCLES + IDLE_CYCLES);
    return out;
}

/* SUMMARIES */
typedef struct {
    double sum;
    double square;
    double low;
    double high;
    int count;
} spread_t;

static void spread_add(spread_t *s, double value)
{
    s->sum += value;
    s->square += value * value;
    if (!s->count || value < s->low)
        s->low = value;
    if (!s->count || value > s->high)
        s->high = value;
    s->count++;
}

static void spread_print(const char *name, const spread_t *all, const spread_t *missed)
{
    double mean = all->count ? all->sum / all->count : 0.0;
    double rms = all->count ? sqrt(all->square / all->count) : 0.0;
    double missed_rms = missed->count ? sqrt(missed->square / missed->count) : 0.0;
    printf("  %-38s %+9.3f %9.3f %+9.3f %+9.3f %9.3f\n", name, mean, rms, all->low, all->high, missed_rms);
}

typedef struct {
    long long errors[PROFILE_BITS];
    long long seen[PROFILE_BITS];
    long long middle_errors;
    long long middle_seen;
    long long steady_errors; /* middle window of the reads that did not slip in it */
    long long steady_seen;
    int slipped;
    int slipped_read[8];
    long long ready_errors;
    long long ready_seen;
    long long track_words;
    long long held_words;
    spread_t phase[2];
    spread_t ppm[2];
    spread_t gain[2];
    spread_t dc[2];
    spread_t tap[2];
    spread_t track_lead[2];
    spread_t end_phase[2];
    spread_t middle_phase[2];
} profile_t;

static void profile_add(profile_t *p, const decision_log_t *log, const outcome_t *out)
{
    for (int i = 0; i < PROFILE_BITS; i++)
        if (log->profile[i] >= 0) {
            p->errors[i] += log->profile[i];
            p->seen[i]++;
        }
    p->middle_errors += log->middle_errors;
    p->middle_seen += log->middle_seen;
    if (out->at_middle && log->middle_seen == MIDDLE_BITS && 10 * log->middle_errors < log->middle_seen) {
        p->steady_errors += log->middle_errors;
        p->steady_seen += log->middle_seen;
    } else if (out->at_middle || log->middle_seen) {
        if (p->slipped < 8)
            p->slipped_read[p->slipped] = out->seed;
        p->slipped++;
    }
    p->ready_errors += log->ready_errors;
    p->ready_seen += log->ready_seen;
    p->track_words += log->track_words;
    p->held_words += log->held_words;
    for (int m = 0; m < 2; m++) {
        if (m == 1 && out->kind == HIT)
            continue;
        if (out->at_end)
            spread_add(&p->end_phase[m], out->end_phase);
        if (out->at_middle)
            spread_add(&p->middle_phase[m], out->middle_phase);
    }
    if (!out->at_mark)
        return;
    for (int m = 0; m < 2; m++) {
        if (m == 1 && out->kind == HIT)
            continue;
        spread_add(&p->phase[m], out->mark_phase);
        spread_add(&p->ppm[m], out->mark_ppm);
        spread_add(&p->gain[m], out->mark_gain);
        spread_add(&p->dc[m], out->mark_dc);
        spread_add(&p->tap[m], out->mark_tap);
        spread_add(&p->track_lead[m], (double)out->track_lead);
    }
}

static double ratio(long long a, long long b)
{
    return b ? (double)a / (double)b : 0.0;
}

static void profile_print(const profile_t *p)
{
    static const int edges[] = {-64, -48, -32, -16, -8, 0, 8, 16, 24, 32, 40, 48, 64, 96, 128, 192, 280};
    int bins = (int)(sizeof edges / sizeof edges[0]) - 1;

    printf("\ndecision errors by track bit from the mark's first bit (0 to 23 the mark):\n");
    printf("  %12s %10s %10s\n", "bits", "decisions", "rate");
    for (int b = 0; b < bins; b++) {
        long long errors = 0;
        long long seen = 0;
        for (int i = edges[b]; i < edges[b + 1]; i++) {
            errors += p->errors[i + BEFORE_BITS];
            seen += p->seen[i + BEFORE_BITS];
        }
        printf("  %5d to %4d %10lld %10.2e\n", edges[b], edges[b + 1] - 1, seen, ratio(errors, seen));
    }
    printf("  mark bits one by one:");
    for (int i = 0; i < MARK_BITS; i++)
        printf(" %.1e", ratio(p->errors[BEFORE_BITS + i], p->seen[BEFORE_BITS + i]));
    printf("\n  first %d ready bits of each read: %lld decisions, rate %.2e\n", READY_BITS, p->ready_seen,
           ratio(p->ready_errors, p->ready_seen));
    printf("  field bits %d to %d, every %dth preamble: %lld decisions, rate %.2e\n", MIDDLE_FIRST,
           MIDDLE_FIRST + MIDDLE_BITS - 1, MIDDLE_EVERY, p->middle_seen, ratio(p->middle_errors, p->middle_seen));
    printf("  of these, reads whose loop slipped in the window: %d", p->slipped);
    for (int i = 0; i < p->slipped && i < 8; i++)
        printf("%s%d", i ? ", seed " : " (seed ", p->slipped_read[i]);
    printf("%s; the others' rate %.2e\n", p->slipped ? ")" : "", ratio(p->steady_errors, p->steady_seen));
    printf("  tracking words with residual %d or more, integrator held: %lld of %lld (%.2f%%)\n", TWIN_TRACK_HOLD,
           p->held_words, p->track_words, 100.0 * ratio(p->held_words, p->track_words));

    printf("\nloops as the mark's last bit is decided:         mean       rms    lowest   highest  rms missed\n");
    spread_print("timing phase error, bits", &p->phase[0], &p->phase[1]);
    spread_print("frequency error, ppm", &p->ppm[0], &p->ppm[1]);
    spread_print("gain against the zone, LSB", &p->gain[0], &p->gain[1]);
    spread_print("DC against the zone, LSB", &p->dc[0], &p->dc[1]);
    spread_print("largest tap change, LSB", &p->tap[0], &p->tap[1]);
    spread_print("tracking start before the mark, bits", &p->track_lead[0], &p->track_lead[1]);
    printf("after %d data bits:\n", CHECK_BITS);
    spread_print("timing phase error, bits", &p->end_phase[0], &p->end_phase[1]);
    printf("after field bit %d, every %dth preamble:\n", MIDDLE_FIRST + MIDDLE_BITS - 1, MIDDLE_EVERY);
    spread_print("timing phase error, bits", &p->middle_phase[0], &p->middle_phase[1]);
}

/* ONE SET OF PREAMBLES */
typedef struct {
    int kinds[KINDS];
    false_count_t window;
    long long data_windows;
    long long data_matches;
    int wrong_marks;
    long long check_errors;
    double share;
} tally_t;

static void run_set(double snr, int first, int count, int base_seed, const char *path, const tcr_float_zone_t *zone,
                    const twin_fields_t *fields, const options_t *opt, tally_t *tally)
{
    static decision_log_t log;
    static profile_t profile;

    memset(tally, 0, sizeof *tally);
    memset(&profile, 0, sizeof profile);
    if (opt->ideal)
        printf("zone %s at %.2f dB: %d preambles of %d bits on the bit centres at the zone's rate, timing loop frozen\n",
               path, snr, count, PREAMBLE_BITS);
    else
        printf("zone %s at %.2f dB: %d preambles of %d bits, offset within +/-%.0f ppm, seeds %d00000 on%s\n", path,
               snr, count, PREAMBLE_BITS, PPM_RANGE, base_seed,
               opt->gap_start ? ", read starting 8 to 64 bits before the preamble" : "");

    for (int i = first; i < first + count; i++) {
        outcome_t out = read_preamble(i, base_seed, snr, zone, fields, opt, &log, &tally->window);
        tally->kinds[out.kind]++;
        tally->wrong_marks += out.mark_errors > TWIN_SYNC_MAX_ERR;
        tally->data_windows += log.data_windows;
        tally->data_matches += log.data_matches;
        if (opt->profile)
            profile_add(&profile, &log, &out);
        if (opt->dump) {
            printf("read %4d errors from bit %d:", i, -BEFORE_BITS);
            for (int b = 0; b < PROFILE_BITS; b++)
                putchar(log.profile[b] < 0 ? '.' : log.profile[b] ? 'X' : '-');
            printf("\n");
        }

        if (out.kind == HIT)
            tally->check_errors += out.detail;
        else
            printf("miss %4d: seed %d, lead %d, phase %.3f bit, offset %+7.1f ppm, %s, bit phase error %+.2f, "
                   "%d mark bits wrong%s\n",
                   i, out.seed, out.lead, out.phase, out.ppm, kind_name[out.kind], out.lock, out.mark_errors,
                   out.kind == WRONG_BIT ? (out.detail ? ", slipped" : ", data errors") : "");
    }

    printf("\n");
    for (int k = 0; k < KINDS; k++)
        printf("%-24s %5d\n", kind_name[k], tally->kinds[k]);
    tally->share = (double)tally->kinds[HIT] / (double)count;
    printf("bit errors in the first %d data bits after a found mark: %lld (%.2e)\n", CHECK_BITS,
           tally->check_errors, ratio(tally->check_errors, (long long)tally->kinds[HIT] * CHECK_BITS));
    printf("marks decided with more than %d NRZI bits wrong: %d\n", TWIN_SYNC_MAX_ERR, tally->wrong_marks);
    printf("false matches at the window's other end bits: %lld of %lld before the mark's last bit (%.1e), "
           "%lld of %lld after it (%.1e)\n",
           tally->window.before_matches, tally->window.before,
           ratio(tally->window.before_matches, tally->window.before), tally->window.after_matches,
           tally->window.after, ratio(tally->window.after_matches, tally->window.after));
    if (tally->data_windows)
        printf("false matches in field bits %d to %d: %lld of %lld end bits (%.1e)\n", MIDDLE_FIRST,
               MIDDLE_FIRST + MIDDLE_BITS - 1, tally->data_matches, tally->data_windows,
               ratio(tally->data_matches, tally->data_windows));
    if (opt->profile)
        profile_print(&profile);
}

/* Arguments after the zone case: preambles, seed and first (index of the
   first preamble), snr (a given SNR in place of the measured ones), rise
   (the ADC word of every rise), mode (ideal or gap), profile, dump (the
   profile and each read's decisions around the mark), and trace (the search
   window, mark distances, decision errors and bit phase of every read not
   found at the exact bit). */
int main(int argc, char **argv)
{
    const char *path = argc > 1 ? argv[1] : "dv/tests/cases/zone_d20.hex";
    int count = PREAMBLES;
    int base_seed = 1;
    int first = 0;
    double given_snr = NAN;
    options_t opt = {0};
    uint32_t part[TWIN_ZONE_PARTS];
    twin_zone_t packed;
    twin_fields_t fields;
    tcr_float_zone_t zone;
    tcr_ber_curve_t curve;
    tally_t at_float;
    tally_t at_fixed;

    setvbuf(stdout, NULL, _IOLBF, 0);
    for (int a = 2; a < argc; a++) {
        if (!strncmp(argv[a], "preambles=", 10))
            count = atoi(argv[a] + 10);
        else if (!strncmp(argv[a], "seed=", 5))
            base_seed = atoi(argv[a] + 5);
        else if (!strncmp(argv[a], "snr=", 4))
            given_snr = atof(argv[a] + 4);
        else if (!strcmp(argv[a], "mode=ideal"))
            opt.ideal = 1;
        else if (!strcmp(argv[a], "mode=gap"))
            opt.gap_start = 1;
        else if (!strncmp(argv[a], "rise=", 5))
            rise_word = atoll(argv[a] + 5);
        else if (!strncmp(argv[a], "first=", 6))
            first = atoi(argv[a] + 6);
        else if (!strcmp(argv[a], "profile"))
            opt.profile = 1;
        else if (!strcmp(argv[a], "dump"))
            opt.dump = opt.profile = 1;
        else if (!strcmp(argv[a], "trace"))
            opt.trace = 1;
        else {
            fprintf(stderr, "tcr_sync_target: unknown argument %s\n", argv[a]);
            return 2;
        }
    }

    if (!tcr_float_load(path, part, &zone)) {
        fprintf(stderr, "tcr_sync_target: cannot read zone case %s\n", path);
        return 2;
    }
    memcpy(packed.part, part, sizeof packed.part);
    twin_fields_decode(&packed, &fields);

    if (isnan(given_snr)) {
        if (!tcr_ber_open(path)) {
            fprintf(stderr, "tcr_sync_target: cannot read zone case %s\n", path);
            return 2;
        }
        tcr_ber_curve(&curve);
        tcr_ber_close();
        printf("SNR of BER %.0e on make ber's track, %lld bits a point: floating-point model %.2f dB, "
               "bit-exact chain %.2f dB\n\n",
               TCR_BER_TARGET, curve.bits, curve.at_float, curve.at_fixed);
        if (isnan(curve.at_float) || isnan(curve.at_fixed)) {
            printf("BER 1e-3 not crossed on the measured points: FAIL\n");
            return 1;
        }
    } else {
        curve.at_float = curve.at_fixed = given_snr;
        printf("SNR given as %.2f dB, not measured\n\n", given_snr);
    }

    printf("mark 0x%06X, up to %d errors; a uniformly random window matches with probability %.2e\n\n",
           TWIN_SYNC_MARK, TWIN_SYNC_MAX_ERR, random_match_rate());
    load_zone(part);
    if (opt.ideal)
        step(1, TCR_LOOP_CFG, TCR_LOOP_FREEZE_TIMING);

    run_set(curve.at_float, first, count, base_seed, path, &zone, &fields, &opt, &at_float);
    if (curve.at_fixed != curve.at_float) {
        options_t plain = opt;
        plain.profile = 0;
        printf("\n");
        run_set(curve.at_fixed, first, count, base_seed, path, &zone, &fields, &plain, &at_fixed);
    } else {
        at_fixed = at_float;
    }

    int pass = at_float.share >= TARGET && !tcr_twin_debug_count(1);
    printf("\nsync at the exact bit, floating-point model's SNR of BER %.0e (%.2f dB): %d of %d (%.2f%%, target "
           "%.1f%%): %s\n",
           TCR_BER_TARGET, curve.at_float, at_float.kinds[HIT], count, 100.0 * at_float.share, 100.0 * TARGET,
           pass ? "PASS" : "FAIL");
    printf("sync at the exact bit, bit-exact chain's SNR of BER %.0e (%.2f dB): %d of %d (%.2f%%)\n", TCR_BER_TARGET,
           curve.at_fixed, at_fixed.kinds[HIT], count, 100.0 * at_fixed.share);
    if (tcr_twin_debug_count(1))
        printf("twin internal errors: %lld\n", tcr_twin_debug_count(1));
    return pass ? 0 : 1;
}

#endif
