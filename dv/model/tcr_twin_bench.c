#include <math.h>
#include <string.h>

#include "tcr_twin_units.h"

#define RING(k) ((int)((k) & (TWIN_BIT_RING - 1)))

/* DETECTOR RUN */
static long long adc_word(int (*adc_sample)(long long), long long word)
{
    long long packed = 0;
    for (int i = 0; i < 8; i++)
        packed |= (long long)(adc_sample(8 * word + i) & 0x3F) << (6 * i);
    return packed;
}

void twin_run_detector(const twin_fields_t *fields, int (*adc_sample)(long long), twin_run_log_t *log)
{
    static twin_read_t read;
    int64_t logged = 0;

    twin_stream_begin(&read, 0);
    read.omega = fields->omega;
    read.phase0 = fields->start_phase;
    read.eq_now = *fields;
    read.det_now = *fields;
    read.timing_valid = 1;
    twin_stream_loops(&read, fields, 0);
    read.sync.state = SYNC_IDLE;

    for (int64_t cycle = 0; 8 * logged < log->bits; cycle++) {
        twin_stream_adc(&read, cycle, adc_word(adc_sample, cycle - TWIN_ITR_START_DELAY));
        twin_stream_advance(&read, cycle);
        for (; logged < read.det_word; logged++) {
            for (int lane = 0; lane < 8; lane++) {
                int64_t bit = 8 * logged + lane;
                if (bit >= log->bits)
                    break;
                log->decision[bit] = (unsigned char)read.decision[RING(bit)];
                log->reliability[bit] = read.reliability[RING(bit)];
                if (log->z)
                    log->z[bit] = (signed char)read.z[RING(bit)];
            }
        }
    }
}

/* RELIABILITY SCALE */
int twin_reliability_scale(twin_fields_t *fields, const signed char *z_clean,
                           const signed char *z_noisy, long long first, long long last, double unit)
{
    double sigma[3];
    int shift;

    for (int m = 0; m < 3; m++) {
        double sum = 0.0;
        double square = 0.0;
        long long count = 0;
        for (long long k = first; k + 2 <= last; k++) {
            double noise = 0.0;
            for (int j = 0; j < 3; j++)
                noise += fields->det_q[m][j] * (double)(z_noisy[k + j] - z_clean[k + j]);
            sum += noise;
            square += noise * noise;
            count++;
        }
        double mean = count ? sum / (double)count : 0.0;
        sigma[m] = count ? sqrt(square / (double)count - mean * mean) : 0.0;
    }

    /* largest shift that keeps every scale within its 8 bits */
    for (shift = 15; shift > 0; shift--) {
        int fits = 1;
        for (int m = 0; m < 3; m++)
            if (sigma[m] > 0.0 && lround(ldexp(1.0, 7 + shift) / (unit * sigma[m])) > 255)
                fits = 0;
        if (fits)
            break;
    }
    for (int b = 0; b < 5; b++) {
        int m = b < 2 ? 0 : b < 4 ? 1 : 2;
        fields->rel_scale[b] = sigma[m] > 0.0 ? (int)lround(ldexp(1.0, 7 + shift) / (unit * sigma[m])) : 0;
        if (fields->rel_scale[b] > 255)
            fields->rel_scale[b] = 255;
    }
    fields->rel_shift = shift;
    return shift;
}
