#include "tcr_code.h"

const int tcr_code_word[16] = {0x01, 0x02, 0x04, 0x05, 0x06, 0x08, 0x09, 0x0A,
                               0x0C, 0x0D, 0x10, 0x11, 0x12, 0x14, 0x15, 0x16};

int tcr_code_decode(int word, int *nibble)
{
    for (int v = 0; v < 16; v++) {
        if (tcr_code_word[v] == word) {
            *nibble = v;
            return 1;
        }
    }
    *nibble = 0;
    return 0;
}

#define EDC_POLY 0xB /* x^3 + x + 1 */

static const int edc_tail[5] = {6, 3, 1, 4, 6};

int tcr_code_edc_step(int syndrome, int level)
{
    syndrome = (syndrome << 1) | (level & 1);
    if (syndrome & 8)
        syndrome ^= EDC_POLY;
    return syndrome;
}

int tcr_code_edc_final(int syndrome, int levels)
{
    for (int bit = 0; bit < 5; bit++)
        syndrome = tcr_code_edc_step(syndrome, 0);
    for (int bit = 0; bit < 5; bit++)
        if ((levels >> (4 - bit)) & 1)
            syndrome ^= edc_tail[bit];
    return syndrome;
}

int tcr_code_parity_word(int level, int syndrome)
{
    int best = -1;
    for (int v = 0; v < 16; v++) {
        int word = tcr_code_word[v];
        int nrz = level;
        int levels = 0;
        for (int bit = 0; bit < 5; bit++) {
            nrz ^= (word >> (4 - bit)) & 1;
            levels = (levels << 1) | nrz;
        }
        if (tcr_code_edc_final(syndrome, levels) == 0 && (best < 0 || word < best))
            best = word;
    }
    return best;
}
