#ifndef TCR_SERVO_MODEL_H
#define TCR_SERVO_MODEL_H

/*
 * Servo writer and readback channel, floating-point demodulator and the
 * bit-exact clock twin of the servo demodulator, imported by the servo
 * testbench over DPI. There is one channel and one twin per process.
 */

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* CHANNEL */

/* Starts a new surface and readback. spc is the programmed samples per cell
   (4 to 16), ppm the actual cell rate's offset from it (an actual cell lasts
   spc / (1 + ppm * 1e-6) samples), phase the cell position of sample 0 in
   cells (0 to 1), snr_db the readback SNR as the model defines it, and seed
   the noise and data seed. Format values in cells. Data fields between
   wedges are random. */
void tcr_sv_chan_start(double spc, double ppm, double phase, double snr_db, int seed, int pre,
                       int pad, int burst, int gap, int sam_pattern);

/* Schedules a wedge whose first preamble cell starts at the cell position
   start_cell. offtrack is the head position in tracks against the track
   centre. Flags: bit 0 plants sam_errors bit errors in the SAM, bit 1 flips
   the parity bit, bit 2 writes no bursts (DC erase), bit 3 writes no
   preamble and no SAM. Wedges must be scheduled in order and ahead of the
   samples that read them. */
void tcr_sv_chan_wedge(double start_cell, int track, int wedge, double offtrack, int flags,
                       int sam_errors);

/* Sample time at which the readback reaches a cell position, as a real
   sample count. */
double tcr_sv_chan_sample_of_cell(double cell);

/* Cell position of the SAM's last mid-bit of a wedge that starts at
   start_cell. */
double tcr_sv_chan_sam_cell(double start_cell);

/* Changes the samples per cell from the next sample on, as a retuned ADC
   clock does at a zone change. The cell position is continuous. */
void tcr_sv_chan_retune(double spc);

/* The next clock's eight samples, packed as adc_data (sample i in bits
   [6i+5:6i]). */
uint64_t tcr_sv_chan_next(void);

/* Written level (+1 or -1) of the cell that holds a cell position. */
int tcr_sv_chan_level(double cell);

/* Floating-point demodulation of the last wedge read: burst amplitudes of
   the noiseless readback and the normalized PES from them. */
double tcr_sv_float_pes_n(double offtrack);
double tcr_sv_float_pes_q(double offtrack);

/* Amplitude of the 2T fundamental of burst 0 to 3 (A to D) in ADC LSBs, over
   the burst's window in the noiseless readback of the last wedge read with
   the head at offtrack. */
double tcr_sv_float_burst(int burst, double offtrack);

/* Bit error rate of biphase decisions (sign of the sum of the samples
   within half a cell of the mid-bit) with ideal timing and no ADC, over
   random data at spc samples per cell, and the SNR at which it equals ber
   (NaN if that lies outside -10 to 40 dB). */
double tcr_sv_float_biphase_ber(double snr_db, double spc);
double tcr_sv_float_biphase_snr(double ber, double spc);

/* TWIN */

/* One clock with rst_n low. */
void tcr_sv_twin_reset(void);

/* One clock with rst_n high: the samples and zone_sel of the clock, and the
   APB access that completes in it (access: psel and penable high, pwrite as
   write). The outputs of this clock are then read with tcr_sv_twin_out. */
void tcr_sv_twin_clock(uint64_t adc, int zone_sel, int access, int write, int addr,
                       uint32_t wdata, int strb);

enum tcr_sv_field {
  TCR_SV_GATE,
  TCR_SV_VALID,
  TCR_SV_FOUND,
  TCR_SV_COASTED,
  TCR_SV_LOST,
  TCR_SV_ZONE_CHANGE,
  TCR_SV_RESTART,
  TCR_SV_PARITY_ERR,
  TCR_SV_WEDGE_MISMATCH,
  TCR_SV_ZERO_DEN,
  TCR_SV_MODE,
  TCR_SV_ZONE,
  TCR_SV_TRACK,
  TCR_SV_WEDGE,
  TCR_SV_REL_MIN,
  TCR_SV_A,
  TCR_SV_B,
  TCR_SV_C,
  TCR_SV_D,
  TCR_SV_N,
  TCR_SV_Q,
  TCR_SV_PES_N,
  TCR_SV_PES_Q,
  TCR_SV_ANCHOR,
  TCR_SV_INTERVAL,
  TCR_SV_EVT_SAM_FOUND,
  TCR_SV_EVT_RESULT,
  TCR_SV_EVT_MISS,
  TCR_SV_EVT_LOST,
  TCR_SV_EVT_SEARCH_TIMEOUT,
  TCR_SV_EVT_LATE_GATE,
  TCR_SV_EVT_ZONE_CHANGE,
  TCR_SV_PRDATA,
  TCR_SV_PSLVERR,
  /* state for directed tests, not ports */
  TCR_SV_STATE_MODE,
  TCR_SV_STATE_PRED_LO,  /* floor(P) bits [31:0] */
  TCR_SV_STATE_PRED_HI,  /* floor(P) bits [39:32] */
  TCR_SV_STATE_CLOCK_LO, /* clock number of this clock, bits [31:0] */
  TCR_SV_FIELDS
};

/* A field of the clock's outputs, as the port's bits (N, Q, PES as two's
   complement in the port width). */
uint32_t tcr_sv_twin_out(int field);

#ifdef __cplusplus
}
#endif

#endif
