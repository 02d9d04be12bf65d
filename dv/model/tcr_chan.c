#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "tcr_chan_track.h"
#include "tcr_code.h"
#include "tcr_crc.h"
#include "tcr_model.h"
#include "tcr_rs.h"

/* SECTOR FORMAT */
#define USER_BYTES 4096
#define DATA_SYMBOLS 3280
#define SECTOR_SYMBOLS 3440
#define INTERLEAVES 4
#define SYMBOL_BITS 10
#define BLOCKS 215
#define BLOCK_WORDS 40
#define WORD_BITS 5
#define FIELD_WORDS (BLOCKS * (BLOCK_WORDS + 1))
#define FIELD_BITS (FIELD_WORDS * WORD_BITS)
#define BLOCK_BITS ((BLOCK_WORDS + 1) * WORD_BITS)
#define LEVEL_FLIPS 8
#define MARK_BITS 24
#define MARK_PATTERN 0x94882Au

/* CHANNEL */
#define TAIL_BITS 64 /* transitions farther away than this are left out of a sample */
#define PEAK_LSB 16.0
#define ADC_MIN (-32)
#define ADC_MAX 31
#define NOISE_OFF_DB 100.0
#define PI 3.14159265358979323846

struct word_fault {
    int index;
    int word;
};

struct noise_burst {
    long long first_bit;
    long long end_bit;
    double sigma;
};

#define MAX_BURSTS 16

struct sector {
    long long first_bit;
    int preamble_bits;
    int start_level; /* level before the mark */
    int mark_flips;
    unsigned char user[USER_BYTES];
    unsigned int crc;
    int symbol[SECTOR_SYMBOLS];
    struct word_fault *faults;
    int fault_count;
    int fault_capacity;
    unsigned char edc_fail[BLOCKS];
    int level_flip[LEVEL_FLIPS]; /* field bits whose written level is inverted */
    int level_flip_count;
};

/* TRACK */
static unsigned char *track;
static long long track_length;
static long long track_capacity;
static struct sector *sectors;
static int sector_count;
static int sector_capacity;
static uint64_t gap_state;
static uint64_t noise_key;
static uint64_t burst_key;
static struct noise_burst bursts[MAX_BURSTS];
static int burst_count;

/* CHANNEL SETTINGS */
static double snr_db = NOISE_OFF_DB;
static double density = 2.0;
static double fe_gain = 1.0;
static double fe_dc = 0.0;
static double omega = 1.005;
static double ppm;

/* RENDERED TRACK */
static int rendered;
static double render_first;
static double render_step;
static double render_sigma;
static double render_dc;
static signed char *samples;
static long long sample_first;
static long long sample_count;

/* RANDOM NUMBERS */
static uint64_t mix64(uint64_t z)
{
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
}

static uint64_t next64(uint64_t *state)
{
    *state += 0x9E3779B97F4A7C15ull;
    return mix64(*state);
}

static double uniform_at(uint64_t key, uint64_t counter)
{
    return ((double)(mix64(key + counter) >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

/* The noise of a sample depends on its index alone, so samples can be drawn in
   any order and outside the rendered range. */
static double gauss_with(uint64_t key, long long m)
{
    double u1 = uniform_at(key, 2 * (uint64_t)m);
    double u2 = uniform_at(key, 2 * (uint64_t)m + 1);
    return sqrt(-2.0 * log(u1)) * cos(2.0 * PI * u2);
}

static double gauss_at(long long m)
{
    return gauss_with(noise_key, m);
}

/* TRACK STORAGE */
static void track_reserve(long long length)
{
    if (length <= track_capacity)
        return;
    long long capacity = track_capacity ? track_capacity : 1 << 16;
    while (capacity < length)
        capacity *= 2;
    track = (unsigned char *)realloc(track, (size_t)capacity);
    if (!track)
        abort();
    track_capacity = capacity;
}

static struct sector *sector_at(int id)
{
    if (id < 0 || id >= sector_count)
        return NULL;
    return &sectors[id];
}

/* ENCODER */
static void make_user_data(struct sector *s, int data_seed)
{
    uint64_t state = (uint64_t)(uint32_t)data_seed;
    for (int i = 0; i < USER_BYTES; i += 8) {
        uint64_t value = next64(&state);
        for (int b = 0; b < 8; b++)
            s->user[i + b] = (unsigned char)(value >> (8 * b));
    }
    s->crc = tcr_crc32(s->user, USER_BYTES);
}

static int data_bit(const struct sector *s, int n)
{
    if (n < USER_BYTES * 8)
        return (s->user[n / 8] >> (7 - n % 8)) & 1;
    return (int)((s->crc >> (31 - (n - USER_BYTES * 8))) & 1u);
}

static void make_symbols(struct sector *s)
{
    int data[TCR_RS_K];
    int check[TCR_RS_PARITY];

    for (int p = 0; p < DATA_SYMBOLS; p++) {
        int value = 0;
        for (int b = 0; b < SYMBOL_BITS; b++)
            value = (value << 1) | data_bit(s, SYMBOL_BITS * p + b);
        s->symbol[p] = value;
    }

    for (int i = 0; i < INTERLEAVES; i++) {
        for (int j = 0; j < TCR_RS_K; j++)
            data[j] = s->symbol[INTERLEAVES * j + i];
        tcr_rs_encode(data, check);
        for (int k = 0; k < TCR_RS_PARITY; k++)
            s->symbol[DATA_SYMBOLS + INTERLEAVES * k + i] = check[k];
    }
}

static int nibble_of(const struct sector *s, int v)
{
    int value = 0;
    for (int b = 0; b < 4; b++) {
        int q = 4 * v + b;
        value = (value << 1) | ((s->symbol[q / SYMBOL_BITS] >> (SYMBOL_BITS - 1 - q % SYMBOL_BITS)) & 1);
    }
    return value;
}

/* Mark bits flipped by corrupt_mark, counted from the first mark bit. The 8
   transitions of the mark come first, because removing a transition never
   makes three in a row, so a mark with up to 8 errors still obeys the MTR
   rule and an MTR detector reads it back as written. Their order gives a
   mark distance of exactly k for k = 1 to 5 flips. */
static const int mark_flip_order[MARK_BITS] = {3, 0, 8, 5, 12, 18, 20, 22, 1, 2, 4, 6,
                                               7, 9, 10, 11, 13, 14, 15, 16, 17, 19, 21, 23};

static unsigned int mark_error(int flips)
{
    unsigned int mask = 0;
    for (int i = 0; i < flips && i < MARK_BITS; i++)
        mask |= 1u << (MARK_BITS - 1 - mark_flip_order[i]);
    return mask;
}

/* Smallest codeword that leaves the block syndrome nonzero, for a block
   written to fail its EDC check. */
static int failing_parity_word(int level, int syndrome)
{
    for (int v = 0; v < 16; v++) {
        int word = tcr_code_word[v];
        int nrz = level;
        int levels = 0;
        for (int bit = 0; bit < WORD_BITS; bit++) {
            nrz ^= (word >> (WORD_BITS - 1 - bit)) & 1;
            levels = (levels << 1) | nrz;
        }
        if (tcr_code_edc_final(syndrome, levels) != 0)
            return word;
    }
    return tcr_code_word[0];
}

/* Parity words not replaced by a fault are chosen from the levels as written,
   so a replaced data word alone leaves every EDC check passing. */
static void write_sector(const struct sector *s)
{
    static int replaced[FIELD_WORDS];
    unsigned char *out = track + s->first_bit;
    long long n = 0;
    int level;

    for (int i = 0; i < s->preamble_bits; i++)
        out[n++] = (i & 3) < 2;

    level = s->start_level;
    unsigned int mark = MARK_PATTERN ^ mark_error(s->mark_flips);
    for (int i = 0; i < MARK_BITS; i++) {
        level ^= (mark >> (MARK_BITS - 1 - i)) & 1;
        out[n++] = (unsigned char)level;
    }

    for (int w = 0; w < FIELD_WORDS; w++)
        replaced[w] = -1;
    for (int f = 0; f < s->fault_count; f++)
        replaced[s->faults[f].index] = s->faults[f].word;

    for (int block = 0; block < BLOCKS; block++) {
        int syndrome = 0;
        int position = 0;
        for (int w = 0; w <= BLOCK_WORDS; w++) {
            int index = block * (BLOCK_WORDS + 1) + w;
            int word;
            if (replaced[index] >= 0)
                word = replaced[index];
            else if (w < BLOCK_WORDS)
                word = tcr_code_word[nibble_of(s, block * BLOCK_WORDS + w)];
            else if (s->edc_fail[block])
                word = failing_parity_word(level, syndrome);
            else
                word = tcr_code_parity_word(level, syndrome);
            for (int b = 0; b < WORD_BITS; b++) {
                level ^= (word >> (WORD_BITS - 1 - b)) & 1;
                if (position < BLOCK_WORDS * WORD_BITS)
                    syndrome = tcr_code_edc_step(syndrome, level);
                position++;
                out[n++] = (unsigned char)level;
            }
        }
    }

    /* after the parity words, so the flips are decision errors that no
       parity word has seen */
    out = track + s->first_bit + s->preamble_bits + MARK_BITS;
    for (int f = 0; f < s->level_flip_count; f++)
        out[s->level_flip[f]] ^= 1;
}

/* WRITER */
void tcr_chan_reset(int seed)
{
    for (int i = 0; i < sector_count; i++)
        free(sectors[i].faults);
    sector_count = 0;
    track_length = 0;
    gap_state = mix64((uint64_t)(uint32_t)seed ^ 0x6761702062697473ull);
    noise_key = mix64((uint64_t)(uint32_t)seed ^ 0x6E6F697365000000ull);
    burst_key = mix64((uint64_t)(uint32_t)seed ^ 0x6275727374000000ull);
    burst_count = 0;
    rendered = 0;
    render_sigma = 0.0;
    render_dc = 0.0;
    free(samples);
    samples = NULL;
    sample_count = 0;
}

long long tcr_chan_add_gap(int bits)
{
    long long first = track_length;
    if (bits < 0)
        bits = 0;
    track_reserve(track_length + bits);
    for (int i = 0; i < bits; i++)
        track[track_length++] = (unsigned char)(next64(&gap_state) >> 63);
    return first;
}

/* Random levels with no three transitions in a row, so that the detector
   reads them back as written. */
long long tcr_chan_add_mtr_gap(int bits)
{
    long long first = track_length;
    if (bits < 0)
        bits = 0;
    track_reserve(track_length + bits);
    for (int i = 0; i < bits; i++) {
        long long n = track_length;
        unsigned char level = (unsigned char)(next64(&gap_state) >> 63);
        if (n >= 3 && track[n - 1] != track[n - 2] && track[n - 2] != track[n - 3])
            level = track[n - 1];
        track[track_length++] = level;
    }
    return first;
}

long long tcr_chan_add_run(int bits)
{
    long long first = track_length;
    unsigned char level = track_length > 0 ? track[track_length - 1] : 0;
    if (bits < 0)
        bits = 0;
    track_reserve(track_length + bits);
    for (int i = 0; i < bits; i++)
        track[track_length++] = level;
    return first;
}

long long tcr_chan_add_levels(const unsigned char *levels, int count)
{
    long long first = track_length;
    track_reserve(track_length + count);
    for (int i = 0; i < count; i++)
        track[track_length++] = levels[i] & 1;
    return first;
}

int tcr_chan_add_sector(int preamble_bits, int data_seed)
{
    if (preamble_bits < 0)
        preamble_bits = 0;
    if (sector_count == sector_capacity) {
        sector_capacity = sector_capacity ? 2 * sector_capacity : 16;
        sectors = (struct sector *)realloc(sectors, (size_t)sector_capacity * sizeof *sectors);
        if (!sectors)
            abort();
    }

    struct sector *s = &sectors[sector_count];
    memset(s, 0, sizeof *s);
    s->first_bit = track_length;
    s->preamble_bits = preamble_bits;
    if (preamble_bits > 0)
        s->start_level = ((preamble_bits - 1) & 3) < 2;
    else
        s->start_level = track_length > 0 ? track[track_length - 1] : 0;
    make_user_data(s, data_seed);
    make_symbols(s);

    track_reserve(track_length + preamble_bits + MARK_BITS + FIELD_BITS);
    track_length += preamble_bits + MARK_BITS + FIELD_BITS;
    write_sector(s);
    return sector_count++;
}

/* FAULTS */
void tcr_chan_corrupt_symbol(int sector, int p, int xor_value)
{
    struct sector *s = sector_at(sector);
    if (!s || p < 0 || p >= SECTOR_SYMBOLS)
        return;
    s->symbol[p] ^= xor_value & ((1 << SYMBOL_BITS) - 1);
    write_sector(s);
}

void tcr_chan_corrupt_mark(int sector, int bits)
{
    struct sector *s = sector_at(sector);
    if (!s)
        return;
    s->mark_flips = bits < 0 ? 0 : bits;
    write_sector(s);
}

void tcr_chan_set_codeword(int sector, int index, int word)
{
    struct sector *s = sector_at(sector);
    if (!s || index < 0 || index >= FIELD_WORDS)
        return;

    int f = 0;
    while (f < s->fault_count && s->faults[f].index != index)
        f++;
    if (f == s->fault_count) {
        if (s->fault_count == s->fault_capacity) {
            s->fault_capacity = s->fault_capacity ? 2 * s->fault_capacity : 8;
            s->faults = (struct word_fault *)realloc(s->faults,
                                                 (size_t)s->fault_capacity * sizeof *s->faults);
            if (!s->faults)
                abort();
        }
        s->fault_count++;
    }
    s->faults[f].index = index;
    s->faults[f].word = word & ((1 << WORD_BITS) - 1);
    write_sector(s);
}

void tcr_chan_fail_edc(int sector, int block)
{
    struct sector *s = sector_at(sector);
    if (!s || block < 0 || block >= BLOCKS)
        return;
    s->edc_fail[block] = 1;
    write_sector(s);
}

/* Extra noise on the samples of track bits first to first + bits - 1, drawn
   apart from the channel noise so that a burst leaves the rest unchanged. */
void tcr_chan_add_burst(long long first_bit, int bits, double sigma)
{
    if (burst_count == MAX_BURSTS || bits <= 0 || sigma <= 0.0)
        return;
    bursts[burst_count].first_bit = first_bit;
    bursts[burst_count].end_bit = first_bit + bits;
    bursts[burst_count].sigma = sigma;
    burst_count++;
}

static double burst_noise(long long m, double t)
{
    double sigma = 0.0;
    for (int b = 0; b < burst_count; b++)
        if (t >= (double)bursts[b].first_bit - 0.5 && t < (double)bursts[b].end_bit - 0.5)
            sigma += bursts[b].sigma;
    return sigma > 0.0 ? sigma * gauss_with(burst_key, m) : 0.0;
}

void tcr_chan_flip_level(int sector, int bit)
{
    struct sector *s = sector_at(sector);
    if (!s || bit < 0 || bit >= FIELD_BITS || s->level_flip_count == LEVEL_FLIPS)
        return;
    s->level_flip[s->level_flip_count++] = bit;
    write_sector(s);
}

/* Written over the levels of the sectors and gaps, so a later fault on a
   sector, which writes it again, undoes the pattern in its bits. */
void tcr_chan_write_2t(long long first_bit, int bits)
{
    for (int i = 0; i < bits; i++) {
        long long b = first_bit + i;
        if (b >= 0 && b < track_length)
            track[b] = (i & 3) < 2;
    }
}

/* The flip must keep the MTR rule, so the detector reads it back as written,
   and must leave the next block's first codeword valid but changed, so that
   only the EDC of the block before can tell. */
int tcr_chan_flip_block_end(int sector, int from_block)
{
    struct sector *s = sector_at(sector);
    if (!s)
        return -1;

    const unsigned char *field = track + s->first_bit + s->preamble_bits + MARK_BITS;
    for (int block = from_block < 0 ? 0 : from_block; block < BLOCKS - 1; block++) {
        int last = block * BLOCK_BITS + BLOCK_BITS - 1;
        int run = 0;
        int longest = 0;
        int word = 0;
        int nibble;

        /* NRZI of bits last - 4 to last + 5 after the flip */
        for (int k = -4; k <= WORD_BITS; k++) {
            int nrzi = (field[last + k] ^ (k == 0)) ^ (field[last + k - 1] ^ (k == 1));
            run = nrzi ? run + 1 : 0;
            longest = run > longest ? run : longest;
            if (k > 0)
                word = (word << 1) | nrzi;
        }
        if (longest > 2 || !tcr_code_decode(word, &nibble) ||
            nibble == nibble_of(s, (block + 1) * BLOCK_WORDS))
            continue;
        tcr_chan_flip_level(sector, last);
        return block;
    }
    return -1;
}

/* LANDMARKS AND CONTENT */
long long tcr_chan_sector_bit(int sector, int which)
{
    const struct sector *s = sector_at(sector);
    if (!s)
        return -1;
    switch (which) {
    case 0:
        return s->first_bit;
    case 1:
        return s->first_bit + s->preamble_bits;
    case 2:
        return s->first_bit + s->preamble_bits + MARK_BITS;
    case 3:
        return s->first_bit + s->preamble_bits + MARK_BITS + FIELD_BITS - 1;
    default:
        return -1;
    }
}

int tcr_chan_user_byte(int sector, int i)
{
    const struct sector *s = sector_at(sector);
    if (!s || i < 0 || i >= USER_BYTES)
        return 0;
    return s->user[i];
}

unsigned int tcr_chan_crc(int sector)
{
    const struct sector *s = sector_at(sector);
    return s ? s->crc : 0;
}

int tcr_chan_disk_symbol(int sector, int p)
{
    const struct sector *s = sector_at(sector);
    if (!s || p < 0 || p >= SECTOR_SYMBOLS)
        return 0;
    return s->symbol[p];
}

long long tcr_chan_track_length(void)
{
    return track_length;
}

int tcr_chan_track_level(long long bit)
{
    if (track_length == 0)
        return 0;
    if (bit < 0)
        bit = 0;
    if (bit >= track_length)
        bit = track_length - 1;
    return track[bit];
}

/* CHANNEL */
void tcr_chan_set_channel(double snr, double pw50, double gain, double dc)
{
    snr_db = snr;
    density = pw50;
    fe_gain = gain;
    fe_dc = dc;
}

void tcr_chan_set_rate(double samples_per_bit, double offset_ppm)
{
    omega = samples_per_bit;
    ppm = offset_ppm;
}

/* SNR is the energy of the isolated transition response over the noise power
   in the Nyquist band of the bit rate. White noise of variance sigma^2 per ADC
   sample puts sigma^2 / step of it in that band, with step ADC samples a bit. */
static double noise_sigma(double step)
{
    if (snr_db >= NOISE_OFF_DB)
        return 0.0;
    double amplitude = PEAK_LSB * fe_gain;
    double energy = amplitude * amplitude * PI * density / 4.0;
    return sqrt(step * energy / pow(10.0, snr_db / 10.0));
}

double tcr_chan_noise_sigma(void)
{
    return render_sigma;
}

static int adc_clip(double value)
{
    long v = lround(value);
    if (v < ADC_MIN)
        return ADC_MIN;
    if (v > ADC_MAX)
        return ADC_MAX;
    return (int)v;
}

void tcr_chan_render(double first_bit_sample)
{
    long long *edge_bit;
    long long edges = 0;

    render_first = first_bit_sample;
    render_step = omega / (1.0 + ppm * 1e-6);
    render_sigma = noise_sigma(render_step);
    render_dc = fe_dc;
    rendered = 1;

    free(samples);
    samples = NULL;
    sample_count = 0;
    if (track_length == 0)
        return;

    /* transitions */
    for (long long b = 1; b < track_length; b++)
        edges += track[b] != track[b - 1];
    edge_bit = (long long *)malloc((size_t)(edges + 1) * sizeof *edge_bit);
    if (!edge_bit)
        abort();
    edges = 0;
    for (long long b = 1; b < track_length; b++)
        if (track[b] != track[b - 1])
            edge_bit[edges++] = b;

    sample_first = (long long)floor(first_bit_sample - (TAIL_BITS + 1) * render_step);
    long long last = (long long)ceil(first_bit_sample + (track_length + TAIL_BITS) * render_step);
    sample_count = last - sample_first + 1;
    samples = (signed char *)malloc((size_t)sample_count);
    if (!samples)
        abort();

    double scale = PEAK_LSB * fe_gain;
    double half_width = density / 2.0;
    long long start = 0;
    for (long long i = 0; i < sample_count; i++) {
        long long m = sample_first + i;
        double t = ((double)m - first_bit_sample) / render_step;
        while (start < edges && edge_bit[start] < t - TAIL_BITS)
            start++;
        double signal = 0.0;
        for (long long e = start; e < edges && edge_bit[e] <= t + TAIL_BITS; e++) {
            double x = (t - (double)edge_bit[e]) / half_width;
            double pulse = 1.0 / (1.0 + x * x);
            signal += track[edge_bit[e]] ? pulse : -pulse;
        }
        double noise = render_sigma > 0.0 ? render_sigma * gauss_at(m) : 0.0;
        noise += burst_noise(m, t);
        samples[i] = (signed char)adc_clip(scale * signal + render_dc + noise);
    }

    free(edge_bit);
}

int tcr_chan_adc_sample(long long m)
{
    if (m >= sample_first && m - sample_first < sample_count)
        return samples[m - sample_first];
    double noise = render_sigma > 0.0 ? render_sigma * gauss_at(m) : 0.0;
    return adc_clip(render_dc + noise);
}

long long tcr_chan_adc_word(long long word)
{
    long long packed = 0;
    for (int i = 0; i < 8; i++)
        packed |= (long long)(tcr_chan_adc_sample(8 * word + i) & 0x3F) << (6 * i);
    return packed;
}

double tcr_chan_bit_sample(long long track_bit)
{
    if (!rendered)
        return (double)track_bit * omega / (1.0 + ppm * 1e-6);
    return render_first + (double)track_bit * render_step;
}
