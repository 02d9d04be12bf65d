#ifndef TCR_CHAN_TRACK_H
#define TCR_CHAN_TRACK_H

#ifdef __cplusplus
extern "C" {
#endif

/* Track access for the model's own checks; not imported over DPI. */

long long tcr_chan_track_length(void);
int tcr_chan_track_level(long long bit); /* NRZ level as a bit */

/* Append NRZ levels as given (0 or 1 each). */
long long tcr_chan_add_levels(const unsigned char *levels, int count);

/* ADC value of absolute sample m after tcr_chan_render, -32 to 31. */
int tcr_chan_adc_sample(long long m);

/* Noise standard deviation per ADC sample of the last render, in LSBs. */
double tcr_chan_noise_sigma(void);

#ifdef __cplusplus
}
#endif

#endif
