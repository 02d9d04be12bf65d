#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tcr_servo_model.h"

/* READBACK */
/* The pulse shape, SNR definition and ADC follow the read channel's model
   (tcr_chan.c), with the cell in place of the bit. Its renderer is not
   called, because it can neither scale single transitions for the bursts
   nor change the rate within a track. */
#define PW50_CELLS 1.25
#define PEAK_LSB 16.0  /* isolated transition at full amplitude */
#define ADC_MIN (-32)
#define ADC_MAX 31
#define NOISE_OFF_DB 100.0
#define TAIL_CELLS 32  /* transitions farther away than this are left out of a sample */
#define PI 3.14159265358979323846

/* FIELD */
#define SAM_BITS 16
#define TRACK_BITS 20
#define WEDGE_BITS 10
#define BURSTS 4
#define BURST_MIN 8
#define BURST_EDGE_CELLS 2

#define FLAG_SAM_ERRORS 1
#define FLAG_PARITY 2
#define FLAG_NO_BURSTS 4
#define FLAG_NO_SAM 8

static const double burst_centre[BURSTS] = {0.5, -0.5, 0.75, -0.25}; /* tracks */
static const int two_t[4] = {1, -1, -1, 1};

/* Planted SAM errors flip the SAM bits in this order, counted from the
   first SAM bit. */
static const int sam_flip_order[SAM_BITS] = {4, 11, 1, 14, 7, 9, 2, 12, 0, 15, 5, 10, 3, 13, 6, 8};

/* BER */
#define BER_BITS 20000
#define BER_SEED 0x62697068617365ull

struct transition {
    double cell;
    int sign;  /* +1 positive, -1 negative */
    int burst; /* 0 to 3, -1 outside the bursts */
    int wedge;
    double amplitude;
};

struct segment {
    long long first_sample;
    double first_cell;
    double cells_per_sample;
    double sigma;
};

struct wedge {
    double start;
    double end;
    double offtrack;
    double burst_start[BURSTS];
};

static struct {
    double ppm;
    double snr_db;
    int pre, pad, burst, gap;
    unsigned sam_pattern;
    uint64_t noise_key;
    uint64_t data_state;

    struct transition *edge;
    long long edges;
    long long edge_capacity;
    long long live;     /* first transition a coming sample can reach */
    int level;          /* level of the last written cell */
    int first_level;    /* level before the first transition */
    double written_end; /* cell position where the written track ends */
    double read_cell;   /* cell position of the last sample read */

    struct segment *segment;
    int segments;
    int segment_capacity;
    long long next_sample;

    struct wedge *wedge;
    int wedges;
    int wedge_capacity;
    int warned;
} chan;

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

/* Keyed on the sample index, so the noise of a run depends on its seed and
   not on how the samples were asked for. */
static double gauss_at(uint64_t key, long long m)
{
    double u1 = uniform_at(key, 2 * (uint64_t)m);
    double u2 = uniform_at(key, 2 * (uint64_t)m + 1);
    return sqrt(-2.0 * log(u1)) * cos(2.0 * PI * u2);
}

/* PULSE AND NOISE */
static double pulse(double distance)
{
    double x = 2.0 * distance / PW50_CELLS;
    return 1.0 / (1.0 + x * x);
}

/* SNR is the energy of the isolated full-amplitude transition response over
   the noise power in the Nyquist band of the cell rate. White noise of
   variance sigma^2 per sample puts sigma^2 / step of it in that band, with
   step samples a cell, and the energy is PEAK^2 * pi * PW50 / 4 with time
   in cells. */
static double noise_sigma(double snr_db, double step)
{
    if (snr_db >= NOISE_OFF_DB)
        return 0.0;
    double energy = PEAK_LSB * PEAK_LSB * PI * PW50_CELLS / 4.0;
    return sqrt(step * energy / pow(10.0, snr_db / 10.0));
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

static double burst_gain(double offtrack, int burst)
{
    /* bursts of one kind repeat every 2 tracks, so at most one is in reach */
    double d = fmod(offtrack - burst_centre[burst], 2.0);
    if (d > 1.0)
        d -= 2.0;
    if (d < -1.0)
        d += 2.0;
    return fmax(0.0, 1.0 - fabs(d));
}

/* WRITER */
static void add_edge(int sign, int burst, double amplitude)
{
    if (chan.edges == chan.edge_capacity) {
        chan.edge_capacity = chan.edge_capacity ? 2 * chan.edge_capacity : 1 << 14;
        chan.edge = realloc(chan.edge, (size_t)chan.edge_capacity * sizeof *chan.edge);
        if (!chan.edge)
            abort();
    }
    struct transition *e = &chan.edge[chan.edges++];
    e->cell = chan.written_end;
    e->sign = sign;
    e->burst = burst;
    e->wedge = burst >= 0 ? chan.wedges - 1 : -1;
    e->amplitude = amplitude;
}

/* A transition takes the amplitude of the cell it starts. */
static void write_cell(int level, int burst, double amplitude)
{
    if (level != chan.level)
        add_edge(level, burst, amplitude);
    chan.level = level;
    chan.written_end += 1.0;
}

static void write_bit(int bit)
{
    write_cell(bit ? -1 : 1, -1, 1.0);
    write_cell(bit ? 1 : -1, -1, 1.0);
}

static void hold(int cells)
{
    chan.written_end += cells;
}

static void fill_random(double until)
{
    while (chan.written_end + 1.0 <= until)
        write_cell((next64(&chan.data_state) >> 63) ? 1 : -1, -1, 1.0);
}

/* Random data written ahead for the pulse tails is taken back when a wedge
   is scheduled inside it. */
static void cut_back(double cell)
{
    while (chan.edges > 0 && chan.edge[chan.edges - 1].cell >= cell)
        chan.edges--;
    chan.level = chan.edges > 0 ? chan.edge[chan.edges - 1].sign : chan.first_level;
    if (chan.live > chan.edges)
        chan.live = chan.edges;
    chan.written_end = cell;
}

static double burst_cells(void)
{
    int cells = chan.burst & ~3;
    return cells < BURST_MIN ? BURST_MIN : cells;
}

static void write_wedge(struct wedge *w, int track, int wedge, int flags, int sam_errors)
{
    /* preamble and SAM */
    unsigned sam = chan.sam_pattern & 0xFFFFu;
    if (flags & FLAG_SAM_ERRORS)
        for (int i = 0; i < sam_errors && i < SAM_BITS; i++)
            sam ^= 1u << (SAM_BITS - 1 - sam_flip_order[i]);
    if (flags & FLAG_NO_SAM) {
        hold(chan.pre + 2 * SAM_BITS);
    } else {
        for (int i = 0; i < chan.pre / 2; i++)
            write_bit(i & 1);
        for (int i = 0; i < SAM_BITS; i++)
            write_bit((sam >> (SAM_BITS - 1 - i)) & 1);
    }

    /* Gray field */
    unsigned gray = ((unsigned)track ^ ((unsigned)track >> 1)) & ((1u << TRACK_BITS) - 1);
    unsigned number = (unsigned)wedge & ((1u << WEDGE_BITS) - 1);
    int parity = 0;
    for (int i = TRACK_BITS - 1; i >= 0; i--) {
        int bit = (gray >> i) & 1;
        parity ^= bit;
        write_bit(bit);
    }
    for (int i = WEDGE_BITS - 1; i >= 0; i--) {
        int bit = (number >> i) & 1;
        parity ^= bit;
        write_bit(bit);
    }
    write_bit(parity ^ ((flags & FLAG_PARITY) != 0));

    /* pad and bursts */
    for (int i = 0; i < chan.pad; i++)
        write_cell(two_t[i & 3], -1, 1.0);
    for (int b = 0; b < BURSTS; b++) {
        if (b > 0)
            hold(chan.gap);
        w->burst_start[b] = chan.written_end;
        if (flags & FLAG_NO_BURSTS)
            hold(chan.burst);
        else
            for (int i = 0; i < chan.burst; i++)
                write_cell(two_t[i & 3], b, burst_gain(w->offtrack, b));
    }
    w->end = chan.written_end;
}

/* TIME SCALE */
static double cell_of_sample(double m)
{
    int s = chan.segments - 1;
    while (s > 0 && m < (double)chan.segment[s].first_sample)
        s--;
    const struct segment *g = &chan.segment[s];
    return g->first_cell + (m - (double)g->first_sample) * g->cells_per_sample;
}

static void add_segment(double spc, double first_cell)
{
    if (chan.segments == chan.segment_capacity) {
        chan.segment_capacity = chan.segment_capacity ? 2 * chan.segment_capacity : 8;
        chan.segment = realloc(chan.segment, (size_t)chan.segment_capacity * sizeof *chan.segment);
        if (!chan.segment)
            abort();
    }
    struct segment *g = &chan.segment[chan.segments];
    g->first_sample = chan.next_sample;
    g->first_cell = first_cell;
    g->cells_per_sample = (1.0 + chan.ppm * 1e-6) / spc;
    g->sigma = noise_sigma(chan.snr_db, 1.0 / g->cells_per_sample);
    chan.segments++;
}

double tcr_sv_chan_sample_of_cell(double cell)
{
    int s = chan.segments - 1;
    while (s > 0 && cell < chan.segment[s].first_cell)
        s--;
    if (s < 0)
        return 0.0;
    const struct segment *g = &chan.segment[s];
    return (double)g->first_sample + (cell - g->first_cell) / g->cells_per_sample;
}

double tcr_sv_chan_sam_cell(double start_cell)
{
    return start_cell + chan.pre + 2 * SAM_BITS - 1;
}

/* SIGNAL */
static long long first_edge_from(double cell)
{
    long long lo = 0;
    long long hi = chan.edges;
    while (lo < hi) {
        long long mid = (lo + hi) / 2;
        if (chan.edge[mid].cell < cell)
            lo = mid + 1;
        else
            hi = mid;
    }
    return lo;
}

/* Noiseless readback in LSBs. With wedge >= 0, that wedge's bursts are read
   with the head at offtrack instead of its own position. */
static double signal_at(double cell, long long first, int wedge, double offtrack)
{
    double sum = 0.0;
    for (long long e = first; e < chan.edges && chan.edge[e].cell <= cell + TAIL_CELLS; e++) {
        const struct transition *t = &chan.edge[e];
        double amplitude = t->amplitude;
        if (wedge >= 0 && t->wedge == wedge)
            amplitude = burst_gain(offtrack, t->burst);
        sum += t->sign * amplitude * pulse(cell - t->cell);
    }
    return PEAK_LSB * sum;
}

/* CHANNEL */
void tcr_sv_chan_start(double spc, double ppm, double phase, double snr_db, int seed, int pre,
                       int pad, int burst, int gap, int sam_pattern)
{
    chan.ppm = ppm;
    chan.snr_db = snr_db;
    chan.pre = pre < 0 ? 0 : pre & ~3;
    chan.pad = pad < 0 ? 0 : pad;
    chan.burst = burst < 0 ? 0 : burst;
    chan.gap = gap < 0 ? 0 : gap;
    chan.sam_pattern = (unsigned)sam_pattern & 0xFFFFu;
    chan.noise_key = mix64((uint64_t)(uint32_t)seed ^ 0x73657276206E6Full);
    chan.data_state = mix64((uint64_t)(uint32_t)seed ^ 0x7365727620646174ull);
    chan.warned = 0;

    chan.edges = 0;
    chan.live = 0;
    chan.wedges = 0;
    chan.first_level = (next64(&chan.data_state) >> 63) ? 1 : -1;
    chan.level = chan.first_level;
    chan.written_end = floor(phase) - TAIL_CELLS;
    chan.read_cell = phase;

    chan.segments = 0;
    chan.next_sample = 0;
    add_segment(spc, phase);
}

void tcr_sv_chan_wedge(double start_cell, int track, int wedge, double offtrack, int flags,
                       int sam_errors)
{
    double floor_cell = chan.wedges ? chan.wedge[chan.wedges - 1].end : -1e300;
    if (start_cell < floor_cell || start_cell < chan.read_cell) {
        if (!chan.warned)
            fprintf(stderr, "tcr_sv_chan: wedge at cell %.1f scheduled behind the track or the readback\n",
                    start_cell);
        chan.warned = 1;
        if (start_cell < floor_cell)
            start_cell = floor_cell;
    }

    if (chan.written_end > start_cell)
        cut_back(start_cell);
    fill_random(start_cell);
    chan.written_end = start_cell;

    if (chan.wedges == chan.wedge_capacity) {
        chan.wedge_capacity = chan.wedge_capacity ? 2 * chan.wedge_capacity : 16;
        chan.wedge = realloc(chan.wedge, (size_t)chan.wedge_capacity * sizeof *chan.wedge);
        if (!chan.wedge)
            abort();
    }
    struct wedge *w = &chan.wedge[chan.wedges++];
    w->start = start_cell;
    w->offtrack = offtrack;
    write_wedge(w, track, wedge, flags, sam_errors);
}

void tcr_sv_chan_retune(double spc)
{
    if (spc <= 0.0 || chan.segments == 0)
        return;
    double cell = cell_of_sample((double)chan.next_sample);
    if (chan.segment[chan.segments - 1].first_sample == chan.next_sample)
        chan.segments--;
    add_segment(spc, cell);
}

/* Drops transitions that no sample and no float measurement can reach. */
static void compact(void)
{
    double keep = chan.read_cell - TAIL_CELLS;
    for (int w = chan.wedges - 1; w >= 0; w--)
        if (chan.wedge[w].start <= chan.read_cell) {
            keep = fmin(keep, chan.wedge[w].start - TAIL_CELLS);
            break;
        }
    long long drop = first_edge_from(keep);
    if (drop < chan.live && drop > 0) {
        chan.first_level = chan.edge[drop - 1].sign;
        memmove(chan.edge, chan.edge + drop, (size_t)(chan.edges - drop) * sizeof *chan.edge);
        chan.edges -= drop;
        chan.live -= drop;
    }
}

uint64_t tcr_sv_chan_next(void)
{
    uint64_t word = 0;
    if (chan.segments == 0)
        return 0;
    const struct segment *g = &chan.segment[chan.segments - 1];

    for (int i = 0; i < 8; i++) {
        long long m = chan.next_sample++;
        double cell = g->first_cell + (double)(m - g->first_sample) * g->cells_per_sample;
        chan.read_cell = cell;
        fill_random(cell + TAIL_CELLS + 1.0);
        while (chan.live < chan.edges && chan.edge[chan.live].cell < cell - TAIL_CELLS)
            chan.live++;
        double value = signal_at(cell, chan.live, -1, 0.0);
        if (g->sigma > 0.0)
            value += g->sigma * gauss_at(chan.noise_key, m);
        word |= (uint64_t)(adc_clip(value) & 0x3F) << (6 * i);
    }

    if (chan.live > 1 << 16)
        compact();
    return word;
}

int tcr_sv_chan_level(double cell)
{
    long long e = first_edge_from(nextafter(cell, INFINITY));
    return e > 0 ? chan.edge[e - 1].sign : chan.first_level;
}

/* FLOATING-POINT DEMODULATOR */
static int last_wedge_read(void)
{
    for (int w = chan.wedges - 1; w >= 0; w--)
        if (chan.wedge[w].start <= chan.read_cell)
            return w;
    return chan.wedges - 1;
}

/* Amplitude of the 2T fundamental over the burst's window, by a DFT over
   the samples that the readback places in it. */
double tcr_sv_float_burst(int burst, double offtrack)
{
    int w = last_wedge_read();
    if (w < 0 || burst < 0 || burst >= BURSTS)
        return 0.0;

    const struct wedge *wg = &chan.wedge[w];
    double first = wg->burst_start[burst] + BURST_EDGE_CELLS;
    double end = wg->burst_start[burst] + burst_cells() - BURST_EDGE_CELLS;
    if (w == chan.wedges - 1)
        fill_random(end + TAIL_CELLS + 1.0);

    double in_phase = 0.0;
    double quadrature = 0.0;
    int count = 0;
    for (long long m = (long long)ceil(tcr_sv_chan_sample_of_cell(first));; m++) {
        double cell = cell_of_sample((double)m);
        if (cell < first)
            continue;
        if (cell >= end)
            break;
        double x = signal_at(cell, first_edge_from(cell - TAIL_CELLS), w, offtrack);
        double angle = 2.0 * PI * (cell - wg->burst_start[burst]) / 4.0;
        in_phase += x * cos(angle);
        quadrature += x * sin(angle);
        count++;
    }
    return count ? 2.0 * hypot(in_phase, quadrature) / count : 0.0;
}

static double ratio(double a, double b)
{
    return a + b > 0.0 ? (a - b) / (a + b) : 0.0;
}

double tcr_sv_float_pes_n(double offtrack)
{
    return ratio(tcr_sv_float_burst(0, offtrack), tcr_sv_float_burst(1, offtrack));
}

double tcr_sv_float_pes_q(double offtrack)
{
    return ratio(tcr_sv_float_burst(2, offtrack), tcr_sv_float_burst(3, offtrack));
}

/* BIPHASE BER */
/* Noiseless decision sums of random biphase bits, one set per spc, signed
   so that a positive sum is a right decision. */
static struct {
    double spc;
    int samples;
    double margin[BER_BITS];
} ber_cache;

static void ber_prepare(double spc)
{
    if (ber_cache.samples && ber_cache.spc == spc)
        return;

    static signed char level[2 * BER_BITS + 2 * TAIL_CELLS];
    static unsigned char bit[BER_BITS];
    uint64_t state = BER_SEED;
    int cells = 0;
    for (int i = 0; i < TAIL_CELLS; i++)
        level[cells++] = (next64(&state) >> 63) ? 1 : -1;
    for (int k = 0; k < BER_BITS; k++) {
        bit[k] = (unsigned char)(next64(&state) >> 63);
        level[cells++] = bit[k] ? -1 : 1;
        level[cells++] = bit[k] ? 1 : -1;
    }
    for (int i = 0; i < TAIL_CELLS; i++)
        level[cells++] = (next64(&state) >> 63) ? 1 : -1;

    int samples = (int)lround(spc);
    if (samples < 1)
        samples = 1;
    for (int k = 0; k < BER_BITS; k++) {
        int mid = TAIL_CELLS + 2 * k + 1;
        double sum = 0.0;
        for (int j = 0; j < samples; j++) {
            double cell = mid - 0.5 + (j + 0.5) / spc;
            for (int c = mid - TAIL_CELLS; c <= mid + TAIL_CELLS; c++)
                if (level[c] != level[c - 1])
                    sum += level[c] * pulse(cell - c);
        }
        ber_cache.margin[k] = PEAK_LSB * sum * (bit[k] ? 1.0 : -1.0);
    }
    ber_cache.spc = spc;
    ber_cache.samples = samples;
}

/* Each bit's error probability follows from its noiseless sum, so the
   average is the BER over the random data without counting errors. */
double tcr_sv_float_biphase_ber(double snr_db, double spc)
{
    ber_prepare(spc);
    double sigma = noise_sigma(snr_db, spc) * sqrt((double)ber_cache.samples);
    if (sigma <= 0.0) {
        int wrong = 0;
        for (int k = 0; k < BER_BITS; k++)
            wrong += ber_cache.margin[k] <= 0.0;
        return (double)wrong / BER_BITS;
    }
    double sum = 0.0;
    for (int k = 0; k < BER_BITS; k++)
        sum += 0.5 * erfc(ber_cache.margin[k] / (sigma * sqrt(2.0)));
    return sum / BER_BITS;
}

double tcr_sv_float_biphase_snr(double ber, double spc)
{
    double low = -10.0;
    double high = 40.0;
    if (tcr_sv_float_biphase_ber(low, spc) < ber || tcr_sv_float_biphase_ber(high, spc) > ber)
        return NAN;
    while (high - low > 1e-4) {
        double mid = 0.5 * (low + high);
        if (tcr_sv_float_biphase_ber(mid, spc) > ber)
            low = mid;
        else
            high = mid;
    }
    return 0.5 * (low + high);
}
