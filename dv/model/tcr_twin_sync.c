#include "tcr_twin_units.h"

#define RING(k) ((int)((k) & (TWIN_BIT_RING - 1)))
#define MARK_MASK 0xFFFFFFu

static int tentative_at(const twin_read_t *read, int64_t bit)
{
    return bit < 0 ? 0 : read->tentative[RING(bit)];
}

/* QUALIFICATION */
static void acquire_bit(twin_read_t *read, int64_t bit, int ready)
{
    twin_sync_t *sync = &read->sync;
    int t = tentative_at(read, bit);

    if (ready && t != 0 && t == -tentative_at(read, bit - 2))
        sync->run++;
    else
        sync->run = 0;

    if (ready && sync->run >= sync->qual_len) {
        sync->qual_bit = bit;
        sync->state = SYNC_SEARCH;
        twin_stream_qualified(read, bit);
    } else if (bit - sync->acquire_first + 1 >= (int64_t)sync->acq_limit) {
        sync->state = SYNC_WAIT_GATE_LOW;
        twin_on_timeout(read);
    }
}

/* MARK SEARCH */
/* NRZ levels of the mark after a level of 0; the complement is the other polarity. */
uint32_t twin_sync_mark_levels(void)
{
    uint32_t levels = 0;
    int level = 0;
    for (int j = 23; j >= 0; j--) {
        level ^= (TWIN_SYNC_MARK >> j) & 1;
        levels = (levels << 1) | (uint32_t)level;
    }
    return levels;
}

/* The smaller of the NRZI distance and the NRZ distance to either polarity. */
int twin_sync_distance(uint32_t nrzi, uint32_t levels)
{
    uint32_t mark = twin_sync_mark_levels();
    int best = __builtin_popcount((nrzi ^ TWIN_SYNC_MARK) & MARK_MASK);
    int plain = __builtin_popcount((levels ^ mark) & MARK_MASK);
    int inverted = __builtin_popcount((levels ^ ~mark) & MARK_MASK);
    if (plain < best)
        best = plain;
    if (inverted < best)
        best = inverted;
    return best;
}

static int search_word(twin_read_t *read, int64_t first, int64_t word_last, int ready,
                       const uint32_t *window, const uint32_t *levels)
{
    twin_sync_t *sync = &read->sync;
    int64_t last = sync->qual_bit + sync->search_window;
    int64_t best = -1;
    int best_errors = TWIN_SYNC_MAX_ERR + 1;

    if (last > word_last)
        last = word_last;
    if (ready) {
        for (int64_t end = first; end <= last; end++) {
            int errors = twin_sync_distance(window[end & 7], levels[end & 7]);
            if (errors < best_errors) {
                best_errors = errors;
                best = end;
            }
        }
    }

    if (best >= 0) {
        sync->data_first = best + 1;
        sync->data_last = best + TWIN_FIELD_BITS;
        sync->mark_level = read->decision[RING(best)];
        sync->mark_reliability = read->reliability[RING(best)];
        sync->state = SYNC_DATA;
        twin_stream_mark(read, sync->data_first);
        twin_on_mark(read, sync->data_first);
        return (int)(best + 1 - (word_last - 7));
    }
    if (sync->qual_bit + sync->search_window <= word_last) {
        sync->state = SYNC_WAIT_GATE_LOW;
        twin_on_timeout(read);
    }
    return 8;
}

/* DATA FIELD */
static void data_bit(twin_read_t *read, int64_t bit)
{
    twin_sync_t *sync = &read->sync;

    if (!read->gate[RING(bit)]) {
        sync->state = SYNC_WAIT_GATE_LOW;
        twin_on_abort(read);
        return;
    }
    sync->field[bit - sync->data_first] = (unsigned char)read->decision[RING(bit)];
    sync->field_reliability[bit - sync->data_first] = read->reliability[RING(bit)];
    if (bit == sync->data_last) {
        sync->state = SYNC_ACQUIRE;
        sync->acquire_first = bit + 1;
        sync->run = 0;
        twin_on_sector_end(read, bit);
    }
}

void twin_sync_word(twin_read_t *read, int64_t word, int ready)
{
    twin_sync_t *sync = &read->sync;
    uint32_t window[8];
    uint32_t levels[8];
    int lane = 0;

    /* NRZI and NRZ windows ending at each bit of the word */
    for (int i = 0; i < 8; i++) {
        int64_t bit = 8 * word + i;
        int previous = bit > 0 ? read->decision[RING(bit - 1)] : 0;
        sync->nrzi = ((sync->nrzi << 1) | (uint32_t)(read->decision[RING(bit)] ^ previous)) & MARK_MASK;
        sync->levels = ((sync->levels << 1) | (uint32_t)read->decision[RING(bit)]) & MARK_MASK;
        window[i] = sync->nrzi;
        levels[i] = sync->levels;
    }

    while (lane < 8) {
        int64_t bit = 8 * word + lane;
        switch (sync->state) {
        case SYNC_ACQUIRE:
            acquire_bit(read, bit, ready);
            lane++;
            break;
        case SYNC_SEARCH:
            lane = search_word(read, bit, 8 * word + 7, ready, window, levels);
            break;
        case SYNC_DATA:
            data_bit(read, bit);
            /* The rest of the word that ends a field counts as not ready, so
               that no word frames two fields. */
            if (sync->state == SYNC_ACQUIRE)
                ready = 0;
            lane++;
            break;
        default:
            lane = 8;
            break;
        }
    }
}
