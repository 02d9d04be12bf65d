#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "tcr_servo_model.h"

#define PRE 112
#define PAD 16
#define BURST 32
#define GAP 8
#define SAM_PATTERN 0xF1A4u
#define NOISE_OFF 100.0

static const int two_t[4] = {1, -1, -1, 1};
static const double centre[4] = {0.5, -0.5, 0.75, -0.25};
static int failures;

static void check(int ok, const char *what, double got, double want)
{
    if (ok)
        return;
    printf("FAIL %s: got %.6g, expected %.6g\n", what, got, want);
    failures++;
}

static int level(double cell)
{
    return tcr_sv_chan_level(cell + 0.5);
}

/* bit 1 is written as (-1, +1), -1 if the two cells do not differ */
static int bit_at(double cell)
{
    int first = level(cell);
    int second = level(cell + 1.0);
    if (first == second)
        return -1;
    return second > 0;
}

static int signed_sample(uint64_t word, int i)
{
    int v = (int)((word >> (6 * i)) & 0x3F);
    return v > 31 ? v - 64 : v;
}

/* FIELD LAYOUT */
static void check_field(double start, int track, int wedge, int flags, int sam_errors)
{
    char what[96];
    double cell = start;

    if (flags & 8) {
        for (int i = 1; i < PRE + 32; i++)
            check(level(cell + i) == level(cell), "erased preamble and SAM", level(cell + i), level(cell));
        cell += PRE + 32;
    } else {
        for (int i = 0; i < PRE; i++) {
            snprintf(what, sizeof what, "preamble cell %d", i);
            check(level(cell + i) == two_t[i & 3], what, level(cell + i), two_t[i & 3]);
        }
        cell += PRE;
        unsigned sam = 0;
        for (int j = 0; j < 16; j++, cell += 2) {
            int bit = bit_at(cell);
            check(bit >= 0, "SAM bit is biphase", bit, 0);
            sam = (sam << 1) | (unsigned)(bit > 0);
        }
        int distance = __builtin_popcount(sam ^ SAM_PATTERN);
        int want = (flags & 1) ? sam_errors : 0;
        check(distance == want, "SAM errors", distance, want);
        check(fabs(tcr_sv_chan_sam_cell(start) - (cell - 1.0)) < 1e-9, "SAM's last mid-bit",
              tcr_sv_chan_sam_cell(start), cell - 1.0);
    }

    /* Gray field */
    unsigned gray = 0;
    unsigned number = 0;
    int parity = 0;
    for (int j = 0; j < 31; j++, cell += 2) {
        int bit = bit_at(cell);
        check(bit >= 0, "Gray bit is biphase", bit, 0);
        parity ^= bit > 0;
        if (j < 20)
            gray = (gray << 1) | (unsigned)(bit > 0);
        else if (j < 30)
            number = (number << 1) | (unsigned)(bit > 0);
    }
    unsigned binary = 0;
    for (int i = 19; i >= 0; i--)
        binary |= ((((binary >> (i + 1)) & 1u) ^ ((gray >> i) & 1u)) << i);
    check(binary == (unsigned)track, "track", binary, track);
    check(number == (unsigned)wedge, "wedge", number, wedge);
    check(parity == ((flags & 2) != 0), "parity", parity, (flags & 2) != 0);

    /* pad, bursts and gaps */
    for (int i = 0; i < PAD; i++)
        check(level(cell + i) == two_t[i & 3], "pad cell", level(cell + i), two_t[i & 3]);
    cell += PAD;
    for (int b = 0; b < 4; b++) {
        for (int i = 0; i < BURST; i++) {
            int want = (flags & 4) ? 1 : two_t[i & 3];
            snprintf(what, sizeof what, "burst %c cell %d", 'A' + b, i);
            check(level(cell + i) == want, what, level(cell + i), want);
        }
        cell += BURST;
        if (b < 3) {
            for (int i = 0; i < GAP; i++)
                check(level(cell + i) == level(cell - 1), "gap holds", level(cell + i), level(cell - 1));
            cell += GAP;
        }
    }
}

static void test_layout(void)
{
    tcr_sv_chan_start(8.0, 0.0, 0.25, NOISE_OFF, 3, PRE, PAD, BURST, GAP, SAM_PATTERN);
    tcr_sv_chan_wedge(40.0, 0xB5A3C, 0x2D7, 0.0, 0, 0);
    check_field(40.0, 0xB5A3C, 0x2D7, 0, 0);
    tcr_sv_chan_wedge(1000.0, 1, 1023, 0.2, 3, 2);
    check_field(1000.0, 1, 1023, 3, 2);
    tcr_sv_chan_wedge(2000.0, 0xFFFFF, 0, -0.3, 12, 0);
    check_field(2000.0, 0xFFFFF, 0, 12, 0);
}

/* BURSTS AND PES */
static double gain(double y, int burst)
{
    double d = fmod(y - centre[burst], 2.0);
    d = d > 1.0 ? d - 2.0 : d < -1.0 ? d + 2.0 : d;
    return fmax(0.0, 1.0 - fabs(d));
}

static void test_bursts(void)
{
    char what[64];

    tcr_sv_chan_start(8.0, 300.0, 0.6, NOISE_OFF, 5, PRE, PAD, BURST, GAP, SAM_PATTERN);
    tcr_sv_chan_wedge(48.0, 4321, 12, 0.0, 0, 0);
    for (int c = 0; c < 600; c++)
        tcr_sv_chan_next();

    double full[4];
    for (int b = 0; b < 4; b++)
        full[b] = tcr_sv_float_burst(b, centre[b]);
    check(full[0] > 10.0 && full[0] < 14.0, "full burst amplitude", full[0], 12.0);

    for (double y = -1.5; y <= 1.5; y += 0.125)
        for (int b = 0; b < 4; b++) {
            double got = tcr_sv_float_burst(b, y) / full[b];
            snprintf(what, sizeof what, "burst %c at %.3f", 'A' + b, y);
            check(fabs(got - gain(y, b)) < 0.01, what, got, gain(y, b));
        }

    static const double position[5] = {-0.5, -0.25, 0.0, 0.25, 0.5};
    for (int i = 0; i < 5; i++) {
        double y = position[i];
        double n = gain(y, 0) - gain(y, 1);
        double q = (gain(y, 2) - gain(y, 3)) / (gain(y, 2) + gain(y, 3));
        snprintf(what, sizeof what, "PES N at %.2f", y);
        check(fabs(tcr_sv_float_pes_n(y) - n) < 0.01, what, tcr_sv_float_pes_n(y), n);
        snprintf(what, sizeof what, "PES Q at %.2f", y);
        check(fabs(tcr_sv_float_pes_q(y) - q) < 0.01, what, tcr_sv_float_pes_q(y), q);
    }

    tcr_sv_chan_wedge(700.0, 4321, 13, 0.0, 4, 0);
    for (int c = 0; c < 600; c++)
        tcr_sv_chan_next();
    /* only the pad's tail reaches burst A's window */
    for (int b = 0; b < 4; b++)
        check(tcr_sv_float_burst(b, 0.0) < 0.05, "burst without bursts", tcr_sv_float_burst(b, 0.0), 0.0);
}

/* READBACK */
static void test_readback(void)
{
    static int clean[400][8];
    double sum = 0.0;
    double square = 0.0;
    int peak = 0;

    tcr_sv_chan_start(8.0, -500.0, 0.1, NOISE_OFF, 9, PRE, PAD, BURST, GAP, SAM_PATTERN);
    tcr_sv_chan_wedge(40.0, 7, 7, 0.0, 0, 0);
    for (int c = 0; c < 400; c++) {
        uint64_t word = tcr_sv_chan_next();
        for (int i = 0; i < 8; i++) {
            clean[c][i] = signed_sample(word, i);
            if (c >= 60 && c < 130 && abs(clean[c][i]) > peak)
                peak = abs(clean[c][i]);
        }
    }
    check(peak >= 12 && peak <= 16, "preamble peak", peak, 14);

    tcr_sv_chan_start(8.0, -500.0, 0.1, 20.0, 9, PRE, PAD, BURST, GAP, SAM_PATTERN);
    tcr_sv_chan_wedge(40.0, 7, 7, 0.0, 0, 0);
    for (int c = 0; c < 400; c++) {
        uint64_t word = tcr_sv_chan_next();
        for (int i = 0; i < 8; i++) {
            double d = signed_sample(word, i) - clean[c][i];
            sum += d;
            square += d * d;
        }
    }
    double variance = square / 3200.0 - (sum / 3200.0) * (sum / 3200.0);
    double want = 8.0 / (1.0 - 500e-6) * 16.0 * 16.0 * M_PI * 1.25 / 4.0 / 100.0;
    check(fabs(variance / want - 1.0) < 0.08, "noise variance at 20 dB", variance, want);

    /* same seed, same samples */
    uint64_t first[50];
    for (int pass = 0; pass < 2; pass++) {
        tcr_sv_chan_start(6.0, 800.0, 0.7, 12.0, 11, PRE, PAD, BURST, GAP, SAM_PATTERN);
        tcr_sv_chan_wedge(30.0, 9, 9, 0.1, 0, 0);
        for (int c = 0; c < 50; c++) {
            uint64_t word = tcr_sv_chan_next();
            if (pass == 0)
                first[c] = word;
            else
                check(word == first[c], "repeatable readback", (double)c, 0.0);
        }
    }
}

static void test_time_scale(void)
{
    tcr_sv_chan_start(8.0, 1000.0, 0.4, NOISE_OFF, 1, PRE, PAD, BURST, GAP, SAM_PATTERN);
    check(fabs(tcr_sv_chan_sample_of_cell(0.4)) < 1e-9, "phase of sample 0", tcr_sv_chan_sample_of_cell(0.4), 0.0);
    double step = tcr_sv_chan_sample_of_cell(100.4) - tcr_sv_chan_sample_of_cell(0.4);
    check(fabs(step - 800.0 / 1.001) < 1e-6, "samples over 100 cells", step, 800.0 / 1.001);

    for (int c = 0; c < 100; c++)
        tcr_sv_chan_next();
    double at = tcr_sv_chan_sample_of_cell(0.4 + 800.0 * 1.001 / 8.0);
    tcr_sv_chan_retune(5.0);
    double cell = 0.4 + 800.0 * 1.001 / 8.0;
    check(fabs(tcr_sv_chan_sample_of_cell(cell) - at) < 1e-6, "retune keeps the cell position",
          tcr_sv_chan_sample_of_cell(cell), at);
    step = tcr_sv_chan_sample_of_cell(cell + 10.0) - tcr_sv_chan_sample_of_cell(cell);
    check(fabs(step - 50.0 / 1.001) < 1e-6, "samples a cell after retune", step / 10.0, 5.0 / 1.001);
    step = tcr_sv_chan_sample_of_cell(cell) - tcr_sv_chan_sample_of_cell(cell - 10.0);
    check(fabs(step - 80.0 / 1.001) < 1e-6, "samples a cell before retune", step / 10.0, 8.0 / 1.001);
}

/* BIPHASE BER */
static void test_ber(void)
{
    double snr = tcr_sv_float_biphase_snr(1e-3, 8.0);
    check(isfinite(snr) && snr > 5.0 && snr < 30.0, "SNR of BER 1e-3", snr, 17.0);
    if (!isfinite(snr))
        return;
    double ber = tcr_sv_float_biphase_ber(snr, 8.0);
    check(fabs(ber / 1e-3 - 1.0) < 0.001, "BER at the bisection's SNR", ber, 1e-3);
    check(tcr_sv_float_biphase_ber(snr - 1.0, 8.0) > 1.3e-3, "BER 1 dB lower", tcr_sv_float_biphase_ber(snr - 1.0, 8.0),
          1.3e-3);
    check(tcr_sv_float_biphase_ber(snr + 1.0, 8.0) < 0.7e-3, "BER 1 dB higher", tcr_sv_float_biphase_ber(snr + 1.0, 8.0),
          0.7e-3);
    check(tcr_sv_float_biphase_ber(NOISE_OFF, 8.0) == 0.0, "BER without noise", tcr_sv_float_biphase_ber(NOISE_OFF, 8.0),
          0.0);
    double other = tcr_sv_float_biphase_snr(1e-3, 16.0);
    check(fabs(other - snr) < 0.5, "SNR of BER 1e-3 at 16 samples a cell", other, snr);
    printf("SNR of biphase BER 1e-3: %.3f dB at 8 samples a cell, %.3f dB at 16\n", snr, other);
}

int main(void)
{
    test_layout();
    test_bursts();
    test_readback();
    test_time_scale();
    test_ber();
    if (failures) {
        printf("tcr_servo_chan_selftest: %d FAILED\n", failures);
        return 1;
    }
    printf("tcr_servo_chan_selftest: PASSED\n");
    return 0;
}
