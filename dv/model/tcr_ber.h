#ifndef TCR_BER_H
#define TCR_BER_H

/* Detector BER of the bit-exact chain and of the floating-point receiver on
   one fixed track of back-to-back sectors, shared by make ber and make
   sync-target so that both find the same SNR of BER 1e-3. */

#define TCR_BER_TARGET 1e-3
#define TCR_BER_POINTS 9

typedef struct {
    double snr[TCR_BER_POINTS];
    double fixed[TCR_BER_POINTS];
    double real[TCR_BER_POINTS];
    long long bits;
    double at_fixed; /* SNR of the target BER, NAN if not crossed */
    double at_float;
} tcr_ber_curve_t;

/* Loads the zone case and writes the track. Returns 0 if the file cannot be read. */
int tcr_ber_open(const char *path);
void tcr_ber_close(void);

/* Both receivers over the SNR points and the crossings of the target BER. */
void tcr_ber_curve(tcr_ber_curve_t *curve);

#endif
