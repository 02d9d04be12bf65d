#ifndef TCR_RETRY_MODEL_H
#define TCR_RETRY_MODEL_H

/*
 * Sector sources and the retry decoder's reference model, imported by the
 * retry decoder's testbenches over DPI. A sector is a handle that holds the
 * written user bytes, the written symbols and a received soft symbol stream.
 */

#ifdef __cplusplus
extern "C" {
#endif

#define TCR_RM_SECTORS 64

/* SECTORS */

/* Random user data from seed, with its CRC and check symbols. Every symbol is
   received as written, with score 15 and no candidate flag. Returns the
   handle, or -1 when every handle is in use. */
int tcr_rm_sector_clean(int seed);

/* Random user data from seed, written and read through the channel model at
   snr_db with the bit-exact detector chain. Values, scores and candidate flags
   are those the read channel's modulation decoder gives with ERASE_CFG at its
   reset value. */
int tcr_rm_sector_read(int seed, double snr_db);

void tcr_rm_sector_free(int h);

/* Received symbol p (0 to 3,439) packed as {cand[14], score[13:10],
   value[9:0]}. */
int tcr_rm_get_sym(int h, int p);
void tcr_rm_set_sym(int h, int p, int packed);

int tcr_rm_written_byte(int h, int i); /* user byte i, 0 to 4,095 */
int tcr_rm_written_sym(int h, int p);  /* symbol p as written */

/* The read channel's own decode of the received symbols with its erasure
   rule at this cap: 1 if the channel fails the sector. */
int tcr_rm_channel_fail(int h, int cap);

/* DECODE */

/* Decodes sector h as the retry decoder does, with the sector's cap and the
   configuration taken at its first symbol: margin and window as the
   RETRY_CFG fields, count as TRIAL_COUNT, table_k bits [6i+5:6i] and
   table_suspect bit i as TRIAL entry i. Results stay with the handle. */
void tcr_rm_decode(int h, int cap, int margin, int window, int count,
                   long long table_k, int table_suspect);

int tcr_rm_out_byte(int h, int i); /* delivered user byte i */
int tcr_rm_fail(int h);
int tcr_rm_corrected(int h);
int tcr_rm_k_total(int h);
int tcr_rm_iterations(int h);
int tcr_rm_trials(int h);
int tcr_rm_recovered(int h); /* no fail and a table trial accepted */

/* Every trial of later decodes on standard output, when on is nonzero. */
void tcr_rm_trace(int on);

#ifdef __cplusplus
}
#endif

#endif
