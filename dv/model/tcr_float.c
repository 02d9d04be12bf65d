#include "tcr_float.h"

#include <ctype.h>
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tcr_chan_track.h"
#include "tcr_model.h"
#include "tcr_twin_units.h"

#define PI 3.14159265358979323846
#define EQ_TAPS 10
#define HALF_WIDTH 24      /* interpolation kernel, ADC samples each side */
#define KAISER_BETA 8.0
#define Y_PER_ADC 4.0      /* interpolator output LSBs per ADC LSB */
#define PEAK_LSB 16.0
#define NOISE_OFF 200.0
#define TRAINING_SECTORS 1

/* CASE FILE */
static int read_reals(const char *text, const char *label, double *value, int count)
{
    const char *p = strstr(text, label);
    if (!p)
        return 0;
    p += strlen(label);
    for (int i = 0; i < count; i++) {
        char *end;
        value[i] = strtod(p, &end);
        if (end == p)
            return 0;
        p = end;
    }
    return 1;
}

static int read_words(FILE *file, uint32_t *part, tcr_float_zone_t *zone, double *filters, double *thresholds)
{
    char line[1024];
    int words = 0;

    while (words < 4 && fgets(line, sizeof line, file)) {
        char digits[80];
        int count = 0;
        char *p = line;
        while (isspace((unsigned char)*p))
            p++;
        if (*p == '/' || *p == '#' || *p == '\0') {
            const char *found;
            if ((found = strstr(p, "Equalizer delay ")))
                zone->delay = atoi(found + strlen("Equalizer delay "));
            if ((found = strstr(p, "--density ")))
                zone->density = atof(found + strlen("--density "));
            if ((found = strstr(p, "--snr ")))
                zone->design_snr = atof(found + strlen("--snr "));
            zone->taps_given |= read_reals(p, "Real equalizer taps:", zone->tap, EQ_TAPS);
            zone->boundaries_given |= read_reals(p, "Real detector filters:", filters, 9) << 1;
            zone->boundaries_given |= read_reals(p, "Real detector thresholds:", thresholds, 5) << 2;
            continue;
        }
        if (p[0] == '0' && (p[1] == 'x' || p[1] == 'X'))
            p += 2;
        for (; *p && count < 70; p++) {
            if (isxdigit((unsigned char)*p))
                digits[count++] = *p;
            else if (*p != '_')
                break;
        }
        if (count != 64)
            return 0;
        for (int d = 0; d < 8; d++) {
            char chunk[9];
            memcpy(chunk, digits + 56 - 8 * d, 8);
            chunk[8] = '\0';
            part[8 * words + d] = (uint32_t)strtoul(chunk, NULL, 16);
        }
        words++;
    }
    return words == 4;
}

int tcr_float_load(const char *path, uint32_t *part, tcr_float_zone_t *zone)
{
    FILE *file = fopen(path, "r");
    double filters[9];
    double thresholds[5];
    twin_zone_t packed;
    twin_fields_t fields;

    if (!file)
        return 0;
    memset(zone, 0, sizeof *zone);
    memset(part, 0, TWIN_ZONE_PARTS * sizeof *part);
    zone->density = 2.0;
    zone->design_snr = 24.0;
    int ok = read_words(file, part, zone, filters, thresholds);
    fclose(file);
    if (!ok)
        return 0;

    memcpy(packed.part, part, sizeof packed.part);
    twin_fields_decode(&packed, &fields);
    zone->omega = (double)fields.omega / 16777216.0;
    for (int i = 0; i < 5; i++)
        zone->resp[i] = fields.resp[i];
    for (int c = 0; c < 2; c++)
        zone->dtab[c] = fields.dtab[c];

    /* both real-valued lines, or the zone's Q3.7 filters and thresholds */
    zone->boundaries_given = zone->boundaries_given == 6;
    for (int m = 0; m < 3; m++)
        for (int j = 0; j < 3; j++)
            zone->q[m][j] = zone->boundaries_given ? filters[3 * m + j] : fields.det_q[m][j] / 128.0;
    for (int b = 0; b < 5; b++) {
        zone->thr[1][b] = zone->boundaries_given ? thresholds[b] : fields.det_thr[1][b];
        zone->thr[0][b] = zone->boundaries_given ? -thresholds[b] : fields.det_thr[0][b];
    }
    return 1;
}

/* INTERPOLATION */
static double bessel_i0(double x)
{
    double sum = 1.0;
    double term = 1.0;
    for (int k = 1; k < 40; k++) {
        term *= (x / (2.0 * k)) * (x / (2.0 * k));
        sum += term;
    }
    return sum;
}

static double kernel(double t)
{
    if (fabs(t) >= HALF_WIDTH)
        return 0.0;
    double r = t / HALF_WIDTH;
    double window = bessel_i0(KAISER_BETA * sqrt(1.0 - r * r)) / bessel_i0(KAISER_BETA);
    return t == 0.0 ? window : window * sin(PI * t) / (PI * t);
}

/* The kernel is tabulated at 1/KERNEL_STEPS sample and interpolated
   linearly, which keeps its error below 1e-6 of the peak. */
#define KERNEL_STEPS 4096

static double kernel_table[2 * HALF_WIDTH * KERNEL_STEPS + 1];
static int kernel_ready;

static double kernel_at(double t)
{
    if (!kernel_ready) {
        for (int i = 0; i <= 2 * HALF_WIDTH * KERNEL_STEPS; i++)
            kernel_table[i] = kernel((double)i / KERNEL_STEPS - HALF_WIDTH);
        kernel_ready = 1;
    }
    double x = (t + HALF_WIDTH) * KERNEL_STEPS;
    if (x <= 0.0 || x >= 2 * HALF_WIDTH * KERNEL_STEPS)
        return 0.0;
    int i = (int)x;
    double f = x - i;
    return kernel_table[i] + f * (kernel_table[i + 1] - kernel_table[i]);
}

/* Kernel weights of the samples around a position, first sample returned. */
static long long weights(double position, double *weight)
{
    long long first = (long long)floor(position) - HALF_WIDTH + 1;
    for (int i = 0; i < 2 * HALF_WIDTH; i++)
        weight[i] = kernel_at(position - (double)(first + i));
    return first;
}

static double interpolate(double position)
{
    double weight[2 * HALF_WIDTH];
    long long first = weights(position, weight);
    double sum = 0.0;

    for (int i = 0; i < 2 * HALF_WIDTH; i++)
        sum += weight[i] * tcr_chan_adc_sample(first + i);
    return Y_PER_ADC * sum;
}

/* EQUALIZER DESIGN */
static void solve(double matrix[EQ_TAPS][EQ_TAPS + 1], double *x)
{
    for (int p = 0; p < EQ_TAPS; p++) {
        int pivot = p;
        for (int r = p + 1; r < EQ_TAPS; r++)
            if (fabs(matrix[r][p]) > fabs(matrix[pivot][p]))
                pivot = r;
        for (int c = 0; c <= EQ_TAPS; c++) {
            double t = matrix[p][c];
            matrix[p][c] = matrix[pivot][c];
            matrix[pivot][c] = t;
        }
        for (int r = p + 1; r < EQ_TAPS; r++) {
            double f = matrix[r][p] / matrix[p][p];
            for (int c = p; c <= EQ_TAPS; c++)
                matrix[r][c] -= f * matrix[p][c];
        }
    }
    for (int r = EQ_TAPS - 1; r >= 0; r--) {
        double sum = matrix[r][EQ_TAPS];
        for (int c = r + 1; c < EQ_TAPS; c++)
            sum -= matrix[r][c] * x[c];
        x[r] = sum / matrix[r][r];
    }
}

/* Autocorrelation at bit spacing of white ADC noise of unit variance after
   the interpolator, in interpolator LSBs squared. */
static void noise_autocorrelation(double omega, double *acf)
{
    enum { BITS = 2000 };
    static double weight[BITS][2 * HALF_WIDTH];
    static long long first[BITS];

    for (int k = 0; k < BITS; k++)
        first[k] = weights(0.37 + k * omega, weight[k]);
    for (int lag = 0; lag < EQ_TAPS; lag++) {
        double sum = 0.0;
        for (int k = 0; k + lag < BITS; k++) {
            for (int i = 0; i < 2 * HALF_WIDTH; i++) {
                long long other = first[k] + i - first[k + lag];
                if (other >= 0 && other < 2 * HALF_WIDTH)
                    sum += weight[k][i] * weight[k + lag][other];
            }
        }
        acf[lag] = Y_PER_ADC * Y_PER_ADC * sum / (BITS - lag);
    }
}

void tcr_float_design_equalizer(tcr_float_zone_t *zone, int seed)
{
    double normal[EQ_TAPS][EQ_TAPS + 1] = {{0}};
    double acf[EQ_TAPS];
    double y[EQ_TAPS];
    double first_bit = 0.37;

    tcr_chan_reset(seed);
    tcr_chan_set_rate(zone->omega, 0.0);
    tcr_chan_set_channel(NOISE_OFF, zone->density, 1.0, 0.0);
    tcr_chan_add_gap(64);
    for (int s = 0; s < TRAINING_SECTORS; s++)
        tcr_chan_add_sector(512, seed + s);
    tcr_chan_add_gap(64);
    tcr_chan_render(first_bit);

    /* rows over the data fields, where the levels are coded */
    long long rows = 0;
    for (int s = 0; s < TRAINING_SECTORS; s++) {
        long long from = tcr_chan_sector_bit(s, 2);
        long long to = tcr_chan_sector_bit(s, 3);
        for (int t = 0; t < EQ_TAPS; t++)
            y[t] = interpolate(first_bit + (double)(from - 1 - t) * zone->omega);
        for (long long k = from; k <= to; k++) {
            for (int t = EQ_TAPS - 1; t > 0; t--)
                y[t] = y[t - 1];
            y[0] = interpolate(first_bit + (double)k * zone->omega);

            double target = 0.0;
            for (int i = 0; i < 5; i++)
                target += zone->resp[i] * (tcr_chan_track_level(k - zone->delay - i) ? 1.0 : -1.0);
            for (int r = 0; r < EQ_TAPS; r++) {
                for (int c = 0; c < EQ_TAPS; c++)
                    normal[r][c] += y[r] * y[c];
                normal[r][EQ_TAPS] += y[r] * target;
            }
            rows++;
        }
    }

    /* noise load at the design SNR, as the channel model defines it */
    double energy = PEAK_LSB * PEAK_LSB * PI * zone->density / 4.0;
    double variance = zone->omega * energy / pow(10.0, zone->design_snr / 10.0);
    noise_autocorrelation(zone->omega, acf);
    for (int r = 0; r < EQ_TAPS; r++)
        for (int c = 0; c < EQ_TAPS; c++)
            normal[r][c] += (double)rows * variance * acf[abs(r - c)];
    solve(normal, zone->tap);
}

/* RECEIVER */
void tcr_float_receive(const tcr_float_zone_t *zone, double first_bit_sample, long long bits,
                       unsigned char *decision)
{
    double threshold[16][5];
    double *z = malloc((size_t)(bits + 2) * sizeof *z);
    double y[EQ_TAPS] = {0};

    if (!z)
        abort();

    /* thresholds per hypothesis, as in the fixed-point table */
    for (int h = 0; h < 16; h++) {
        for (int b = 0; b < 5; b++) {
            int m = b < 2 ? 0 : b < 4 ? 1 : 2;
            double sum = zone->thr[h & 1][b];
            for (int j = 0; j < 3; j++)
                for (int i = 1; i + j <= 4; i++)
                    sum += zone->q[m][j] * zone->resp[i + j] * (((h >> (i - 1)) & 1) ? 1.0 : -1.0);
            threshold[h][b] = sum;
        }
    }

    for (long long k = 0; k < bits; k++) {
        for (int t = EQ_TAPS - 1; t > 0; t--)
            y[t] = y[t - 1];
        y[0] = interpolate(first_bit_sample + (double)k * zone->omega);
        z[k] = 0.0;
        for (int t = 0; t < EQ_TAPS; t++)
            z[k] += zone->tap[t] * y[t];
    }
    z[bits] = z[bits + 1] = 0.0;

    unsigned h = 0;
    for (long long k = 0; k < bits; k++) {
        double filter[3];
        unsigned code = 0;
        for (int m = 0; m < 3; m++)
            filter[m] = zone->q[m][0] * z[k] + zone->q[m][1] * z[k + 1] + zone->q[m][2] * z[k + 2];
        for (int b = 0; b < 5; b++)
            if (filter[b < 2 ? 0 : b < 4 ? 1 : 2] >= threshold[h][b])
                code |= 1u << b;
        int a = (int)((zone->dtab[h & 1] >> code) & 1u);
        decision[k] = (unsigned char)a;
        h = ((h << 1) | (unsigned)a) & 15u;
    }
    free(z);
}
