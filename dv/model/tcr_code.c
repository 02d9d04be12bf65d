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

int tcr_code_parity_word(int level, int even_parity, int odd_parity)
{
    int best = -1;
    for (int v = 0; v < 16; v++) {
        int word = tcr_code_word[v];
        int nrz = level;
        int even = even_parity;
        int odd = odd_parity;
        /* bits 200 to 204 of the block: 200, 202 and 204 are even positions */
        for (int bit = 0; bit < 5; bit++) {
            nrz ^= (word >> (4 - bit)) & 1;
            if (bit & 1)
                odd ^= nrz;
            else
                even ^= nrz;
        }
        if (even == 0 && odd == 0 && (best < 0 || word < best))
            best = word;
    }
    return best;
}
