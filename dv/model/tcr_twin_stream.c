#include <string.h>

#include "tcr_interp_table.h"
#include "tcr_twin_units.h"

/* A valid omega gives one word a cycle, now and then two. This bound only
   keeps a zone outside the specified range from stalling the simulation. */
#define MAX_WORDS_PER_CYCLE 4

#define RING(k) ((int)((k) & (TWIN_BIT_RING - 1)))

static int64_t shift_right(int64_t value, int bits)
{
    return value >= 0 ? value >> bits : -((-value - 1) >> bits) - 1;
}

static int sat8(int64_t value)
{
    return value < -128 ? -128 : value > 127 ? 127 : (int)value;
}

/* INTERPOLATOR */
int64_t twin_last_tap_cycle(const twin_read_t *read, int64_t bit)
{
    int64_t position = read->phase0 + bit * read->omega;
    int64_t last_tap = (position >> 24) + 4;
    return read->start_cycle + TWIN_ITR_START_DELAY + (last_tap >> 3);
}

static int sample(const twin_read_t *read, int64_t m)
{
    int64_t word = shift_right(m, 3);
    return read->adc[(word + 1) & (TWIN_ADC_RING - 1)][m & 7];
}

static void interpolate(twin_read_t *read, int64_t bit)
{
    int64_t position = read->phase0 + bit * read->omega;
    int64_t n = position >> 24;
    int phase = (int)((position >> 18) & 63);
    int64_t sum = 32;

    for (int t = 0; t < 8; t++)
        sum += tcr_interp_table[phase][t] * sample(read, n - 3 + t);
    read->y[RING(bit)] = sat8(shift_right(sum, 6));
    read->gate[RING(bit)] =
        read->fall_cycle < 0 || twin_last_tap_cycle(read, bit) < read->fall_cycle;
}

/* EQUALIZER */
static void equalize(twin_read_t *read, int64_t bit)
{
    const twin_fields_t *fields = &read->eq_now;
    int64_t sum = 0;

    for (int t = 0; t < 10 && t <= bit; t++)
        sum += fields->eq_tap[t] * read->y[RING(bit - t)];
    int z = sat8(shift_right(sum * fields->eq_gain + 32768, 16) + fields->eq_dc);

    read->z[RING(bit)] = z;
    read->tentative[RING(bit)] = z > fields->slice_thr ? 1 : z < -fields->slice_thr ? -1 : 0;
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
    twin_sync_word(read, word, ready);
    read->det_word++;
    if (read->sync.state == SYNC_WAIT_GATE_LOW)
        read->stopped = 1;
}

void twin_stream_advance(twin_read_t *read, int64_t cycle)
{
    if (!read->timing_valid || read->stopped || read->ended)
        return;

    for (int count = 0; count < MAX_WORDS_PER_CYCLE; count++) {
        int64_t word = read->next_word;
        if (twin_last_tap_cycle(read, 8 * word + 7) > cycle)
            break;
        if (word == read->eq_switch) {
            if (!read->eq_next_known)
                twin_on_internal_error("equalizer change-over before its snapshot");
            read->eq_now = read->eq_next;
            read->eq_switch = -1;
        }
        for (int lane = 0; lane < 8; lane++) {
            interpolate(read, 8 * word + lane);
            equalize(read, 8 * word + lane);
        }
        read->next_word++;
    }

    /* the detector looks two bits into the next word */
    while (!read->stopped && read->det_word + 2 <= read->next_word)
        detect_and_frame(read);
}

void twin_stream_finish(twin_read_t *read)
{
    read->ended = 1;
    if (read->timing_valid && !read->stopped && read->det_word < read->next_word)
        detect_and_frame(read);
}

void twin_stream_sector_start(twin_read_t *read, int64_t last_bit)
{
    int64_t start_word = last_bit / 8 + 1;

    read->eq_switch = start_word + TWIN_EQ_SWITCH_WORDS;
    read->eq_next_known = 0;
    read->det_switch = start_word + TWIN_DET_READY_B2B;
    read->det_next_known = 0;
    read->blank_from = start_word;
    read->blank_to = start_word + TWIN_DET_READY_B2B;
}
