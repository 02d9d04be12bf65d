/* The measurement is linked into make sync-target as well, and main only into
   make ber, so every part is compiled only with one of their defines. */
#if defined(TCR_BER_MAIN) || defined(TCR_SYNC_TARGET_MAIN)

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tcr_ber.h"
#include "tcr_chan_track.h"
#include "tcr_float.h"
#include "tcr_code.h"
#include "tcr_model.h"
#include "tcr_twin_units.h"

#define SECTORS 24 /* 1,057,800 data bits */
#define TRACK_SEED 7
#define DESIGN_SEED 1
#define START_PHASE 0x4C0000 /* Q0.24 */
#define EVENT_GAP 4          /* correct decisions that end an error event */
#define EDC_BLOCK_BITS 205
#define EDC_SPAN 4           /* blocks an event can reach */
#define SNR_FIRST 22.0
#define SNR_STEP 0.5

typedef struct {
    long long bits;
    long long errors;
    long long events[4]; /* 1, 2, 3 and more bits long */
    long long wrong[4];  /* 1, 2, 3 and more bit errors */
    long long detected;  /* events that the EDC check of their block detects */
    long long longest;
} count_t;

static long long track_bits;
static twin_fields_t fields;
static tcr_float_zone_t zone;
static unsigned char *fixed_decision;
static unsigned char *fixed_reliability;
static unsigned char *float_decision;

/* EDC syndrome of a single error at a block position */
static int edc_column(int position)
{
    if (position < EDC_BLOCK_BITS - 5) {
        int syndrome = tcr_code_edc_step(0, 1);
        for (int k = position + 1; k < EDC_BLOCK_BITS - 5; k++)
            syndrome = tcr_code_edc_step(syndrome, 0);
        return tcr_code_edc_final(syndrome, 0);
    }
    return tcr_code_edc_final(0, 1 << (EDC_BLOCK_BITS - 1 - position));
}

/* ERROR COUNTS */
static void count_errors(const unsigned char *decision, int delay, count_t *count)
{
    memset(count, 0, sizeof *count);
    for (int s = 0; s < SECTORS; s++) {
        long long first = -1;
        long long last = -1;
        long long wrong = 0;
        long long field = tcr_chan_sector_bit(s, 2);
        long long end = tcr_chan_sector_bit(s, 3);
        int parity[EDC_SPAN];
        for (long long b = field; b <= end + EVENT_GAP; b++) {
            int error = b <= end && decision[b + delay] != tcr_chan_track_level(b);
            long long block = (b - field) / EDC_BLOCK_BITS;
            int position = (int)((b - field) % EDC_BLOCK_BITS);
            if (b <= end)
                count->bits++;
            if (error) {
                count->errors++;
                if (first < 0) {
                    first = b;
                    wrong = 0;
                    memset(parity, 0, sizeof parity);
                }
                long long first_block = (first - field) / EDC_BLOCK_BITS;
                if (block - first_block < EDC_SPAN)
                    parity[block - first_block] ^= edc_column(position);
                last = b;
                wrong++;
            } else if (first >= 0 && b - last >= EVENT_GAP) {
                long long length = last - first + 1;
                int seen = 0;
                for (int k = 0; k < EDC_SPAN; k++)
                    seen |= parity[k] != 0;
                count->detected += seen;
                count->events[length < 4 ? length - 1 : 3]++;
                count->wrong[wrong < 4 ? wrong - 1 : 3]++;
                if (length > count->longest)
                    count->longest = length;
                first = -1;
            }
        }
    }
}

static double rate(const count_t *count)
{
    return (double)count->errors / (double)count->bits;
}

/* ONE SNR POINT */
static void measure(double snr, const twin_fields_t *fields, const tcr_float_zone_t *zone, count_t *fixed,
                    count_t *real)
{
    double first_bit = (double)fields->start_phase / 16777216.0;
    twin_run_log_t log = {.bits = track_bits, .decision = fixed_decision, .reliability = fixed_reliability};

    /* read bit k is track bit k, for both receivers */
    tcr_chan_set_channel(snr, zone->density, 1.0, 0.0);
    tcr_chan_render(first_bit);

    twin_run_detector(fields, tcr_chan_adc_sample, &log);
    count_errors(fixed_decision, zone->delay, fixed);
    if (real) {
        tcr_float_receive(zone, first_bit, track_bits, float_decision);
        count_errors(float_decision, zone->delay, real);
    }
}

/* SNR of the target BER on the measured curve, log BER linear in dB */
static double crossing(const double *snr, const double *ber, int points)
{
    for (int i = 0; i + 1 < points; i++) {
        if (ber[i] >= TCR_BER_TARGET && ber[i + 1] < TCR_BER_TARGET && ber[i + 1] > 0.0) {
            double a = log10(ber[i]);
            double b = log10(ber[i + 1]);
            return snr[i] + (snr[i + 1] - snr[i]) * (log10(TCR_BER_TARGET) - a) / (b - a);
        }
    }
    return NAN;
}

/* TRACK AND CURVE */
int tcr_ber_open(const char *path)
{
    uint32_t part[TWIN_ZONE_PARTS];
    twin_zone_t packed;

    if (!tcr_float_load(path, part, &zone))
        return 0;
    memcpy(packed.part, part, sizeof packed.part);
    twin_fields_decode(&packed, &fields);
    fields.start_phase = START_PHASE;
    if (!zone.taps_given)
        tcr_float_design_equalizer(&zone, DESIGN_SEED);

    tcr_chan_reset(TRACK_SEED);
    tcr_chan_set_rate((double)fields.omega / 16777216.0, 0.0);
    tcr_chan_add_gap(300);
    for (int s = 0; s < SECTORS; s++) {
        tcr_chan_add_sector(512, 1000 + s);
        tcr_chan_add_gap(64);
    }
    track_bits = tcr_chan_track_length() + zone.delay + 8;
    fixed_decision = malloc((size_t)track_bits);
    fixed_reliability = malloc((size_t)track_bits);
    float_decision = malloc((size_t)track_bits);
    if (!fixed_decision || !fixed_reliability || !float_decision)
        abort();
    return 1;
}

void tcr_ber_close(void)
{
    free(fixed_decision);
    free(fixed_reliability);
    free(float_decision);
    fixed_decision = fixed_reliability = float_decision = NULL;
}

void tcr_ber_curve(tcr_ber_curve_t *curve)
{
    count_t fixed;
    count_t real;

    for (int i = 0; i < TCR_BER_POINTS; i++) {
        curve->snr[i] = SNR_FIRST + SNR_STEP * i;
        measure(curve->snr[i], &fields, &zone, &fixed, &real);
        curve->fixed[i] = rate(&fixed);
        curve->real[i] = rate(&real);
        curve->bits = fixed.bits;
    }
    curve->at_fixed = crossing(curve->snr, curve->fixed, TCR_BER_POINTS);
    curve->at_float = crossing(curve->snr, curve->real, TCR_BER_POINTS);
}

#ifdef TCR_BER_MAIN
int main(int argc, char **argv)
{
    const char *path = argc > 1 ? argv[1] : "dv/tests/cases/zone_d20.hex";
    tcr_ber_curve_t curve;
    count_t fixed;

    if (!tcr_ber_open(path)) {
        fprintf(stderr, "tcr_ber: cannot read zone case %s\n", path);
        return 2;
    }
    printf("zone %s: density %g, delay %d\n", path, zone.density, zone.delay);
    printf("real equalizer %s:", zone.taps_given ? "from the case file" : "designed at the case file's SNR");
    for (int t = 0; t < 10; t++)
        printf(" %.4f", zone.tap[t]);
    printf("\nreal boundaries: %s\n",
           zone.boundaries_given ? "from the case file" : "the zone's Q3.7 filters and thresholds");

    tcr_ber_curve(&curve);
    printf("\n%8s %10s %10s %10s\n", "SNR dB", "bits", "fixed BER", "float BER");
    for (int i = 0; i < TCR_BER_POINTS; i++)
        printf("%8.1f %10lld %10.3e %10.3e\n", curve.snr[i], curve.bits, curve.fixed[i], curve.real[i]);

    double at_fixed = curve.at_fixed;
    double at_float = curve.at_float;
    double gap = at_fixed - at_float;
    printf("\nSNR at BER %.0e: fixed point %.2f dB, floating point %.2f dB, gap %.2f dB (limit 0.20): %s\n",
           TCR_BER_TARGET, at_fixed, at_float, gap, fabs(gap) <= 0.2 ? "PASS" : "FAIL");

    /* error events of the fixed-point detector at its own crossing */
    measure(at_fixed, &fields, &zone, &fixed, NULL);
    long long events = fixed.events[0] + fixed.events[1] + fixed.events[2] + fixed.events[3];
    static const char *label[4] = {"1", "2", "3", "longer"};
    printf("\nerror events at %.2f dB: BER %.2e, %lld events, longest %lld bits; an event ends at %d correct bits\n",
           at_fixed, rate(&fixed), events, fixed.longest, EVENT_GAP);
    printf("%8s %10s %7s %12s %7s\n", "bits", "by length", "share", "by errors", "share");
    for (int n = 0; n < 4; n++)
        printf("%8s %10lld %6.1f%% %12lld %6.1f%%\n", label[n], fixed.events[n],
               events ? 100.0 * (double)fixed.events[n] / (double)events : 0.0, fixed.wrong[n],
               events ? 100.0 * (double)fixed.wrong[n] / (double)events : 0.0);
    double short_share = events ? (double)(events - fixed.events[3]) / (double)events : 0.0;
    double few_share = events ? (double)(events - fixed.wrong[3]) / (double)events : 0.0;
    printf("events 1 to 3 bits long: %.1f%% (%s); events of 1 to 3 bit errors: %.1f%% (%s)\n",
           100.0 * short_share, short_share > 0.5 ? "dominant" : "not dominant", 100.0 * few_share,
           few_share > 0.5 ? "dominant" : "not dominant");
    printf("events that the EDC check of their block detects: %lld of %lld (%.1f%%)\n", fixed.detected, events,
           events ? 100.0 * (double)fixed.detected / (double)events : 0.0);

    tcr_ber_close();
    return isnan(gap) || fabs(gap) > 0.2;
}

#endif

#endif
