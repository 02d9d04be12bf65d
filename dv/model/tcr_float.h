#ifndef TCR_FLOAT_H
#define TCR_FLOAT_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Real-valued receiver of one zone. Equalized samples are in output LSBs and
   the filters act on them directly, largest coefficient 1.0. */
typedef struct {
    double omega;       /* ADC samples per bit */
    double density;
    double design_snr;
    int delay;          /* decision k is the level of track bit k - delay */
    double tap[10];     /* output LSBs per interpolator LSB */
    double q[3][3];
    double thr[2][5];   /* output LSBs */
    double resp[5];
    uint32_t dtab[2];
    int taps_given;     /* read from the case file, else designed here */
    int boundaries_given;
} tcr_float_zone_t;

/* Reads a zone case file into the zone's 32-bit parts and the receiver. The
   receiver takes the real-valued design from these comment lines when
   present, else the equalizer is designed by tcr_float_design_equalizer and
   the boundaries are the zone's own:
     // Real equalizer taps: t0 ... t9
     // Real detector filters: q00 q01 q02 q10 q11 q12 q20 q21 q22
     // Real detector thresholds: thr0 ... thr4  (case 1, case 0 negated)
   Returns 1, or 0 if the file cannot be read. */
int tcr_float_load(const char *path, uint32_t *part, tcr_float_zone_t *zone);

/* Least-squares taps to the zone response on a noiseless track of the
   channel model, loaded with the channel noise at the design SNR, as the
   zone generator designs them. Resets the channel model. */
void tcr_float_design_equalizer(tcr_float_zone_t *zone, int seed);

/* Decisions for track bits 0 to bits - 1 of the rendered channel, with bit b
   interpolated at ADC sample first_bit_sample + b * omega. */
void tcr_float_receive(const tcr_float_zone_t *zone, double first_bit_sample, long long bits,
                       unsigned char *decision);

#ifdef __cplusplus
}
#endif

#endif
