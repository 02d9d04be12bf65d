#include "tcr_code.h"
#include "tcr_crc.h"
#include "tcr_gf.h"
#include "tcr_twin_units.h"

#define BLOCKS 215
#define BLOCK_WORDS 40
#define NIBBLES 8600
#define SYMBOLS 3440
#define SYMBOL_BITS 10
#define INTERLEAVES 4
#define PARITY 40
#define PAD_NIBBLE 8192 /* first nibble of the CRC pad field */

/* MODULATION DECODER */
static void decode_nibbles(const unsigned char *field, int mark_level, unsigned char *nibble)
{
    int previous = mark_level;
    int position = 0;
    int count = 0;

    for (int block = 0; block < BLOCKS; block++) {
        for (int w = 0; w <= BLOCK_WORDS; w++) {
            int word = 0;
            for (int b = 0; b < 5; b++) {
                int level = field[position++];
                word = (word << 1) | (level ^ previous);
                previous = level;
            }
            /* the EDC parity word is dropped; its check feeds erasures only */
            if (w < BLOCK_WORDS) {
                int value;
                tcr_code_decode(word, &value);
                nibble[count++] = (unsigned char)value;
            }
        }
    }
}

static int symbol_at(const unsigned char *nibble, int p)
{
    int value = 0;
    for (int b = 0; b < SYMBOL_BITS; b++) {
        int q = SYMBOL_BITS * p + b;
        value = (value << 1) | ((nibble[q / 4] >> (3 - q % 4)) & 1);
    }
    return value;
}

/* SYNDROMES */
static int syndromes_zero(const unsigned char *nibble)
{
    int root[PARITY];
    int syndrome[INTERLEAVES][PARITY] = {{0}};

    for (int j = 0; j < PARITY; j++)
        root[j] = tcr_gf_pow(j + 1);

    /* disk order is descending powers within each interleave */
    for (int p = 0; p < SYMBOLS; p++) {
        int value = symbol_at(nibble, p);
        int *s = syndrome[p % INTERLEAVES];
        for (int j = 0; j < PARITY; j++)
            s[j] = tcr_gf_mul(s[j], root[j]) ^ value;
    }

    for (int i = 0; i < INTERLEAVES; i++)
        for (int j = 0; j < PARITY; j++)
            if (syndrome[i][j])
                return 0;
    return 1;
}

/* Returns 1 when the sector fails. */
int twin_decode_field(const unsigned char *field, int mark_level, unsigned char *bytes)
{
    unsigned char nibble[NIBBLES];
    unsigned int pad = 0;

    decode_nibbles(field, mark_level, nibble);
    for (int i = 0; i < TWIN_USER_BYTES; i++)
        bytes[i] = (unsigned char)((nibble[2 * i] << 4) | nibble[2 * i + 1]);
    for (int i = 0; i < 8; i++)
        pad = (pad << 4) | nibble[PAD_NIBBLE + i];

    int fail = !syndromes_zero(nibble);
    if (tcr_crc32(bytes, TWIN_USER_BYTES) != pad)
        fail = 1;
    return fail;
}
