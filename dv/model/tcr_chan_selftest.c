#include <math.h>
#include <stdarg.h>
#include <stdio.h>

#include "tcr_chan_track.h"
#include "tcr_code.h"
#include "tcr_crc.h"
#include "tcr_model.h"
#include "tcr_rs.h"

#define MARK_PATTERN 0x94882Au
#define FIELD_WORDS 8815
#define BLOCKS 215
#define SECTOR_SYMBOLS 3440
#define DATA_SYMBOLS 3280

static int passed;
static int failed;

static void check(int ok, const char *format, ...)
{
    if (ok) {
        passed++;
        return;
    }
    failed++;
    if (failed <= 20) {
        va_list args;
        va_start(args, format);
        fprintf(stderr, "FAIL: ");
        vfprintf(stderr, format, args);
        fprintf(stderr, "\n");
        va_end(args);
    }
}

static int nrzi(long long bit)
{
    return tcr_chan_track_level(bit) ^ tcr_chan_track_level(bit - 1);
}

static int field_word(int sector, int index)
{
    long long first = tcr_chan_sector_bit(sector, 2) + 5LL * index;
    int word = 0;
    for (int b = 0; b < 5; b++)
        word = (word << 1) | nrzi(first + b);
    return word;
}

static unsigned int mark_read(int sector)
{
    long long first = tcr_chan_sector_bit(sector, 1);
    unsigned int mark = 0;
    for (int b = 0; b < 24; b++)
        mark = (mark << 1) | (unsigned int)nrzi(first + b);
    return mark;
}

static int ones(unsigned int value)
{
    int count = 0;
    for (; value; value &= value - 1)
        count++;
    return count;
}

/* Every field check on the written track; symbols_out gets the symbols read
   back. Returns the number of failing EDC blocks. */
static int read_field(int sector, int *symbols_out, int *invalid_words)
{
    long long first = tcr_chan_sector_bit(sector, 2);
    int edc_failures = 0;
    int nibble_count = 0;
    int bit_count = 0;
    int symbol = 0;

    *invalid_words = 0;
    for (int block = 0; block < BLOCKS; block++) {
        int syndrome = 0;
        int levels = 0;
        for (int position = 0; position < 205; position++) {
            int level = tcr_chan_track_level(first + 205LL * block + position);
            if (position < 200)
                syndrome = tcr_code_edc_step(syndrome, level);
            else
                levels = (levels << 1) | level;
        }
        if (tcr_code_edc_final(syndrome, levels))
            edc_failures++;

        for (int w = 0; w < 41; w++) {
            int nibble;
            if (!tcr_code_decode(field_word(sector, block * 41 + w), &nibble))
                (*invalid_words)++;
            if (w == 40)
                continue;
            for (int b = 3; b >= 0; b--) {
                symbol = (symbol << 1) | ((nibble >> b) & 1);
                if (++bit_count == 10) {
                    symbols_out[nibble_count++] = symbol;
                    symbol = 0;
                    bit_count = 0;
                }
            }
        }
    }
    return edc_failures;
}

static void interleave_syndromes(const int *symbols, int interleave, int *syndrome)
{
    int word[TCR_RS_N];
    for (int j = 0; j < TCR_RS_N; j++)
        word[j] = symbols[4 * j + interleave];
    tcr_rs_syndromes(word, syndrome);
}

static int syndromes_zero(const int *symbols, int interleave)
{
    int syndrome[TCR_RS_PARITY];
    interleave_syndromes(symbols, interleave, syndrome);
    for (int i = 0; i < TCR_RS_PARITY; i++)
        if (syndrome[i])
            return 0;
    return 1;
}

static int mtr_violations(long long first, long long last)
{
    int count = 0;
    for (long long b = first + 2; b <= last; b++)
        if (nrzi(b) && nrzi(b - 1) && nrzi(b - 2))
            count++;
    return count;
}

/* FORMAT */
static void test_format(void)
{
    static const int preamble[4] = {512, 514, 37, 1};
    static int symbols[SECTOR_SYMBOLS];
    static unsigned char bytes[4096];

    check(tcr_crc32((const unsigned char *)"123456789", 9) == 0xCBF43926u, "crc32 check value");

    tcr_chan_reset(7);
    tcr_chan_add_gap(100);
    for (int s = 0; s < 4; s++) {
        check(tcr_chan_add_sector(preamble[s], 11 + s) == s, "sector id %d", s);
        tcr_chan_add_gap(64);
    }

    for (int s = 0; s < 4; s++) {
        long long start = tcr_chan_sector_bit(s, 0);
        long long mark = tcr_chan_sector_bit(s, 1);
        long long data = tcr_chan_sector_bit(s, 2);
        long long last = tcr_chan_sector_bit(s, 3);
        check(mark - start == preamble[s] && data - mark == 24 && last - data == 44074,
              "sector %d landmarks", s);

        int preamble_errors = 0;
        for (int i = 0; i < preamble[s]; i++)
            preamble_errors += tcr_chan_track_level(start + i) != ((i & 3) < 2);
        check(preamble_errors == 0, "sector %d preamble", s);
        check(mark_read(s) == MARK_PATTERN, "sector %d mark %06x", s, mark_read(s));
        check(mtr_violations(start + 1, last) == 0, "sector %d MTR", s);

        int invalid;
        int edc_failures = read_field(s, symbols, &invalid);
        check(edc_failures == 0, "sector %d EDC failures %d", s, edc_failures);
        check(invalid == 0, "sector %d invalid words %d", s, invalid);

        int symbol_errors = 0;
        for (int p = 0; p < SECTOR_SYMBOLS; p++)
            symbol_errors += symbols[p] != tcr_chan_disk_symbol(s, p);
        check(symbol_errors == 0, "sector %d symbols read back, %d differ", s, symbol_errors);

        for (int i = 0; i < 4; i++)
            check(syndromes_zero(symbols, i), "sector %d interleave %d syndromes", s, i);

        /* user bytes and CRC from the symbol bits */
        unsigned int crc = 0;
        for (int n = 0; n < 32800; n++) {
            int bit = (symbols[n / 10] >> (9 - n % 10)) & 1;
            if (n < 32768)
                bytes[n / 8] = (unsigned char)((bytes[n / 8] << 1) | bit);
            else
                crc = (crc << 1) | (unsigned int)bit;
        }
        int byte_errors = 0;
        for (int i = 0; i < 4096; i++)
            byte_errors += bytes[i] != tcr_chan_user_byte(s, i);
        check(byte_errors == 0, "sector %d user bytes", s);
        check(crc == tcr_chan_crc(s) && crc == tcr_crc32(bytes, 4096), "sector %d CRC", s);
    }

    static unsigned char seed11[4096];
    for (int i = 0; i < 4096; i++)
        seed11[i] = (unsigned char)tcr_chan_user_byte(0, i);
    int same = 0;
    int differ = 0;
    tcr_chan_reset(99);
    tcr_chan_add_sector(512, 12);
    tcr_chan_add_sector(512, 11);
    for (int i = 0; i < 4096; i++) {
        same += tcr_chan_user_byte(1, i) == seed11[i];
        differ += tcr_chan_user_byte(0, i) != seed11[i];
    }
    check(same == 4096 && differ > 4000, "user data depends on the data seed alone");
}

/* FAULTS */
static void test_faults(void)
{
    static int symbols[SECTOR_SYMBOLS];
    int invalid;

    tcr_chan_reset(5);
    tcr_chan_add_gap(64);
    tcr_chan_add_sector(512, 21);
    tcr_chan_add_gap(64);

    int before = tcr_chan_disk_symbol(0, 101);
    tcr_chan_corrupt_symbol(0, 101, 0x155);
    check(tcr_chan_disk_symbol(0, 101) == (before ^ 0x155), "corrupted symbol reported");
    check(read_field(0, symbols, &invalid) == 0, "EDC after symbol fault");
    check(symbols[101] == (before ^ 0x155), "corrupted symbol written");
    check(!syndromes_zero(symbols, 1) && syndromes_zero(symbols, 0) && syndromes_zero(symbols, 2)
              && syndromes_zero(symbols, 3),
          "syndromes after symbol fault");
    check(mtr_violations(tcr_chan_sector_bit(0, 1), tcr_chan_sector_bit(0, 3)) == 0,
          "MTR after symbol fault");

    for (int flips = 0; flips <= 24; flips++) {
        tcr_chan_corrupt_mark(0, flips);
        check(ones(mark_read(0) ^ MARK_PATTERN) == flips, "mark with %d flips", flips);
        if (flips <= 8)
            check(mtr_violations(tcr_chan_sector_bit(0, 0) + 1, tcr_chan_sector_bit(0, 3)) == 0,
                  "MTR with %d mark flips", flips);
    }
    check(read_field(0, symbols, &invalid) == 0 && invalid == 0, "field after mark flips");
    tcr_chan_corrupt_mark(0, 0);

    tcr_chan_set_codeword(0, 41 * 5 + 7, 0x1F);
    tcr_chan_set_codeword(0, 41 * 9 + 40, 0x00);
    tcr_chan_set_codeword(0, 41 * 9 + 40, 0x15);
    check(field_word(0, 41 * 5 + 7) == 0x1F, "data word fault");
    check(field_word(0, 41 * 9 + 40) == 0x15, "parity word fault");
    int edc_failures = read_field(0, symbols, &invalid);
    check(invalid == 1, "invalid words after faults %d", invalid);

    /* block 9 fails exactly when 0x15 is not a qualifying parity word */
    long long block9 = tcr_chan_sector_bit(0, 2) + 205LL * 9;
    int syndrome = 0;
    for (int position = 0; position < 200; position++)
        syndrome = tcr_code_edc_step(syndrome, tcr_chan_track_level(block9 + position));
    int level = tcr_chan_track_level(block9 + 199);
    int levels = 0;
    for (int b = 0; b < 5; b++) {
        level ^= (0x15 >> (4 - b)) & 1;
        levels = (levels << 1) | level;
    }
    int expected = tcr_code_edc_final(syndrome, levels) != 0;
    check(edc_failures == expected, "EDC failures after word faults %d, expected %d", edc_failures,
          expected);

    /* failing parity words leave the symbols and the MTR rule alone */
    tcr_chan_fail_edc(0, 30);
    tcr_chan_fail_edc(0, 214);
    check(read_field(0, symbols, &invalid) == expected + 2, "EDC failures after two failing parity words");
    int symbols_kept = 1;
    for (int p = 16 * 30; p < 16 * 31; p++)
        symbols_kept &= symbols[p] == tcr_chan_disk_symbol(0, p);
    for (int p = 16 * 214; p < SECTOR_SYMBOLS; p++)
        symbols_kept &= symbols[p] == tcr_chan_disk_symbol(0, p);
    check(symbols_kept, "symbols of the failed blocks");
    check(mtr_violations(tcr_chan_sector_bit(0, 2) + 205LL * 10, tcr_chan_sector_bit(0, 3)) == 0,
          "MTR with failing parity words");

    /* A flipped last level fails its block and changes only the next block's
       first symbol, which its own check does not see. */
    tcr_chan_add_sector(512, 22);
    int block = tcr_chan_flip_block_end(1, 100);
    check(block >= 100 && block < BLOCKS - 1, "block with a flippable last level %d", block);
    check(read_field(1, symbols, &invalid) == 1, "EDC failures after a block-end flip");
    int differing = 0;
    for (int p = 0; p < DATA_SYMBOLS; p++)
        differing += symbols[p] != tcr_chan_disk_symbol(1, p) ? (p == 16 * (block + 1) ? 1 : 100) : 0;
    check(differing == 1, "symbols changed by a block-end flip %d", differing);
    check(mtr_violations(tcr_chan_sector_bit(1, 1), tcr_chan_sector_bit(1, 3)) == 0,
          "MTR after a block-end flip");
}

/* A burst adds noise to its own bits only, at the given level. */
static void test_burst(void)
{
    static int clean[4000];
    double square = 0.0;
    int inside = 0;
    int outside = 0;

    tcr_chan_reset(8);
    tcr_chan_set_channel(100.0, 2.0, 1.0, 0.0);
    tcr_chan_set_rate(1.005, 0.0);
    tcr_chan_add_gap(4000);
    tcr_chan_render(0.0);
    for (int m = 0; m < 4000; m++)
        clean[m] = tcr_chan_adc_sample(m);
    long long run = tcr_chan_add_run(16);
    int held = 1;
    for (long long b = run; b < run + 16; b++)
        held &= tcr_chan_track_level(b) == tcr_chan_track_level(run - 1);
    check(run == 4000 && held, "run holds the last level");
    tcr_chan_add_burst(1000, 2000, 6.0);
    tcr_chan_render(0.0);
    for (int m = 0; m < 4000; m++) {
        double t = m / 1.005;
        int difference = tcr_chan_adc_sample(m) - clean[m];
        if (t < 999.0 || t > 3000.0) {
            outside += difference != 0;
        } else if (t > 1000.0 && t < 2999.0) {
            square += (double)difference * difference;
            inside++;
        }
    }
    check(outside == 0, "samples changed outside the burst: %d", outside);
    check(fabs(square / inside / 36.0 - 1.0) < 0.1, "burst noise power %f of 36", square / inside);
}

/* CHANNEL */
static double lorentzian_sum(double t, double pw50)
{
    double signal = 0.0;
    for (long long b = 1; b < tcr_chan_track_length(); b++) {
        int from = tcr_chan_track_level(b - 1);
        int to = tcr_chan_track_level(b);
        if (from != to) {
            double x = 2.0 * (t - (double)b) / pw50;
            signal += (to ? 1.0 : -1.0) / (1.0 + x * x);
        }
    }
    return signal;
}

static void test_channel(void)
{
    static unsigned char levels[600];

    tcr_chan_reset(3);
    for (int i = 0; i < 600; i++)
        levels[i] = (i >= 300 && i < 450);
    tcr_chan_add_levels(levels, 600);
    tcr_chan_set_channel(100.0, 2.0, 1.0, 0.0);
    tcr_chan_set_rate(1.0, 0.0);
    tcr_chan_render(1000.0);
    check(tcr_chan_adc_sample(1300) == 16, "isolated transition peak %d", tcr_chan_adc_sample(1300));
    check(tcr_chan_adc_sample(1299) == 8 && tcr_chan_adc_sample(1301) == 8, "transition at one bit");
    check(tcr_chan_adc_sample(1450) == -16, "falling transition %d", tcr_chan_adc_sample(1450));
    check(tcr_chan_adc_sample(1100) == 0 && tcr_chan_adc_sample(-5000) == 0, "no signal away from transitions");

    long long word = tcr_chan_adc_word(1300 / 8);
    int lanes_ok = 1;
    for (int i = 0; i < 8; i++) {
        int lane = (int)((word >> (6 * i)) & 0x3F);
        if (lane >= 32)
            lane -= 64;
        lanes_ok &= lane == tcr_chan_adc_sample(8 * (1300 / 8) + i);
    }
    check(lanes_ok, "ADC word packing");

    tcr_chan_set_channel(100.0, 2.0, 1.5, 2.0);
    tcr_chan_render(1000.0);
    check(tcr_chan_adc_sample(1300) == 26 && tcr_chan_adc_sample(900) == 2
              && tcr_chan_adc_sample(1L << 40) == 2,
          "front-end gain and offset");
    tcr_chan_set_channel(100.0, 2.0, 3.0, 0.0);
    tcr_chan_render(1000.0);
    check(tcr_chan_adc_sample(1300) == 31 && tcr_chan_adc_sample(1450) == -32, "ADC clipping");

    /* rendered sector against the untruncated sum */
    tcr_chan_reset(4);
    tcr_chan_add_gap(80);
    tcr_chan_add_sector(512, 31);
    tcr_chan_set_channel(100.0, 2.4, 1.0, 0.0);
    tcr_chan_set_rate(1.005, -1500.0);
    tcr_chan_render(5.25);
    double step = 1.005 / (1.0 - 1500e-6);
    check(fabs(tcr_chan_bit_sample(1000) - (5.25 + 1000 * step)) < 1e-9, "bit position");
    int mismatches = 0;
    int far = 0;
    for (int i = 0; i < 3000; i++) {
        long long m = 17 + 13LL * i;
        double t = ((double)m - 5.25) / step;
        double expected = 16.0 * lorentzian_sum(t, 2.4);
        double rounded = fmin(31.0, fmax(-32.0, round(expected)));
        int value = tcr_chan_adc_sample(m);
        mismatches += value != (int)rounded;
        far += fabs(value - rounded) > 1.0;
    }
    check(far == 0 && mismatches < 30, "render against full sum: %d differ, %d by more than 1",
          mismatches, far);

    /* noise level and repeatability */
    tcr_chan_set_channel(20.0, 2.0, 1.0, 0.0);
    tcr_chan_set_rate(1.005, 0.0);
    tcr_chan_render(0.0);
    double sigma = sqrt(1.005 * 256.0 * 3.14159265358979 * 2.0 / 4.0 / 100.0);
    check(fabs(tcr_chan_noise_sigma() - sigma) < 1e-9, "noise sigma %f", tcr_chan_noise_sigma());
    double sum = 0.0;
    double square = 0.0;
    int count = 200000;
    for (int i = 0; i < count; i++) {
        double v = tcr_chan_adc_sample(-10000000LL - i);
        sum += v;
        square += v * v;
    }
    double mean = sum / count;
    double variance = square / count - mean * mean;
    double target = sigma * sigma + 1.0 / 12.0;
    check(fabs(mean) < 0.03 && fabs(variance / target - 1.0) < 0.03, "noise mean %f variance %f of %f",
          mean, variance, target);

    static long long words[200];
    for (int w = 0; w < 200; w++)
        words[w] = tcr_chan_adc_word(5000 + w);
    tcr_chan_render(0.0);
    int changed = 0;
    for (int w = 0; w < 200; w++)
        changed += tcr_chan_adc_word(5000 + w) != words[w];
    check(changed == 0, "render repeats");

    tcr_chan_reset(5);
    tcr_chan_render(0.0);
    changed = 0;
    for (int w = 0; w < 200; w++)
        changed += tcr_chan_adc_word(5000 + w) != words[w];
    check(changed > 190, "noise follows the seed");
}

int main(void)
{
    test_format();
    test_faults();
    test_burst();
    test_channel();
    printf("tcr_chan_selftest: %d passed, %d failed\n", passed, failed);
    return failed != 0;
}
