#include "tcr_retry_model.h"

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../sw/tcr_regs.h"
#include "tcr_chan_track.h"
#include "tcr_code.h"
#include "tcr_crc.h"
#include "tcr_float.h"
#include "tcr_gf.h"
#include "tcr_model.h"
#include "tcr_rs.h"
#include "tcr_twin_units.h"

/* SECTOR FORMAT */
#define SYMBOLS 3440
#define DATA_SYMBOLS 3280
#define INTERLEAVES 4
#define USER_BYTES 4096
#define USER_BITS 32768
#define PAD_BITS 32
#define SYMBOL_BITS 10
#define BLOCKS 215
#define BLOCK_WORDS 40
#define BLOCK_SYMBOLS 16
#define WORD_BITS 5
#define FIELD_BITS 44075
#define NIBBLES 8600
#define MARK_PATTERN 0x94882Au
#define MARK_BITS 24
#define PREAMBLE_BITS 512
#define LEAD_GAP_BITS 300
#define TAIL_GAP_BITS 200

/* RETRY DECODER */
#define RANK_LEN 40
#define CAP_MAX 40
#define TABLE_ENTRIES 8
#define K_CAND 63
#define MARGIN_MIN 2
#define WINDOW_MAX 3
#define SUSPECT_MAX 40
#define ORDER_MAX (SUSPECT_MAX + RANK_LEN)

/* READ CHAIN */
#define ZONE_CASE "dv/tests/cases/zone_d20.hex"
#define ZONE_CASE_ENV "TCR_RETRY_ZONE_CASE"
#define START_PHASE 0x4C0000 /* Q0.24, as in the BER program */

#define PACK(cand, score, value) (((cand) << 14) | ((score) << 10) | (value))
#define VALUE(packed) ((packed) & 0x3FF)
#define SCORE(packed) (((packed) >> 10) & 15)
#define CAND(packed) (((packed) >> 14) & 1)

enum { OPEN, ACCEPTED, PROVISIONAL };

typedef struct {
    unsigned char written[USER_BYTES];
    short symbol[SYMBOLS];
    int received[SYMBOLS];
    unsigned char out[USER_BYTES];
    int fail;
    int corrected;
    int k_total;
    int iterations;
    int trials;
    int recovered;
} sector_t;

static sector_t *sectors[TCR_RM_SECTORS];
static int trace_on;

/* RANDOM NUMBERS */
static uint64_t retry_mix(uint64_t z)
{
    z = (z ^ (z >> 33)) * 0xFF51AFD7ED558CCDull;
    z = (z ^ (z >> 33)) * 0xC4CEB9FE1A85EC53ull;
    return z ^ (z >> 33);
}

static uint64_t retry_next(uint64_t *state)
{
    *state += 0x9E3779B97F4A7C15ull;
    return retry_mix(*state);
}

/* HANDLES */
static sector_t *sector_of(int h)
{
    if (h < 0 || h >= TCR_RM_SECTORS)
        return NULL;
    return sectors[h];
}

static int sector_new(void)
{
    for (int h = 0; h < TCR_RM_SECTORS; h++) {
        if (!sectors[h]) {
            sectors[h] = (sector_t *)calloc(1, sizeof(sector_t));
            if (!sectors[h])
                abort();
            return h;
        }
    }
    return -1;
}

void tcr_rm_sector_free(int h)
{
    if (h >= 0 && h < TCR_RM_SECTORS) {
        free(sectors[h]);
        sectors[h] = NULL;
    }
}

/* WRITER */
static int stream_bit(const unsigned char *bytes, unsigned int crc, int n)
{
    if (n < USER_BITS)
        return (bytes[n / 8] >> (7 - n % 8)) & 1;
    return (int)((crc >> (31 - (n - USER_BITS))) & 1u);
}

static void write_data(sector_t *s, int seed)
{
    uint64_t state = retry_mix((uint64_t)(uint32_t)seed ^ 0x7265747279646174ull);
    int data[TCR_RS_K];
    int check[TCR_RS_PARITY];

    for (int i = 0; i < USER_BYTES; i += 8) {
        uint64_t value = retry_next(&state);
        for (int b = 0; b < 8; b++)
            s->written[i + b] = (unsigned char)(value >> (8 * b));
    }
    unsigned int crc = tcr_crc32(s->written, USER_BYTES);

    for (int p = 0; p < DATA_SYMBOLS; p++) {
        int value = 0;
        for (int b = 0; b < SYMBOL_BITS; b++)
            value = (value << 1) | stream_bit(s->written, crc, SYMBOL_BITS * p + b);
        s->symbol[p] = (short)value;
    }
    for (int u = 0; u < INTERLEAVES; u++) {
        for (int j = 0; j < TCR_RS_K; j++)
            data[j] = s->symbol[INTERLEAVES * j + u];
        tcr_rs_encode(data, check);
        for (int k = 0; k < TCR_RS_PARITY; k++)
            s->symbol[DATA_SYMBOLS + INTERLEAVES * k + u] = (short)check[k];
    }
}

static int nibble_of(const short *symbol, int v)
{
    int value = 0;
    for (int b = 0; b < 4; b++) {
        int q = 4 * v + b;
        value = (value << 1) | ((symbol[q / SYMBOL_BITS] >> (SYMBOL_BITS - 1 - q % SYMBOL_BITS)) & 1);
    }
    return value;
}

/* Gap, preamble, mark, data field and gap as NRZ levels. Returns the index of
   the first data field bit. */
static int write_levels(const sector_t *s, uint64_t *state, unsigned char *out, int *length)
{
    int n = 0;
    int level;

    for (int i = 0; i < LEAD_GAP_BITS; i++)
        out[n++] = (unsigned char)(retry_next(state) >> 63);
    for (int i = 0; i < PREAMBLE_BITS; i++)
        out[n++] = (i & 3) < 2;

    level = out[n - 1];
    for (int i = 0; i < MARK_BITS; i++) {
        level ^= (MARK_PATTERN >> (MARK_BITS - 1 - i)) & 1;
        out[n++] = (unsigned char)level;
    }

    int field = n;
    for (int block = 0; block < BLOCKS; block++) {
        int syndrome = 0;
        for (int w = 0; w <= BLOCK_WORDS; w++) {
            int word = w < BLOCK_WORDS ? tcr_code_word[nibble_of(s->symbol, block * BLOCK_WORDS + w)]
                                       : tcr_code_parity_word(level, syndrome);
            for (int b = 0; b < WORD_BITS; b++) {
                level ^= (word >> (WORD_BITS - 1 - b)) & 1;
                if (w < BLOCK_WORDS)
                    syndrome = tcr_code_edc_step(syndrome, level);
                out[n++] = (unsigned char)level;
            }
        }
    }

    for (int i = 0; i < TAIL_GAP_BITS; i++)
        out[n++] = (unsigned char)(retry_next(state) >> 63);
    *length = n;
    return field;
}

/* MODULATION DECODER */
static void decode_field(const unsigned char *level, const unsigned char *reliability, int mark_level,
                         int mark_reliability, int erase_cfg, int *received)
{
    static unsigned char nibble[NIBBLES];
    static unsigned char word_score[NIBBLES];
    static unsigned char invalid[NIBBLES];
    unsigned char edc_failed[BLOCKS];
    int thr_edc = (erase_cfg >> TCR_ERASE_THR_EDC_SHIFT) & 15;
    int thr_low = (erase_cfg >> TCR_ERASE_THR_LOW_SHIFT) & 15;
    int previous = mark_level;
    int previous_reliability = mark_reliability;
    int position = 0;
    int count = 0;

    for (int block = 0; block < BLOCKS; block++) {
        int syndrome = 0;
        int parity_levels = 0;
        for (int w = 0; w <= BLOCK_WORDS; w++) {
            int word = 0;
            int lowest = 15;
            for (int b = 0; b < WORD_BITS; b++) {
                int bit_level = level[position];
                int bit_reliability = reliability[position];
                word = (word << 1) | (bit_level ^ previous);
                if (bit_reliability < lowest)
                    lowest = bit_reliability;
                if (previous_reliability < lowest)
                    lowest = previous_reliability;
                if (w < BLOCK_WORDS)
                    syndrome = tcr_code_edc_step(syndrome, bit_level);
                else
                    parity_levels = (parity_levels << 1) | bit_level;
                previous = bit_level;
                previous_reliability = bit_reliability;
                position++;
            }
            if (w < BLOCK_WORDS) {
                int value;
                invalid[count] = (unsigned char)!tcr_code_decode(word, &value);
                nibble[count] = (unsigned char)value;
                word_score[count] = (unsigned char)lowest;
                count++;
            }
        }
        edc_failed[block] = (unsigned char)(tcr_code_edc_final(syndrome, parity_levels) != 0);
    }

    for (int p = 0; p < SYMBOLS; p++) {
        int value = 0;
        int score = 15;
        int bad = 0;
        for (int b = 0; b < SYMBOL_BITS; b++) {
            int q = SYMBOL_BITS * p + b;
            value = (value << 1) | ((nibble[q / 4] >> (3 - q % 4)) & 1);
        }
        for (int v = SYMBOL_BITS * p / 4; v <= (SYMBOL_BITS * p + SYMBOL_BITS - 1) / 4; v++) {
            if (word_score[v] < score)
                score = word_score[v];
            bad |= invalid[v];
        }
        int block = p / BLOCK_SYMBOLS;
        int failed = edc_failed[block] || (p % BLOCK_SYMBOLS == 0 && block > 0 && edc_failed[block - 1]);
        int cand = bad || score <= thr_low || (failed && score <= thr_edc);
        received[p] = PACK(cand, score, value);
    }
}

/* READ CHAIN */
static int chain_ready;
static twin_fields_t chain_fields;
static tcr_float_zone_t chain_zone;

static void chain_open(void)
{
    uint32_t part[TWIN_ZONE_PARTS];
    twin_zone_t packed;
    const char *path = getenv(ZONE_CASE_ENV);

    if (!path)
        path = ZONE_CASE;
    if (!tcr_float_load(path, part, &chain_zone)) {
        fprintf(stderr, "tcr_retry_model: cannot read zone case %s\n", path);
        exit(2);
    }
    memcpy(packed.part, part, sizeof packed.part);
    twin_fields_decode(&packed, &chain_fields);
    chain_fields.start_phase = START_PHASE;
    chain_ready = 1;
}

/* The channel model keeps one track, so a read replaces whatever track was
   written before it. */
static void read_sector(sector_t *s, int seed, double snr_db)
{
    static unsigned char levels[LEAD_GAP_BITS + PREAMBLE_BITS + MARK_BITS + FIELD_BITS + TAIL_GAP_BITS];
    static unsigned char decision[sizeof levels + 64];
    static unsigned char reliability[sizeof levels + 64];
    uint64_t state = retry_mix((uint64_t)(uint32_t)seed ^ 0x7265747279676170ull);
    int length;

    if (!chain_ready)
        chain_open();
    int field = write_levels(s, &state, levels, &length);

    tcr_chan_reset(seed);
    tcr_chan_set_rate((double)chain_fields.omega / 16777216.0, 0.0);
    tcr_chan_set_channel(snr_db, chain_zone.density, 1.0, 0.0);
    tcr_chan_add_levels(levels, length);
    tcr_chan_render((double)chain_fields.start_phase / 16777216.0);

    twin_run_log_t log = {.bits = length + chain_zone.delay + 8, .decision = decision, .reliability = reliability};
    twin_run_detector(&chain_fields, tcr_chan_adc_sample, &log);

    int first = field + chain_zone.delay;
    decode_field(decision + first, reliability + first, decision[first - 1], reliability[first - 1],
                 TCR_ERASE_CFG_RESET, s->received);
}

/* SECTORS */
int tcr_rm_sector_clean(int seed)
{
    int h = sector_new();
    if (h < 0)
        return -1;
    sector_t *s = sectors[h];
    write_data(s, seed);
    for (int p = 0; p < SYMBOLS; p++)
        s->received[p] = PACK(0, 15, s->symbol[p]);
    return h;
}

int tcr_rm_sector_read(int seed, double snr_db)
{
    int h = sector_new();
    if (h < 0)
        return -1;
    sector_t *s = sectors[h];
    write_data(s, seed);
    read_sector(s, seed, snr_db);
    return h;
}

int tcr_rm_get_sym(int h, int p)
{
    const sector_t *s = sector_of(h);
    if (!s || p < 0 || p >= SYMBOLS)
        return 0;
    return s->received[p];
}

void tcr_rm_set_sym(int h, int p, int packed)
{
    sector_t *s = sector_of(h);
    if (s && p >= 0 && p < SYMBOLS)
        s->received[p] = packed & 0x7FFF;
}

int tcr_rm_written_byte(int h, int i)
{
    const sector_t *s = sector_of(h);
    if (!s || i < 0 || i >= USER_BYTES)
        return 0;
    return s->written[i];
}

int tcr_rm_written_sym(int h, int p)
{
    const sector_t *s = sector_of(h);
    if (!s || p < 0 || p >= SYMBOLS)
        return 0;
    return s->symbol[p];
}

/* USER DATA AND CRC */
static int crc_matches(const int *symbol, unsigned char *bytes)
{
    unsigned int pad = 0;

    memset(bytes, 0, USER_BYTES);
    for (int n = 0; n < USER_BITS + PAD_BITS; n++) {
        int bit = (symbol[n / SYMBOL_BITS] >> (SYMBOL_BITS - 1 - n % SYMBOL_BITS)) & 1;
        if (n < USER_BITS)
            bytes[n / 8] |= (unsigned char)(bit << (7 - n % 8));
        else
            pad = (pad << 1) | (unsigned int)bit;
    }
    return tcr_crc32(bytes, USER_BYTES) == pad;
}

/* CHANNEL DECODE */
typedef struct {
    int count;
    int index[CAP_MAX];
    int score[CAP_MAX];
} channel_list_t;

static void channel_offer(channel_list_t *list, int cap, int index, int score)
{
    if (list->count < cap) {
        list->index[list->count] = index;
        list->score[list->count] = score;
        list->count++;
        return;
    }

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

int tcr_rm_channel_fail(int h, int cap)
{
    const sector_t *s = sector_of(h);
    channel_list_t list[INTERLEAVES];
    int symbol[SYMBOLS];
    unsigned char bytes[USER_BYTES];
    int fail = 0;

    if (!s)
        return 1;
    if (cap > CAP_MAX)
        cap = CAP_MAX;
    if (cap < 0)
        cap = 0;

    memset(list, 0, sizeof list);
    for (int p = 0; p < SYMBOLS; p++) {
        symbol[p] = VALUE(s->received[p]);
        if (CAND(s->received[p]))
            channel_offer(&list[p % INTERLEAVES], cap, p / INTERLEAVES, SCORE(s->received[p]));
    }

    for (int u = 0; u < INTERLEAVES; u++) {
        int word[TCR_RS_N];
        for (int j = 0; j < TCR_RS_N; j++)
            word[j] = symbol[INTERLEAVES * j + u];
        if (tcr_rs_decode(word, list[u].index, list[u].count) < 0) {
            fail = 1;
            continue;
        }
        for (int j = 0; j < TCR_RS_N; j++)
            symbol[INTERLEAVES * j + u] = word[j];
    }
    return fail || !crc_matches(symbol, bytes);
}

/* TRIAL DECODE */
#define POLY_SIZE (2 * TCR_RS_PARITY + 2)

typedef struct {
    int success;
    int degree;
    int roots;
    int error[TCR_RS_N]; /* by index j */
} trial_t;

static int gf_exp[2 * TCR_GF_ORDER];
static int gf_log[TCR_GF_SIZE];
static int gf_ready;

static void gf_tables(void)
{
    for (int i = 0; i < TCR_GF_ORDER; i++) {
        gf_exp[i] = gf_exp[i + TCR_GF_ORDER] = tcr_gf_pow(i);
        gf_log[gf_exp[i]] = i;
    }
    gf_ready = 1;
}

static int mul(int a, int b)
{
    if (a == 0 || b == 0)
        return 0;
    return gf_exp[gf_log[a] + gf_log[b]];
}

static int eval(const int *poly, int degree, int x)
{
    int sum = 0;
    for (int i = degree; i >= 0; i--)
        sum = mul(sum, x) ^ poly[i];
    return sum;
}

static void trial_decode(const int *syndrome, const int *erasure, int k, trial_t *t)
{
    int lambda[POLY_SIZE] = {1};
    int previous[POLY_SIZE];
    int omega[TCR_RS_PARITY] = {0};
    int length = k;
    int duplicate = 0;
    int zero_derivative = 0;

    if (!gf_ready)
        gf_tables();
    memset(t->error, 0, sizeof t->error);

    /* step 1, erasure locator */
    for (int a = 0; a < k; a++) {
        for (int b = 0; b < a; b++)
            duplicate |= erasure[a] == erasure[b];
        int locator = gf_exp[TCR_RS_N - 1 - erasure[a]];
        for (int i = a + 1; i > 0; i--)
            lambda[i] ^= mul(lambda[i - 1], locator);
    }
    memcpy(previous, lambda, sizeof previous);

    /* step 2, Berlekamp-Massey for steps k + 1 to 40 */
    for (int r = k + 1; r <= TCR_RS_PARITY; r++) {
        int discrepancy = 0;
        for (int i = 0; i < r; i++)
            discrepancy ^= mul(lambda[i], syndrome[r - 1 - i]);

        int shifted[POLY_SIZE];
        shifted[0] = 0;
        memcpy(shifted + 1, previous, (POLY_SIZE - 1) * sizeof *shifted);
        if (discrepancy == 0) {
            memcpy(previous, shifted, sizeof previous);
            continue;
        }

        int next[POLY_SIZE];
        for (int i = 0; i < POLY_SIZE; i++)
            next[i] = lambda[i] ^ mul(discrepancy, shifted[i]);
        if (2 * length <= r - 1 + k) {
            int inverse = gf_exp[TCR_GF_ORDER - gf_log[discrepancy]];
            for (int i = 0; i < POLY_SIZE; i++)
                previous[i] = mul(inverse, lambda[i]);
            length = r - length + k;
        } else {
            memcpy(previous, shifted, sizeof previous);
        }
        memcpy(lambda, next, sizeof lambda);
    }

    int degree = POLY_SIZE - 1;
    while (degree > 0 && lambda[degree] == 0)
        degree--;

    /* step 3, evaluator */
    for (int i = 0; i < TCR_RS_PARITY; i++)
        for (int m = 0; m <= i && m <= degree; m++)
            omega[i] ^= mul(syndrome[i - m], lambda[m]);

    /* step 4, roots and error values */
    t->roots = 0;
    for (int n = 0; n < TCR_RS_N; n++) {
        int x = gf_exp[(TCR_GF_ORDER - n) % TCR_GF_ORDER];
        if (eval(lambda, degree, x) != 0)
            continue;
        t->roots++;

        int derivative = 0;
        int square = mul(x, x);
        for (int i = degree - (degree % 2 == 0); i >= 1; i -= 2)
            derivative = mul(derivative, square) ^ lambda[i];
        if (derivative == 0) {
            zero_derivative = 1;
            continue;
        }
        int value = eval(omega, TCR_RS_PARITY - 1, x);
        t->error[TCR_RS_N - 1 - n] = mul(value, gf_exp[TCR_GF_ORDER - gf_log[derivative]]);
    }

    /* step 5 */
    t->degree = degree;
    t->success = t->roots == degree && 2 * degree - k <= TCR_RS_PARITY && !zero_derivative && !duplicate;
    if (!t->success)
        memset(t->error, 0, sizeof t->error);
}

/* RETRY DECODE */
typedef struct {
    int syndrome[TCR_RS_PARITY];
    int rank[RANK_LEN];
    int limit; /* c_u */
    int state;
    int k;
    int table; /* accepted by a table trial */
    int error[TCR_RS_N];
} interleave_t;

typedef struct {
    int count;
    int margin;
    int window;
    int k[TABLE_ENTRIES];
    int suspect[TABLE_ENTRIES];
} config_t;

static void rank_interleave(const sector_t *s, int u, int cap, interleave_t *in)
{
    int word[TCR_RS_N];
    int key[TCR_RS_N];
    int candidates = 0;
    int taken = 0;

    for (int j = 0; j < TCR_RS_N; j++) {
        int packed = s->received[INTERLEAVES * j + u];
        word[j] = VALUE(packed);
        key[j] = (!CAND(packed) << 4) | SCORE(packed);
        candidates += CAND(packed);
    }
    for (int value = 0; value < 32 && taken < RANK_LEN; value++)
        for (int j = 0; j < TCR_RS_N && taken < RANK_LEN; j++)
            if (key[j] == value)
                in->rank[taken++] = j;

    tcr_rs_syndromes(word, in->syndrome);

    if (candidates > CAP_MAX)
        candidates = CAP_MAX;
    in->limit = candidates < cap ? candidates : cap;
}

/* Suspect list followed by the rest of the rank list, at least 40 entries */
static int suspect_order(const interleave_t *in, int u, int window, int *order)
{
    unsigned char flag[TCR_RS_N];
    int count = 0;

    memset(flag, 0, sizeof flag);
    for (int other = 0; other < INTERLEAVES; other++) {
        if (other == u || in[other].state == OPEN)
            continue;
        for (int j = 0; j < TCR_RS_N; j++) {
            if (in[other].error[j] == 0)
                continue;
            int p = INTERLEAVES * j + other;
            for (int q = p - window; q <= p + window; q++)
                if (q >= 0 && q < SYMBOLS && q % INTERLEAVES == u)
                    flag[q / INTERLEAVES] = 1;
        }
    }
    for (int j = 0; j < TCR_RS_N && count < SUSPECT_MAX; j++)
        if (flag[j])
            order[count++] = j;

    int listed = count;
    for (int e = 0; e < RANK_LEN; e++) {
        int seen = 0;
        for (int i = 0; i < listed; i++)
            seen |= order[i] == in[u].rank[e];
        if (!seen)
            order[count++] = in[u].rank[e];
    }
    return count;
}

typedef struct {
    sector_t *sector;
    interleave_t in[INTERLEAVES];
    config_t cfg;
    int pass;
    int iteration;
} decode_t;

/* kind is -1 for trial 0, else the table entry. Returns 1 if accepted. */
static int run_trial(decode_t *d, int u, int kind, int suspects)
{
    interleave_t *in = &d->in[u];
    int order[ORDER_MAX];
    int k;
    static trial_t t;

    if (kind < 0)
        k = in->limit;
    else
        k = d->cfg.k[kind] == K_CAND ? in->limit : d->cfg.k[kind];
    if (kind >= 0 && k > TCR_RS_PARITY - d->cfg.margin)
        return 0;

    if (suspects)
        suspect_order(d->in, u, d->cfg.window, order);
    else
        memcpy(order, in->rank, sizeof in->rank);
    trial_decode(in->syndrome, order, k, &t);
    d->sector->trials++;

    int within = 2 * t.degree - k <= TCR_RS_PARITY - d->cfg.margin;
    int accepted = t.success && (kind < 0 || within);
    if (accepted) {
        in->state = kind < 0 && !within ? PROVISIONAL : ACCEPTED;
        in->k = k;
        in->table = kind >= 0;
        memcpy(in->error, t.error, sizeof in->error);
    }

    if (trace_on) {
        const char *verdict = !t.success  ? "failed"
                              : !accepted ? "over margin"
                              : in->state == PROVISIONAL ? "provisional"
                                                         : "accepted";
        if (kind < 0)
            printf("retry pass %d iteration %d interleave %d trial 0 k %d degree %d roots %d %s\n", d->pass + 1,
                   d->iteration + 1, u, k, t.degree, t.roots, verdict);
        else
            printf("retry pass %d iteration %d interleave %d entry %d %s k %d degree %d roots %d %s\n", d->pass + 1,
                   d->iteration + 1, u, kind, suspects ? "suspect" : "plain", k, t.degree, t.roots, verdict);
        fflush(stdout);
    }
    return accepted;
}

static void run_pass(decode_t *d)
{
    for (d->iteration = 0;; d->iteration++) {
        int accepted = 0;
        for (int u = 0; u < INTERLEAVES; u++) {
            if (d->in[u].state != OPEN)
                continue;
            int done = d->pass == 0 && d->iteration == 0 && run_trial(d, u, -1, 0);
            for (int e = 0; e < d->cfg.count && !done; e++) {
                if (d->iteration > 0 && !d->cfg.suspect[e])
                    continue;
                done = run_trial(d, u, e, d->cfg.suspect[e]);
            }
            accepted += done;
        }
        d->sector->iterations++;

        int open = 0;
        for (int u = 0; u < INTERLEAVES; u++)
            open += d->in[u].state == OPEN;
        if (!open || !accepted)
            return;
    }
}

static int all_closed(const decode_t *d)
{
    for (int u = 0; u < INTERLEAVES; u++)
        if (d->in[u].state == OPEN)
            return 0;
    return 1;
}

static int corrected_crc(const decode_t *d, unsigned char *bytes)
{
    int symbol[SYMBOLS];

    for (int p = 0; p < SYMBOLS; p++) {
        const interleave_t *in = &d->in[p % INTERLEAVES];
        symbol[p] = VALUE(d->sector->received[p]);
        if (in->state != OPEN)
            symbol[p] ^= in->error[p / INTERLEAVES];
    }
    return crc_matches(symbol, bytes);
}

void tcr_rm_decode(int h, int cap, int margin, int window, int count, long long table_k, int table_suspect)
{
    static decode_t d;
    sector_t *s = sector_of(h);

    if (!s)
        return;
    memset(&d, 0, sizeof d);
    d.sector = s;
    s->fail = s->corrected = s->k_total = s->iterations = s->trials = s->recovered = 0;

    if (cap > CAP_MAX)
        cap = CAP_MAX;
    if (cap < 0)
        cap = 0;
    d.cfg.margin = margin & 15;
    if (d.cfg.margin < MARGIN_MIN)
        d.cfg.margin = MARGIN_MIN;
    d.cfg.window = window & WINDOW_MAX;
    d.cfg.count = count & 15;
    if (d.cfg.count > TABLE_ENTRIES)
        d.cfg.count = TABLE_ENTRIES;
    for (int e = 0; e < TABLE_ENTRIES; e++) {
        d.cfg.k[e] = (int)((unsigned long long)table_k >> (6 * e)) & 63;
        d.cfg.suspect[e] = (table_suspect >> e) & 1;
    }
    for (int u = 0; u < INTERLEAVES; u++)
        rank_interleave(s, u, cap, &d.in[u]);

    /* first pass, CRC and the reopen */
    run_pass(&d);
    if (!all_closed(&d)) {
        s->fail = 1;
    } else if (!corrected_crc(&d, s->out)) {
        int reopened = 0;
        for (int u = 0; u < INTERLEAVES; u++) {
            if (d.in[u].state == PROVISIONAL) {
                d.in[u].state = OPEN;
                memset(d.in[u].error, 0, sizeof d.in[u].error);
                reopened++;
            }
        }
        if (!reopened) {
            s->fail = 1;
        } else {
            d.pass = 1;
            run_pass(&d);
            s->fail = !all_closed(&d) || !corrected_crc(&d, s->out);
        }
    }

    /* delivered data and status */
    corrected_crc(&d, s->out);
    for (int u = 0; u < INTERLEAVES; u++) {
        const interleave_t *in = &d.in[u];
        if (in->state == OPEN)
            continue;
        for (int j = 0; j < TCR_RS_N; j++)
            s->corrected += in->error[j] != 0;
        s->k_total += in->k;
        s->recovered |= in->table;
    }
    s->recovered &= !s->fail;
}

int tcr_rm_out_byte(int h, int i)
{
    const sector_t *s = sector_of(h);
    if (!s || i < 0 || i >= USER_BYTES)
        return 0;
    return s->out[i];
}

int tcr_rm_fail(int h)
{
    const sector_t *s = sector_of(h);
    return s ? s->fail : 1;
}

int tcr_rm_corrected(int h)
{
    const sector_t *s = sector_of(h);
    return s ? s->corrected : 0;
}

int tcr_rm_k_total(int h)
{
    const sector_t *s = sector_of(h);
    return s ? s->k_total : 0;
}

int tcr_rm_iterations(int h)
{
    const sector_t *s = sector_of(h);
    return s ? s->iterations : 0;
}

int tcr_rm_trials(int h)
{
    const sector_t *s = sector_of(h);
    return s ? s->trials : 0;
}

int tcr_rm_recovered(int h)
{
    const sector_t *s = sector_of(h);
    return s ? s->recovered : 0;
}

void tcr_rm_trace(int on)
{
    trace_on = on != 0;
}
