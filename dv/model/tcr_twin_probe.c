#include <stdint.h>

#include "tcr_twin_units.h"

#define RING(k) ((int)((k) & (TWIN_BIT_RING - 1)))

long long tcr_twin_read_start(void);
long long tcr_twin_det_words(void);
int tcr_twin_det_nrz(long long word);
double tcr_twin_read_bit_sample(long long bit);

/* DETECTOR DECISIONS OF THE READ BEING FOLLOWED */
long long tcr_twin_read_start(void)
{
    return twin_current_read()->start_cycle;
}

long long tcr_twin_det_words(void)
{
    return twin_current_read()->det_word;
}

/* Decisions of a word as lane bits, -1 once the word has left the ring. */
int tcr_twin_det_nrz(long long word)
{
    const twin_read_t *read = twin_current_read();
    int nrz = 0;

    if (word < 0 || word >= read->det_word || 8 * (read->det_word - word) > TWIN_BIT_RING)
        return -1;
    for (int lane = 0; lane < 8; lane++)
        nrz |= (read->decision[RING(8 * word + lane)] & 1) << lane;
    return nrz;
}

/* Absolute ADC sample at which a read bit was interpolated, -1 outside the ring. */
double tcr_twin_read_bit_sample(long long bit)
{
    const twin_read_t *read = twin_current_read();

    if (bit < 0 || bit >= read->loop.next_bit || bit < read->loop.next_bit - TWIN_BIT_RING)
        return -1.0;
    return 8.0 * (double)(read->start_cycle + TWIN_ITR_START_DELAY) + (double)read->position[RING(bit)] / 16777216.0;
}
