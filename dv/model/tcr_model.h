#ifndef TCR_MODEL_H
#define TCR_MODEL_H

/*
 * Functions of the C reference model imported by the testbench over DPI.
 * tcr_chan_* write sectors and render the ADC stream; tcr_twin_* predict the
 * block's outputs from what is driven on its ports.
 */

#ifdef __cplusplus
extern "C" {
#endif

/* WRITER AND CHANNEL */

/* Empty track, new random stream. */
void tcr_chan_reset(int seed);

/* Lorentzian channel: snr_db of 100 or more turns the noise off. density is
   PW50 over the bit period. fe_gain scales the read-back signal and fe_dc is
   added before the ADC, in ADC LSBs. */
void tcr_chan_set_channel(double snr_db, double density, double fe_gain, double fe_dc);

/* Nominal ADC samples per bit and the bit rate's offset from it in ppm. */
void tcr_chan_set_rate(double omega, double ppm);

/* Append random NRZ bits; returns the track bit index of the first one. */
long long tcr_chan_add_gap(int bits);
/* The same with no three transitions in a row. */
long long tcr_chan_add_mtr_gap(int bits);

/* Append bits that hold the last level, with no transition; returns the track
   bit index of the first one. */
long long tcr_chan_add_run(int bits);

/* Append preamble, mark and data field of a sector with user data drawn from
   data_seed; returns the sector id, counting from 0. */
int tcr_chan_add_sector(int preamble_bits, int data_seed);

/* Faults applied to an added sector before it is rendered. */
void tcr_chan_corrupt_symbol(int sector, int p, int xor_value); /* disk symbol p */
void tcr_chan_corrupt_mark(int sector, int bits);               /* flip NRZI bits */
void tcr_chan_set_codeword(int sector, int index, int word);    /* raw 5-bit word */
/* Block 0 to 214 written with a valid parity word that fails its EDC check. */
void tcr_chan_fail_edc(int sector, int block);
/* Gaussian noise of sigma ADC LSBs added to the samples of track bits first_bit
   to first_bit + bits - 1, on top of the channel noise (at most 16 bursts). */
void tcr_chan_add_burst(long long first_bit, int bits, double sigma);
void tcr_chan_flip_level(int sector, int bit);                  /* field bit, after the parity words */

/* Track bits first_bit to first_bit + bits - 1 written as the 2T pattern,
   NRZ 1100 from first_bit, after every fault on the sectors they hold. */
void tcr_chan_write_2t(long long first_bit, int bits);

/* Flips the last level of the first block from from_block on whose flip keeps
   the MTR rule and turns the next block's first codeword into another valid
   one; returns the block, or -1 if none qualifies. */
int tcr_chan_flip_block_end(int sector, int from_block);

/* Fix the track: bit 0's centre lies at absolute ADC sample first_bit_sample.
   Absolute sample m is lane m mod 8 of ADC word m div 8. */
void tcr_chan_render(double first_bit_sample);

/* ADC word at absolute word index, sample i in bits [6i+5:6i]. */
long long tcr_chan_adc_word(long long word);

/* Track bit index of a sector's landmark: 0 first preamble bit, 1 first mark
   bit, 2 first data bit, 3 last data bit. */
long long tcr_chan_sector_bit(int sector, int which);

/* Absolute ADC sample position of a track bit's centre. */
double tcr_chan_bit_sample(long long track_bit);

/* Written user byte i (0 to 4,095), CRC and disk symbol p (0 to 3,439). */
int tcr_chan_user_byte(int sector, int i);
unsigned int tcr_chan_crc(int sector);
int tcr_chan_disk_symbol(int sector, int p);

/* BIT-EXACT TWIN */

/* Back to the state after reset. */
void tcr_twin_reset(void);

/* One clock cycle of port activity, given as seen in the cycle: rst_n, the ADC
   word, read_gate, zone_sel, an APB write that completes in this cycle
   (apb_write set, with its address, data and strobes, and pslverr as seen),
   whether a tlast beat is accepted in this cycle, and whether evt_sync_found
   is high in this cycle (slot ownership is decided in that cycle). */
void tcr_twin_cycle(int rst_n, long long adc_word, int read_gate, int zone_sel, int apb_write,
                    int paddr, unsigned int pwdata, int pstrb, int pslverr, int tlast_accepted,
                    int sync_found_seen);

/* Predicted sectors, oldest first. pending gives how many are ready; pop
   removes the oldest. A sector is ready once its data field has been framed. */
int tcr_twin_pending(void);
void tcr_twin_pop(void);
/* First-beat cycle: c(k_last) + L, or the cycle after the previous sector's
   tlast acceptance if that came later and has been passed in already. */
long long tcr_twin_first_beat_cycle(void);
int tcr_twin_byte(int i);                  /* predicted output byte i */
int tcr_twin_fail(void);
int tcr_twin_corrected(void);
int tcr_twin_erasures(void);
int tcr_twin_seq(void);
/* Erasure list of the oldest sector per interleave (0 to 3): its length and
   its entries as indices j (0 to 859) in ascending order, -1 out of range. */
int tcr_twin_erasure_count(int interleave);
int tcr_twin_erasure_index(int interleave, int entry);
int tcr_twin_interleave_fail(int interleave); /* 1 if the interleave failed */
/* EDC result of block 0 to 214 (1 failed) and disk symbol p as decoded before
   the RS decoder, of the oldest sector; -1 out of range. */
int tcr_twin_edc_failed(int block);
int tcr_twin_received_symbol(int p);
/* Score and candidate flag of disk symbol p as the modulation decoder hands
   it to the RS decoder, of the oldest sector; -1 out of range. */
int tcr_twin_symbol_score(int p);
int tcr_twin_symbol_candidate(int p);
/* ERASE_CFG of the oldest sector, as it stood when the sector's evt_sync_found
   was high (a write completing in that cycle is not seen). */
int tcr_twin_erase_cfg(void);
int tcr_twin_overrun_before(void);
long long tcr_twin_first_bit(void); /* D, bit index of the read */

/* Events predicted since the last reset: 0 sync found, 1 sync timeout,
   2 sector end, 3 abort, 4 overrun, 5 zone error. */
int tcr_twin_event_count(int kind);

/* Model self-checks: 0 pslverr seen unlike the prediction, 1 internal errors,
   2 tlast with no sector in a slot. */
long long tcr_twin_debug_count(int kind);

/* Cycle numbering: the twin counts calls of tcr_twin_cycle from 0. */
long long tcr_twin_cycle_count(void);

/* Status registers as they read now: SYNC_POS, LOOP_FREQ, EQ_GAIN, EQ_DC and
   EQ_TAP t (signed values). */
long long tcr_twin_sync_pos(void);
long long tcr_twin_loop_freq(void);
int tcr_twin_eq_gain(void);
int tcr_twin_eq_dc(void);
int tcr_twin_eq_tap(int t);

/* 1 unless the last read ended with timing errors due in ADC words after its
   last one, which are never applied. */
int tcr_twin_loop_settled(void);

/* Last-tap cycle c(k) of read bit k of the read in progress: known for the
   latest 64 bits and for the bits of the next four ADC words (if LOOP_CFG is
   not written meanwhile), -1 otherwise. */
long long tcr_twin_bit_cycle(long long bit);

/* Sectors by mark count since reset (sts_seq before the wrap): D, the absolute
   ADC sample at which bit D was interpolated, and c(k_last) once framed (-1
   while unknown). */
long long tcr_twin_sector_first_bit(int mark);
double tcr_twin_sector_first_sample(int mark);
long long tcr_twin_sector_last_tap(int mark);

/* c(k_last) of the oldest predicted sector. */
long long tcr_twin_last_tap_cycle(void);

#ifdef __cplusplus
}
#endif

#endif
