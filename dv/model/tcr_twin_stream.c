#include <string.h>

#include "../../sw/tcr_regs.h"
#include "tcr_interp_table.h"
#include "tcr_twin_units.h"

#define RING(k) ((int)((k) & (TWIN_BIT_RING - 1)))
#define WORD(w) ((int)((w) & (TWIN_WORD_RING - 1)))
#define SLOT(m) ((int)((m) & (TWIN_ERROR_RING - 1)))
#define ONE ((int64_t)1 << 24)
#define GROUP(position) ((((position) >> 24) + 4) >> 3)

#define TAP_LOW (-((int64_t)1 << 25))
#define TAP_HIGH (((int64_t)1 << 25) - 1)
#define GAIN_HIGH (((int64_t)1 << 26) - 1)
#define DC_LOW (-((int64_t)1 << 23))
#define DC_HIGH (((int64_t)1 << 23) - 1)

/* round(1024 tan((2i + 1) pi / 256)) */
static const int arctan_step[32] = {13,  38,  63,  88,  114, 139, 165, 191, 217, 243, 270,
                                    297, 324, 352, 381, 410, 439, 469, 500, 531, 564, 597,
                                    631, 666, 703, 740, 779, 820, 862, 905, 951, 999};

/* round(256 cos(pi f / 128)) */
static const int quarter_cosine[65] = {
    256, 256, 256, 255, 255, 254, 253, 252, 251, 250, 248, 247, 245, 243, 241, 239, 237,
    234, 231, 229, 226, 223, 220, 216, 213, 209, 206, 202, 198, 194, 190, 185, 181, 177,
    172, 167, 162, 157, 152, 147, 142, 137, 132, 126, 121, 115, 109, 104, 98,  92,  86,
    80,  74,  68,  62,  56,  50,  44,  38,  31,  25,  19,  13,  6,   0};

static int64_t shift_right(int64_t value, int bits)
{
    return value >= 0 ? value >> bits : -((-value - 1) >> bits) - 1;
}

static int64_t clamp(int64_t value, int64_t low, int64_t high)
{
    return value < low ? low : value > high ? high : value;
}

static int64_t min64(int64_t a, int64_t b)
{
    return a < b ? a : b;
}

static int sat8(int64_t value)
{
    return (int)clamp(value, -128, 127);
}

static int sign(int64_t value)
{
    return (value > 0) - (value < 0);
}

/* floor(error 2^up / 2^shift), zero when the shift field is zero */
static int64_t loop_term(int64_t error, int up, int shift)
{
    return shift ? shift_right(error * ((int64_t)1 << up), shift) : 0;
}

/* SECTORS OF THE READ */
static twin_span_t *push_span(twin_read_t *read, int64_t start)
{
    twin_span_t *span = &read->span[read->spans % TWIN_SECTOR_HISTORY];

    memset(span, 0, sizeof *span);
    span->start = start;
    span->detect = -1;
    span->track = -1;
    span->data_first = -1;
    span->end_word = -1;
    span->first = read->spans == 0;
    span->index = read->spans++;
    return span;
}

static twin_span_t *newest_span(twin_read_t *read)
{
    return read->spans ? &read->span[(read->spans - 1) % TWIN_SECTOR_HISTORY] : NULL;
}

twin_span_t *twin_stream_span(twin_read_t *read, int64_t word)
{
    for (int i = 0; i < read->spans && i < TWIN_SECTOR_HISTORY; i++) {
        twin_span_t *span = &read->span[(read->spans - 1 - i) % TWIN_SECTOR_HISTORY];
        if (span->start <= word)
            return span;
    }
    return NULL;
}

static int sector_start_in(const twin_read_t *read, int64_t first, int64_t last)
{
    for (int i = 0; i < read->spans && i < TWIN_SECTOR_HISTORY; i++) {
        int64_t start = read->span[(read->spans - 1 - i) % TWIN_SECTOR_HISTORY].start;
        if (start >= first && start <= last)
            return 1;
    }
    return 0;
}

/* The next sector start is known once the field's last bit has been
   interpolated with its gate flag set, which is before framing reaches it. */
static void follow_sector_end(twin_read_t *read, int64_t word)
{
    twin_span_t *span = newest_span(read);

    if (!span || span->next_known || span->end_word < 0 || word < span->end_word)
        return;
    span->next_known = 1;
    if (read->gate[RING(span->data_first + TWIN_FIELD_BITS - 1)])
        push_span(read, span->end_word);
}

void twin_stream_qualified(twin_read_t *read, int64_t bit)
{
    twin_span_t *span = twin_stream_span(read, bit >> 3);
    int delay = read->loop.track_delay;

    if (span && span->track < 0)
        span->track = (bit >> 3) + (delay > TWIN_TRACK_DELAY_MIN ? delay : TWIN_TRACK_DELAY_MIN);
}

void twin_stream_mark(twin_read_t *read, int64_t first_bit)
{
    twin_span_t *span = twin_stream_span(read, first_bit >> 3);

    if (span) {
        span->data_first = first_bit;
        span->end_word = (first_bit + TWIN_FIELD_BITS - 1) / 8 + 1;
    }
}

/* TIMING LOOP */
void twin_stream_loops(twin_read_t *read, const twin_fields_t *fields, int closed)
{
    twin_loop_t *loop = &read->loop;
    int64_t center = fields->omega << 16;
    int64_t window = fields->omega << 8;

    loop->on = closed && fields->kp_acq != 0;
    loop->kp_acq = fields->kp_acq;
    loop->ki_acq = fields->ki_acq;
    loop->kp_trk = fields->kp_trk;
    loop->ki_trk = fields->ki_trk;
    loop->track_delay = fields->track_delay;
    loop->integ_low = center - window > ((int64_t)1 << 40) ? center - window : (int64_t)1 << 40;
    loop->integ_high = min64(((int64_t)(TWIN_S_MAX + 1) << 16) - 1, center + window);
    loop->integ_last = center;
    loop->integ_before = center;
    loop->position = fields->start_phase;
    read->adapt_on = closed;
}

/* Acquisition and tracking errors are kept in rings of their own. A
   tracking error that a sector start drops can fall due in the same ADC
   word as an acquisition error of the new sector, so the drop is decided
   when the word comes up. */
static void schedule(twin_loop_error_t *ring, int64_t word, int64_t source, int64_t error, int kp, int ki)
{
    twin_loop_error_t *slot = &ring[SLOT(word)];

    if (slot->word == word)
        twin_on_internal_error("two timing errors of one kind in one ADC word");
    slot->word = word;
    slot->source = source;
    slot->step = loop_term(error, 12, kp);
    slot->integral = loop_term(error, 20, ki);
}

/* Any acquisition still open belongs to an earlier sector. Its remaining
   groups lie after the next sector start, where it takes none, so it can be
   replaced. */
static void begin_jump(twin_loop_t *loop, const twin_jump_t *jump)
{
    loop->jump_state = JUMP_WAIT;
    loop->jump_word = jump->word;
    loop->jump_total = jump->total;
    loop->jump_end = -1;
    loop->rho = jump->rho;
    loop->acq_state = ACQ_WAIT;
    loop->acq_sector = jump->sector;
    loop->acq_integral = jump->integral;
}

/* One ADC word of the NCO: step, kick and integrator, and the positions of
   the word's group. Also run on a copy to look a few words ahead. */
static int nco_word(twin_loop_t *loop, const twin_read_t *read, int frozen, int64_t *positions)
{
    int64_t m = loop->word;
    int64_t base = loop->integ_before >> 16;
    int64_t step = 0;
    int64_t integral = 0;
    int64_t kick = 0;
    twin_loop_error_t *tracking = &loop->tracking[SLOT(m)];
    twin_loop_error_t *acquisition = &loop->acquisition[SLOT(m)];
    twin_loop_error_t *error = NULL;
    int use_error;
    int jump_here = 0;
    int count = 0;

    /* error due in this word */
    if (tracking->word == m) {
        tracking->word = -1;
        if (!sector_start_in(read, tracking->source + 1, tracking->source + TWIN_TRACK_WORDS))
            error = tracking;
    }
    if (acquisition->word == m) {
        acquisition->word = -1;
        if (error)
            twin_on_internal_error("two timing errors in one ADC word");
        error = acquisition;
    }
    use_error = error != NULL;

    /* zero-phase jump */
    if (loop->jump_state == JUMP_NONE && loop->jump_queued) {
        loop->jump_queued = 0;
        if (loop->next_jump.word < m)
            twin_on_internal_error("zero-phase jump due before the previous one ended");
        begin_jump(loop, &loop->next_jump);
    }
    switch (loop->jump_state) {
    case JUMP_WAIT:
        if (m != loop->jump_word)
            break;
        use_error = 0;
        if (frozen) {
            loop->jump_state = JUMP_NONE;
            loop->acq_state = ACQ_NONE;
            break;
        }
        step = min64(loop->jump_total >> 3, TWIN_S_MAX - base);
        loop->jump_step = step;
        jump_here = 1;
        break;
    case JUMP_HOLD:
        use_error = 0;
        loop->jump_state = JUMP_KICK;
        break;
    case JUMP_KICK:
        use_error = 0;
        if (frozen)
            break;
        kick = min64(loop->jump_rest, TWIN_S_MAX - base);
        loop->jump_rest -= kick;
        if (loop->jump_rest == 0) {
            loop->jump_state = JUMP_NONE;
            loop->jump_end = m;
            if (loop->acq_state == ACQ_WAIT) {
                loop->acq_state = ACQ_RUN;
                loop->acq_from = m + 2;
            }
        }
        break;
    default:
        break;
    }
    if (use_error && !frozen) {
        step = error->step;
        integral = error->integral;
    }

    /* group m: every bit whose last tap lies in this ADC word */
    int64_t sigma = clamp(base + step, ONE, TWIN_S_MAX);
    while (count < 9 && GROUP(loop->position) == m) {
        int64_t next = loop->position + sigma;
        positions[count++] = loop->position;
        if (GROUP(next) != m)
            next += kick;
        loop->position = next;
    }
    loop->next_bit += count;

    if (jump_here) {
        loop->jump_rest = loop->jump_total - count * loop->jump_step;
        loop->jump_state = JUMP_HOLD;
    }

    int64_t integ = clamp(loop->integ_last + integral, loop->integ_low, loop->integ_high);
    loop->integ_before = loop->integ_last;
    loop->integ_last = integ;
    loop->word++;
    return count;
}

static int expected_2t(int64_t bit, int rho)
{
    int phase = (int)((bit + rho) & 3);
    return phase == 0 ? 1 : phase == 2 ? -1 : 0;
}

/* Mueller-Muller error of group m on the two-sample values, applied in ADC
   word m + 5. */
static void acquire_group(twin_read_t *read, int64_t m, int64_t first, int count)
{
    twin_loop_t *loop = &read->loop;
    int64_t error = 0;

    if (loop->acq_state != ACQ_RUN || m < loop->acq_from || count == 0)
        return;

    twin_span_t *span = &read->span[loop->acq_sector % TWIN_SECTOR_HISTORY];
    int64_t next_start = loop->acq_sector + 1 < read->spans
                             ? read->span[(loop->acq_sector + 1) % TWIN_SECTOR_HISTORY].start
                             : TWIN_NEVER;
    if ((span->track >= 0 && first >= 8 * span->track) || (next_start != TWIN_NEVER && first >= 8 * next_start)) {
        loop->acq_state = ACQ_NONE;
        return;
    }

    for (int64_t k = first; k < first + count; k++) {
        int e = expected_2t(k, loop->rho);
        int value = read->v[RING(k)];
        if ((e > 0 && value <= 0) || (e < 0 && value >= 0)) {
            loop->acq_state = ACQ_NONE;
            return;
        }
        error += (int64_t)value * expected_2t(k - 1, loop->rho) - (int64_t)read->v[RING(k - 1)] * e;
    }
    schedule(loop->acquisition, m + TWIN_ACQ_LATENCY, -1, error, loop->kp_acq, loop->acq_integral);
}

/* ZERO-PHASE START */
static void zero_phase_start(twin_read_t *read, int span_index, int64_t word)
{
    twin_loop_t *loop = &read->loop;
    int64_t x = 0;
    int64_t y = 0;
    int64_t u;
    int64_t v;
    int r;
    int q = 0;

    for (int j = 0; j < TWIN_DETECT_RUN; j++) {
        x += read->word_c[WORD(word - j)];
        y -= read->word_s[WORD(word - j)];
    }

    /* X = Y = 0 takes rotation 0 */
    if (x > 0 && y >= 0) {
        r = 0, u = x, v = y;
    } else if (x <= 0 && y > 0) {
        r = 1, u = y, v = -x;
    } else if (x < 0 && y <= 0) {
        r = 2, u = -x, v = -y;
    } else if (x >= 0 && y < 0) {
        r = 3, u = -y, v = x;
    } else {
        r = 0, u = 0, v = 0;
    }

    if (x != 0 || y != 0) {
        int64_t a = u < v ? u : v;
        int64_t b = u < v ? v : u;
        int q1 = 0;
        for (int i = 0; i < 32; i++)
            q1 += 1024 * a >= arctan_step[i] * b;
        q = v > u ? 64 - q1 : q1;
    }

    twin_jump_t jump = {
        .word = read->word_adc[WORD(word)] + TWIN_JUMP_LATENCY,
        .total = (((64 - q) & 63) * read->omega) >> 6,
        .rho = q ? (r + 1) & 3 : r,
        .sector = span_index,
        .integral = read->span[span_index % TWIN_SECTOR_HISTORY].first ? loop->ki_acq : 0,
    };

    /* A sector detected at its field's end can still have its jump to run
       when the next sector is detected, and that jump is made as well. */
    if (loop->jump_state == JUMP_NONE) {
        begin_jump(loop, &jump);
    } else {
        if (loop->jump_queued)
            twin_on_internal_error("third zero-phase jump in flight");
        loop->next_jump = jump;
        loop->jump_queued = 1;
    }
}

static int y_at(const twin_read_t *read, int64_t bit)
{
    return bit < 0 ? 0 : read->y[RING(bit)];
}

static void word_2t(twin_read_t *read, int64_t word)
{
    int64_t c = 0;
    int64_t s = 0;
    int64_t n = 0;
    int64_t r = 0;

    for (int i = 0; i < 8; i++) {
        int64_t k = 8 * word + i;
        int64_t sample = y_at(read, k);
        int64_t two = sample - y_at(read, k - 2);
        int64_t rest = sample + y_at(read, k - 2) - y_at(read, k - 1) - y_at(read, k - 3);
        if (i & 1)
            s += (i & 2) ? -sample : sample;
        else
            c += (i & 2) ? -sample : sample;
        n += two < 0 ? -two : two;
        r += rest < 0 ? -rest : rest;
    }
    int64_t magnitude = (c < 0 ? -c : c) + (s < 0 ? -s : s);
    read->word_c[WORD(word)] = (int)c;
    read->word_s[WORD(word)] = (int)s;
    read->word_2t[WORD(word)] = magnitude >= 64 && 5 * magnitude >= 2 * n && 2 * r <= n;
}

static void check_detection(twin_read_t *read)
{
    for (; read->detect_checked < read->next_word; read->detect_checked++) {
        int64_t word = read->detect_checked;
        twin_span_t *span = twin_stream_span(read, word);
        int run = 1;

        if (!span || span->detect >= 0 || word < span->start + TWIN_DETECT_RUN - 1)
            continue;
        for (int j = 0; j < TWIN_DETECT_RUN; j++)
            run &= read->word_2t[WORD(word - j)];
        if (!run)
            continue;
        span->detect = word;
        zero_phase_start(read, span->index, word);
    }
}

/* INTERPOLATOR */
static int sample(const twin_read_t *read, int64_t m)
{
    int64_t word = shift_right(m, 3);
    return read->adc[(word + 1) & (TWIN_ADC_RING - 1)][m & 7];
}

static void interpolate(twin_read_t *read, int64_t bit, int64_t position, int64_t group, int64_t cycle)
{
    int64_t n = position >> 24;
    int phase = (int)((position >> 18) & 63);
    int64_t sum = 32;

    for (int t = 0; t < 8; t++)
        sum += tcr_interp_table[phase][t] * sample(read, n - 3 + t);
    read->y[RING(bit)] = sat8(shift_right(sum, 6));
    read->v[RING(bit)] = quarter_cosine[phase] * sample(read, n) + quarter_cosine[64 - phase] * sample(read, n + 1);
    read->position[RING(bit)] = position;
    read->group[RING(bit)] = group;
    read->gate[RING(bit)] = read->fall_cycle < 0 || cycle < read->fall_cycle;
}

int64_t twin_stream_bit_cycle(const twin_read_t *read, int64_t bit)
{
    if (bit >= read->loop.next_bit || bit < read->loop.next_bit - TWIN_BIT_RING || bit < 0)
        return -1;
    return read->start_cycle + TWIN_ITR_START_DELAY + read->group[RING(bit)];
}

/* EQUALIZER */
int twin_eq_tap(const twin_read_t *read, int t)
{
    return (int)shift_right(read->acc_tap[t], 16);
}

int twin_eq_gain(const twin_read_t *read)
{
    return (int)(read->acc_gain >> 16);
}

int twin_eq_dc(const twin_read_t *read)
{
    return (int)shift_right(read->acc_dc, 16);
}

static void load_equalizer(twin_read_t *read, int64_t word)
{
    for (int t = 0; t < 10; t++)
        read->acc_tap[t] = (int64_t)read->eq_now.eq_tap[t] * 65536;
    read->acc_gain = (int64_t)read->eq_now.eq_gain * 65536;
    read->acc_dc = (int64_t)read->eq_now.eq_dc * 65536;
    read->eq_change = word;
}

static int in_field(twin_read_t *read, int64_t word)
{
    twin_span_t *span = twin_stream_span(read, word);

    if (!span || span->data_first < 0)
        return 0;
    return word >= (span->data_first + 7) / 8 + 4 && word <= (span->data_first + TWIN_FIELD_BITS) / 8 - 1;
}

/* Result of word v - 20 into the accumulators as word v enters. */
static void adapt(twin_read_t *read, int64_t word)
{
    const twin_fields_t *fields = &read->eq_now;
    int64_t source = word - TWIN_EQ_WORDS;
    int slot = WORD(source);
    uint32_t freeze = read->loop_cfg_now; /* as set in c(8v + 7), this cycle */

    if (!read->adapt_on || source < 0 || read->result_word[slot] != source || source < read->eq_change)
        return;
    twin_span_t *span = twin_stream_span(read, word);
    if (!span || span->detect < 0 || source < span->detect + TWIN_DETECT_RUN)
        return;

    if (!(freeze & TCR_LOOP_FREEZE_GAIN) && fields->gain_shift)
        read->acc_gain =
            clamp(read->acc_gain - loop_term(read->result_gain[slot], 16, fields->gain_shift), 0, GAIN_HIGH);
    if (!(freeze & TCR_LOOP_FREEZE_DC) && fields->dc_shift)
        read->acc_dc = clamp(read->acc_dc - loop_term(read->result_dc[slot], 16, fields->dc_shift), DC_LOW, DC_HIGH);
    if (!(freeze & TCR_LOOP_FREEZE_LMS) && fields->lms_shift && in_field(read, source))
        for (int t = 0; t < 10; t++)
            read->acc_tap[t] = clamp(read->acc_tap[t] - (int64_t)read->result_lms[slot][t] * (1 << (16 - fields->lms_shift)),
                                     TAP_LOW, TAP_HIGH);
}

static void equalize_word(twin_read_t *read, int64_t word)
{
    const twin_fields_t *fields = &read->eq_now;
    int64_t taps[10];
    int64_t gain = read->acc_gain >> 16;
    int64_t dc = shift_right(read->acc_dc, 16);

    for (int t = 0; t < 10; t++)
        taps[t] = shift_right(read->acc_tap[t], 16);
    for (int lane = 0; lane < 8; lane++) {
        int64_t bit = 8 * word + lane;
        int64_t sum = 0;
        for (int t = 0; t < 10 && t <= bit; t++)
            sum += taps[t] * read->y[RING(bit - t)];
        int z = sat8(shift_right(sum * gain + 32768, 16) + dc);
        read->z[RING(bit)] = z;
        read->tentative[RING(bit)] = z > fields->slice_thr ? 1 : z < -fields->slice_thr ? -1 : 0;
    }
    memcpy(read->word_resp[WORD(word)], fields->resp, sizeof fields->resp);
}

/* A word is complete: equalizer update, equalization, 2T statistics and the
   tracking error of word v - 20. */
static void emit_word(twin_read_t *read, int64_t word, int64_t adc_word)
{
    read->word_adc[WORD(word)] = adc_word;
    follow_sector_end(read, word);

    if (word == 0) {
        load_equalizer(read, 0);
    } else if (word == read->eq_switch) {
        if (!read->eq_next_known)
            twin_on_internal_error("equalizer change-over before its snapshot");
        read->eq_now = read->eq_next;
        read->eq_switch = -1;
        load_equalizer(read, word);
    } else {
        adapt(read, word);
    }
    equalize_word(read, word);
    word_2t(read, word);

    int64_t source = word - TWIN_TRACK_WORDS;
    if (read->loop.on && source >= 0 && read->result_word[WORD(source)] == source) {
        twin_span_t *span = twin_stream_span(read, source);
        if (span && span->track >= 0 && source >= span->track) {
            /* A word whose decisions do not fit its samples leaves the
               integrator alone and moves the phase at a quarter of the gain. */
            int held = read->result_residual[WORD(source)] >= TWIN_TRACK_HOLD;
            int kp = read->loop.kp_trk;
            if (held && kp)
                kp += TWIN_TRACK_HOLD_SHIFT;
            schedule(read->loop.tracking, adc_word + TWIN_TRACK_LATENCY, source, read->result_track[WORD(source)], kp,
                     held ? 0 : read->loop.ki_trk);
        }
    }
    read->next_word = word + 1;
}

/* DETECTOR */
static int detector_ready(twin_read_t *read, int64_t word)
{
    if (word == read->det_switch) {
        if (!read->det_next_known)
            twin_on_internal_error("detector change-over before its snapshot");
        read->det_now = read->det_next;
        read->det_switch = -1;
    }
    if (word >= read->dead_from)
        return 0;
    return word < read->blank_from || word >= read->blank_to;
}

static int z_at(const twin_read_t *read, int64_t bit)
{
    return bit < 8 * read->next_word ? read->z[RING(bit)] : 0;
}

static int boundary_filter(int boundary)
{
    return boundary < 2 ? 0 : boundary < 4 ? 1 : 2;
}

static unsigned comparators(const twin_fields_t *fields, const int32_t *filter, unsigned h)
{
    unsigned y = 0;
    for (int b = 0; b < 5; b++)
        if (filter[boundary_filter(b)] >= fields->threshold[h][b])
            y |= 1u << b;
    return y;
}

static int margin(const twin_fields_t *fields, const int32_t *filter, unsigned h, int b)
{
    int64_t distance = (int64_t)filter[boundary_filter(b)] - fields->threshold[h][b];
    if (distance < 0)
        distance = -distance;
    int64_t scaled = (distance * fields->rel_scale[b]) >> (7 + fields->rel_shift);
    return scaled > 15 ? 15 : (int)scaled;
}

static void detect_word(twin_read_t *read, int64_t word, int ready)
{
    const twin_fields_t *fields = &read->det_now;

    for (int lane = 0; lane < 8; lane++) {
        int64_t bit = 8 * word + lane;
        int decision = 0;
        int reliability = 0;

        if (ready) {
            int32_t filter[3];
            unsigned h = read->history & 15u;
            int c = (int)(h & 1u);

            for (int m = 0; m < 3; m++) {
                filter[m] = 0;
                for (int j = 0; j < 3; j++)
                    filter[m] += fields->det_q[m][j] * z_at(read, bit + j);
            }
            unsigned y = comparators(fields, filter, h);
            decision = (int)((fields->dtab[c] >> y) & 1u);

            /* Max-Log margin over the boundaries that bound the decision */
            reliability = 15;
            for (int b = 0; b < 5; b++) {
                if ((int)((fields->dtab[c] >> (y ^ (1u << b))) & 1u) == decision)
                    continue;
                int mu = margin(fields, filter, h, b);
                if (mu < reliability)
                    reliability = mu;
            }

            /* error propagation through the previous decision */
            unsigned flipped = h ^ 1u;
            int other = (int)((fields->dtab[c ^ 1] >> comparators(fields, filter, flipped)) & 1u);
            int previous = bit > 0 ? read->reliability[RING(bit - 1)] : 0;
            if (other != decision && previous < reliability)
                reliability = previous;
        }
        read->decision[RING(bit)] = decision;
        read->reliability[RING(bit)] = (unsigned char)reliability;
        read->history = ((read->history << 1) | (unsigned)decision) & 15u;
    }
}

/* Expected equalized sample from the decisions, with word w's response. */
static int64_t expected_z(const twin_read_t *read, const int *resp, int64_t bit)
{
    int64_t sum = 0;
    for (int j = 0; j < 5; j++) {
        int64_t k = bit - j;
        sum += (k >= 0 && read->decision[RING(k)]) ? resp[j] : -resp[j];
    }
    return sum;
}

/* Gain, DC, LMS, tracking and residual results of a word whose decisions are
   known. */
static void word_results(twin_read_t *read, int64_t word, int ready)
{
    int slot = WORD(word);
    const int *resp = read->word_resp[slot];
    int64_t gain = 0;
    int64_t dc = 0;
    int64_t track = 0;
    int64_t residual = 0;
    int lms[10] = {0};

    read->word_ready[slot] = (unsigned char)ready;
    read->result_word[slot] = -1;
    if (!ready || word == 0 || !read->word_ready[WORD(word - 1)])
        return;

    int64_t previous_z = 8 * word > 0 ? read->z[RING(8 * word - 1)] : 0;
    int64_t previous_hat = 8 * word > 0 ? expected_z(read, resp, 8 * word - 1) : 0;
    for (int lane = 0; lane < 8; lane++) {
        int64_t bit = 8 * word + lane;
        int64_t z = read->z[RING(bit)];
        int64_t hat = expected_z(read, resp, bit);
        int64_t error = z - hat;
        int error_sign = sign(error);

        gain += sign(hat) * error;
        dc += error;
        residual += error < 0 ? -error : error;
        for (int t = 0; t < 10; t++)
            lms[t] += error_sign * sign(y_at(read, bit - t));
        track += z * previous_hat - previous_z * hat;
        previous_z = z;
        previous_hat = hat;
    }
    read->result_word[slot] = word;
    read->result_gain[slot] = gain;
    read->result_dc[slot] = dc;
    read->result_track[slot] = track;
    read->result_residual[slot] = residual;
    memcpy(read->result_lms[slot], lms, sizeof lms);
}

/* STREAM CONTROL */
void twin_stream_begin(twin_read_t *read, int64_t cycle)
{
    memset(read, 0, sizeof *read);
    read->active = 1;
    read->start_cycle = cycle;
    read->fall_cycle = -1;
    read->eq_switch = -1;
    read->det_switch = -1;
    read->blank_from = 0;
    read->blank_to = TWIN_DET_READY_READ;
    read->dead_from = TWIN_NEVER;
    read->sync.state = SYNC_ACQUIRE;
    for (int i = 0; i < TWIN_ERROR_RING; i++) {
        read->loop.acquisition[i].word = -1;
        read->loop.tracking[i].word = -1;
    }
    for (int i = 0; i < TWIN_WORD_RING; i++)
        read->result_word[i] = -1;
    read->loop.jump_end = -1;
    push_span(read, 0);
}

void twin_stream_adc(twin_read_t *read, int64_t cycle, long long adc_word)
{
    int64_t word = cycle - read->start_cycle - TWIN_ITR_START_DELAY;
    if (word < -1)
        return;
    for (int i = 0; i < 8; i++) {
        int value = (int)((adc_word >> (6 * i)) & 0x3F);
        read->adc[(word + 1) & (TWIN_ADC_RING - 1)][i] = (int8_t)(value >= 32 ? value - 64 : value);
    }
}

static void detect_and_frame(twin_read_t *read)
{
    int64_t word = read->det_word;
    int ready = detector_ready(read, word);

    detect_word(read, word, ready);
    word_results(read, word, ready);
    twin_sync_word(read, word, ready);
    read->det_word++;
    if (read->sync.state == SYNC_WAIT_GATE_LOW)
        read->stopped = 1;
}

/* One ADC word a cycle. The stream runs on through a timeout or an abort
   until the flush, because the loops and their registers do. */
void twin_stream_advance(twin_read_t *read, int64_t cycle)
{
    int64_t positions[9];

    if (!read->timing_valid || read->ended)
        return;
    int64_t m = cycle - read->start_cycle - TWIN_ITR_START_DELAY;
    if (m < read->loop.word)
        return;

    int frozen = !read->loop.on || (read->loop_cfg_before & TCR_LOOP_FREEZE_TIMING);
    int64_t first = read->loop.next_bit;
    int count = nco_word(&read->loop, read, frozen, positions);
    for (int i = 0; i < count; i++) {
        int64_t bit = first + i;
        interpolate(read, bit, positions[i], m, cycle);
        if ((bit & 7) == 7)
            emit_word(read, bit >> 3, m);
    }
    acquire_group(read, m, first, count);

    /* the detector looks two bits into the next word */
    while (read->det_word + 2 <= read->next_word)
        detect_and_frame(read);
    check_detection(read);
}

/* Read bit to last-tap cycle, for bits in the ring and up to the horizon
   ahead, assuming LOOP_CFG keeps loop_cfg from the next cycle on. */
int64_t twin_stream_predict_cycle(const twin_read_t *read, int64_t bit, uint32_t loop_cfg)
{
    static twin_loop_t copy;
    int64_t positions[9];

    if (!read->timing_valid || bit < 0)
        return -1;
    if (bit < read->loop.next_bit)
        return twin_stream_bit_cycle(read, bit);

    copy = read->loop;
    for (int h = 0; h < TWIN_LOOP_HORIZON; h++) {
        uint32_t cfg = h == 0 ? read->loop_cfg_now : loop_cfg;
        nco_word(&copy, read, !copy.on || (cfg & TCR_LOOP_FREEZE_TIMING), positions);
        if (bit < copy.next_bit)
            return read->start_cycle + TWIN_ITR_START_DELAY + copy.word - 1;
    }
    return -1;
}

int twin_stream_errors_left(const twin_read_t *read)
{
    for (int i = 0; i < TWIN_ERROR_RING; i++) {
        const twin_loop_error_t *tracking = &read->loop.tracking[i];
        if (read->loop.acquisition[i].word >= read->loop.word)
            return 1;
        if (tracking->word >= read->loop.word &&
            !sector_start_in(read, tracking->source + 1, tracking->source + TWIN_TRACK_WORDS))
            return 1;
    }
    return 0;
}

void twin_stream_finish(twin_read_t *read)
{
    read->ended = 1;
    if (read->timing_valid && read->det_word < read->next_word)
        detect_and_frame(read);

    /* A mark on lane 7 of the last word leaves a field with no bit emitted.
       Every bit of it has a gate flag of 0, so the sector aborts. */
    if (read->sync.state == SYNC_DATA) {
        read->sync.state = SYNC_WAIT_GATE_LOW;
        twin_on_abort(read);
    }
}

void twin_stream_sector_start(twin_read_t *read, int64_t last_bit)
{
    int64_t start_word = last_bit / 8 + 1;
    twin_span_t *span = newest_span(read);

    if (span && span->start != start_word) {
        span->next_known = 1;
        push_span(read, start_word);
    }
    read->eq_switch = start_word + TWIN_EQ_SWITCH_WORDS;
    read->eq_next_known = 0;
    read->det_switch = start_word + TWIN_DET_READY_B2B;
    read->det_next_known = 0;
    read->blank_from = start_word;
    read->blank_to = start_word + TWIN_DET_READY_B2B;
}
