#include <string.h>

#include "../../sw/tcr_regs.h"
#include "tcr_code.h"
#include "tcr_crc.h"
#include "tcr_rs.h"
#include "tcr_twin_units.h"

#define BLOCKS 215
#define BLOCK_WORDS 40
#define BLOCK_BITS 205
#define NIBBLES 8600
#define SYMBOLS 3440
#define SYMBOL_BITS 10
#define BLOCK_SYMBOLS 16
#define USER_BITS 32768
#define PAD_BITS 32

typedef struct {
    unsigned char nibble[NIBBLES];
    unsigned char reliability[NIBBLES]; /* lowest of the codeword's five NRZI bits */
    unsigned char invalid[NIBBLES];
    unsigned char edc_failed[BLOCKS];
} codewords_t;

/* MODULATION DECODER */
static void decode_codewords(const unsigned char *field, const unsigned char *reliability,
                             int mark_level, int mark_reliability, codewords_t *out)
{
    int previous = mark_level;
    int previous_reliability = mark_reliability;
    int position = 0;
    int count = 0;

    for (int block = 0; block < BLOCKS; block++) {
        int syndrome = 0;
        int levels = 0;
        for (int w = 0; w <= BLOCK_WORDS; w++) {
            int word = 0;
            int lowest = 15;
            for (int b = 0; b < 5; b++) {
                int level = field[position];
                word = (word << 1) | (level ^ previous);
                if (w < BLOCK_WORDS)
                    syndrome = tcr_code_edc_step(syndrome, level);
                else
                    levels = (levels << 1) | level;
                if (reliability[position] < lowest)
                    lowest = reliability[position];
                if (previous_reliability < lowest)
                    lowest = previous_reliability;
                previous = level;
                previous_reliability = reliability[position];
                position++;
            }
            if (w < BLOCK_WORDS) {
                int value;
                out->invalid[count] = (unsigned char)!tcr_code_decode(word, &value);
                out->nibble[count] = (unsigned char)value;
                out->reliability[count] = (unsigned char)lowest;
                count++;
            }
        }
        out->edc_failed[block] = (unsigned char)(tcr_code_edc_final(syndrome, levels) != 0);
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

/* ERASURE MARKER */
typedef struct {
    int count;
    int index[TWIN_ERASE_MAX];
    int score[TWIN_ERASE_MAX];
} erasure_list_t;

static void offer(erasure_list_t *list, int cap, int index, int score)
{
    if (list->count < cap) {
        list->index[list->count] = index;
        list->score[list->count] = score;
        list->count++;
        return;
    }

    /* Entries hold ascending indices in offer order, so the last entry of
       the highest score is the latest offered one. */
    int worst = -1;
    for (int e = 0; e < list->count; e++)
        if (worst < 0 || list->score[e] >= list->score[worst])
            worst = e;
    if (worst < 0 || score >= list->score[worst])
        return;
    for (int e = worst; e + 1 < list->count; e++) {
        list->index[e] = list->index[e + 1];
        list->score[e] = list->score[e + 1];
    }
    list->index[list->count - 1] = index;
    list->score[list->count - 1] = score;
}

static void mark_erasures(const codewords_t *words, uint32_t erase_cfg, erasure_list_t *list,
                          twin_result_t *result)
{
    int thr_edc = (int)((erase_cfg >> TCR_ERASE_THR_EDC_SHIFT) & 15u);
    int thr_low = (int)((erase_cfg >> TCR_ERASE_THR_LOW_SHIFT) & 15u);
    int cap = (int)((erase_cfg >> TCR_ERASE_CAP_SHIFT) & 63u);

    if (cap > TWIN_ERASE_MAX)
        cap = TWIN_ERASE_MAX;
    for (int i = 0; i < TWIN_INTERLEAVES; i++)
        list[i].count = 0;

    for (int p = 0; p < SYMBOLS; p++) {
        int score = 15;
        int invalid = 0;
        for (int v = SYMBOL_BITS * p / 4; v <= (SYMBOL_BITS * p + SYMBOL_BITS - 1) / 4; v++) {
            if (words->reliability[v] < score)
                score = words->reliability[v];
            invalid |= words->invalid[v];
        }
        /* a wrong last bit of a failed block corrupts the next block's first nibble */
        int block = p / BLOCK_SYMBOLS;
        int first_after_failure = p % BLOCK_SYMBOLS == 0 && block > 0 && words->edc_failed[block - 1];
        int candidate = invalid || score <= thr_low ||
                        ((words->edc_failed[block] || first_after_failure) && score <= thr_edc);
        result->score[p] = (unsigned char)score;
        result->candidate[p] = (unsigned char)candidate;
        if (candidate)
            offer(&list[p % TWIN_INTERLEAVES], cap, p / TWIN_INTERLEAVES, score);
    }
}

/* RS DECODER AND CRC */
void twin_decode_field(const unsigned char *field, const unsigned char *reliability, int mark_level,
                       int mark_reliability, uint32_t erase_cfg, twin_result_t *result)
{
    static codewords_t words;
    static int symbol[SYMBOLS];
    erasure_list_t list[TWIN_INTERLEAVES];
    unsigned int pad = 0;

    memset(result, 0, sizeof *result);
    result->erase_cfg = erase_cfg;
    decode_codewords(field, reliability, mark_level, mark_reliability, &words);
    for (int b = 0; b < BLOCKS; b++) {
        result->edc_failed[b] = words.edc_failed[b];
        result->edc_failures += words.edc_failed[b];
    }
    for (int p = 0; p < SYMBOLS; p++) {
        symbol[p] = symbol_at(words.nibble, p);
        result->received[p] = (short)symbol[p];
    }
    mark_erasures(&words, erase_cfg, list, result);

    for (int i = 0; i < TWIN_INTERLEAVES; i++) {
        int word[TCR_RS_N];
        int received[TCR_RS_N];

        for (int j = 0; j < TCR_RS_N; j++)
            word[j] = received[j] = symbol[TWIN_INTERLEAVES * j + i];

        erasure_list_t *l = &list[i];
        result->list_count[i] = l->count;
        result->erasures += l->count;
        for (int e = 0; e < l->count; e++)
            result->list[i][e] = (short)l->index[e];

        int changed = tcr_rs_decode(word, l->index, l->count);
        if (changed < 0) {
            result->interleave_fail[i] = 1;
            result->fail = 1;
            continue;
        }
        result->corrected += changed;
        for (int e = 0; e < l->count; e++)
            result->corrected_on_list += word[l->index[e]] != received[l->index[e]];
        for (int j = 0; j < TCR_RS_N; j++)
            symbol[TWIN_INTERLEAVES * j + i] = word[j];
    }

    /* corrected user bytes and pad field, then the CRC over them */
    for (int n = 0; n < USER_BITS + PAD_BITS; n++) {
        int bit = (symbol[n / SYMBOL_BITS] >> (SYMBOL_BITS - 1 - n % SYMBOL_BITS)) & 1;
        if (n < USER_BITS)
            result->bytes[n / 8] |= (unsigned char)(bit << (7 - n % 8));
        else
            pad = (pad << 1) | (unsigned int)bit;
    }
    if (tcr_crc32(result->bytes, TWIN_USER_BYTES) != pad)
        result->fail = 1;
}
