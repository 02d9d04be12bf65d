#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tcr_gf.h"
#include "tcr_rs.h"

#define LINE_LENGTH 16384

static int passed;
static int failed;

static void check(int ok, int line, const char *what)
{
    if (ok) {
        passed++;
        return;
    }
    failed++;
    fprintf(stderr, "FAIL: line %d: %s\n", line, what);
}

/* Reads count values in the given base; returns how many were read. */
static int parse(char **cursor, int *values, int count, int base)
{
    int n = 0;
    while (n < count) {
        char *end;
        long value = strtol(*cursor, &end, base);
        if (end == *cursor)
            break;
        values[n++] = (int)value;
        *cursor = end;
    }
    return n;
}

static int all_zero(const int *values, int count)
{
    for (int i = 0; i < count; i++)
        if (values[i])
            return 0;
    return 1;
}

/* DIRECTED DECODER CASES */
static unsigned long long random_state = 0x5253444543ull;

static int random_below(int limit)
{
    random_state = random_state * 6364136223846793005ull + 1442695040888963407ull;
    return (int)((random_state >> 33) % (unsigned long long)limit);
}

static int try_pattern(const int *codeword, int errors, int erasures, int duplicate)
{
    static int word[TCR_RS_N];
    static int used[TCR_RS_N];
    int list[TCR_RS_PARITY + 1];
    int count = 0;

    memcpy(word, codeword, sizeof word);
    memset(used, 0, sizeof used);
    for (int e = 0; e < errors + erasures; e++) {
        int j;
        do
            j = random_below(TCR_RS_N);
        while (used[j]);
        used[j] = 1;
        if (e < errors)
            word[j] ^= 1 + random_below(TCR_GF_ORDER);
        else {
            word[j] = random_below(TCR_GF_SIZE);
            list[count++] = j;
        }
    }
    if (duplicate && count > 0)
        list[count++] = list[0];

    int changed = 0;
    for (int j = 0; j < TCR_RS_N; j++)
        changed += word[j] != codeword[j];
    int result = tcr_rs_decode(word, list, count);
    if (duplicate)
        return result == -1;
    if (2 * errors + erasures > TCR_RS_PARITY)
        return 1;
    return result == changed && !memcmp(word, codeword, TCR_RS_N * sizeof *word);
}

static void directed(const int *codeword)
{
    /* (errors, erasures): the edge of reach, 40 erasures alone and none at all */
    static const int pattern[][2] = {{20, 0}, {0, 40}, {1, 38}, {10, 20}, {19, 2}, {0, 0}, {5, 29}};
    int cases = 0;

    for (unsigned p = 0; p < sizeof pattern / sizeof pattern[0]; p++) {
        for (int trial = 0; trial < 20; trial++, cases++)
            check(try_pattern(codeword, pattern[p][0], pattern[p][1], 0), 0,
                  "directed pattern within reach");
    }
    for (int trial = 0; trial < 10; trial++, cases++)
        check(try_pattern(codeword, 2, 5, 1), 0, "erasure list with an index twice fails");
    printf("tcr_rs_check: %d directed decodings\n", cases);
}

/* Reads a count and that many position and value pairs into word. */
static int apply_changes(char **cursor, int *word)
{
    int count;
    if (parse(cursor, &count, 1, 10) != 1 || count < 0 || count > TCR_RS_N)
        return 0;
    for (int i = 0; i < count; i++) {
        int position;
        int value;
        if (parse(cursor, &position, 1, 10) != 1 || parse(cursor, &value, 1, 16) != 1)
            return 0;
        if (position < 0 || position >= TCR_RS_N)
            return 0;
        word[position] = value;
    }
    return 1;
}

/* RECEIVED WORD CLASSES */
enum { WITHIN_REACH, BOTH_FAILED, SAME_MISCORRECTION, GALOIS_NOT_A_CODEWORD, CLASSES };

static const char *class_name[CLASSES] = {
    "within reach, both decoded to the written codeword",
    "beyond reach, both failed",
    "beyond reach, both decoded to the same other codeword",
    "beyond reach, galois success with a word that is no codeword, model failure",
};

int main(int argc, char **argv)
{
    const char *path = argc > 1 ? argv[1] : "dv/tests/cases/rs_vectors.txt";
    FILE *file = fopen(path, "r");
    if (!file) {
        perror(path);
        return 2;
    }

    static char line[LINE_LENGTH];
    static int codeword[TCR_RS_N];
    static int received[TCR_RS_N];
    static int decoded[TCR_RS_N];
    static int erased[TCR_RS_N];
    static int erasure_list[TCR_RS_N];
    static int ours[TCR_RS_N];
    int erasure_count = 0;
    int check_symbols[TCR_RS_PARITY];
    int syndrome[TCR_RS_PARITY];
    int expected[TCR_RS_PARITY + 1];
    int classes[CLASSES] = {0};
    int number = 0;
    int codewords = 0;
    int words = 0;

    while (fgets(line, sizeof line, file)) {
        number++;
        if (line[0] == '#' || line[0] == '\n')
            continue;
        if (!strchr(line, '\n')) {
            check(0, number, "line too long");
            break;
        }
        char *cursor = strchr(line, ' ');
        if (!cursor) {
            check(0, number, "malformed line");
            continue;
        }
        *cursor++ = '\0';

        if (!strcmp(line, "generator")) {
            const int *g = tcr_rs_generator();
            int ok = parse(&cursor, expected, TCR_RS_PARITY + 1, 16) == TCR_RS_PARITY + 1;
            for (int i = 0; ok && i <= TCR_RS_PARITY; i++)
                ok = g[i] == expected[i];
            check(ok, number, "generator polynomial");

        } else if (!strcmp(line, "codeword")) {
            check(parse(&cursor, codeword, TCR_RS_N, 16) == TCR_RS_N, number, "codeword length");
            tcr_rs_encode(codeword, check_symbols);
            check(!memcmp(check_symbols, codeword + TCR_RS_K, sizeof check_symbols), number,
                  "check symbols");
            tcr_rs_syndromes(codeword, syndrome);
            check(all_zero(syndrome, TCR_RS_PARITY), number, "syndromes of a codeword");
            codewords++;

        } else if (!strcmp(line, "received")) {
            memcpy(received, codeword, sizeof received);
            check(apply_changes(&cursor, received), number, "received symbols");
            memset(erased, 0, sizeof erased);
            erasure_count = 0;

        } else if (!strcmp(line, "erasures")) {
            int count = 0;
            int position;
            int ok = parse(&cursor, &count, 1, 10) == 1;
            for (int i = 0; ok && i < count; i++) {
                ok = parse(&cursor, &position, 1, 10) == 1 && position >= 0 && position < TCR_RS_N;
                if (ok) {
                    erased[position] = 1;
                    erasure_list[erasure_count++] = position;
                }
            }
            check(ok, number, "erasure positions");

        } else if (!strcmp(line, "syndromes")) {
            check(parse(&cursor, expected, TCR_RS_PARITY, 16) == TCR_RS_PARITY, number,
                  "syndrome count");
            tcr_rs_syndromes(received, syndrome);
            check(!memcmp(syndrome, expected, sizeof syndrome), number, "syndromes of a received word");

        } else if (!strcmp(line, "decoded")) {
            int corrected = 0;
            check(parse(&cursor, &corrected, 1, 10) == 1, number, "galois result");
            memcpy(decoded, received, sizeof decoded);
            check(apply_changes(&cursor, decoded), number, "decoded symbols");

            int errors = 0;
            int erasures = 0;
            int changed = 0;
            int changed_all = 0;
            for (int j = 0; j < TCR_RS_N; j++) {
                erasures += erased[j];
                errors += !erased[j] && received[j] != codeword[j];
                changed += !erased[j] && received[j] != decoded[j];
                changed_all += received[j] != decoded[j];
            }
            int within = 2 * errors + erasures <= TCR_RS_PARITY;

            /* galois's own result */
            int galois_codeword = 0;
            if (corrected < 0) {
                check(changed_all == 0, number, "galois failure keeps the received word");
            } else {
                tcr_rs_syndromes(decoded, syndrome);
                galois_codeword = all_zero(syndrome, TCR_RS_PARITY);
                if (galois_codeword)
                    check(changed == corrected, number, "galois error count");
            }
            if (within)
                check(corrected == errors && !memcmp(decoded, codeword, sizeof decoded), number,
                      "galois decoding within reach");

            /* The model's decoder against galois. A galois success whose word
               has nonzero syndromes is a failure that galois did not notice,
               so the model must fail there and keep the received word. */
            memcpy(ours, received, sizeof ours);
            int result = tcr_rs_decode(ours, erasure_list, erasure_count);
            if (corrected >= 0 && !galois_codeword) {
                check(!within, number, "galois word with nonzero syndromes within reach");
                check(result < 0, number, "model fails where galois returns no codeword");
                check(!memcmp(ours, received, sizeof ours), number, "model failure keeps the word");
                classes[GALOIS_NOT_A_CODEWORD]++;
            } else {
                check((result < 0) == (corrected < 0), number, "model failure flag equals galois");
                check(!memcmp(ours, decoded, sizeof ours), number, "model word equals galois");
                if (corrected >= 0)
                    check(result == changed_all, number, "model count of changed symbols");
                if (within)
                    classes[WITHIN_REACH]++;
                else if (corrected < 0)
                    classes[BOTH_FAILED]++;
                else
                    classes[SAME_MISCORRECTION]++;
            }
            words++;

        } else {
            check(0, number, "unknown record");
        }
    }
    fclose(file);

    check(codewords > 0 && words > 0, number, "vectors present");
    for (int c = 0; c < GALOIS_NOT_A_CODEWORD; c++)
        check(classes[c] > 0, number, "every built class of received word present");
    directed(codeword);
    printf("tcr_rs_check: %d codewords, %d received words\n", codewords, words);
    for (int c = 0; c < CLASSES; c++)
        printf("tcr_rs_check:   %3d %s\n", classes[c], class_name[c]);
    printf("tcr_rs_check: %d passed, %d failed\n", passed, failed);
    return failed != 0;
}
