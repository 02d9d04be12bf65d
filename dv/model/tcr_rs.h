#ifndef TCR_RS_H
#define TCR_RS_H

#ifdef __cplusplus
extern "C" {
#endif

/* One interleave of the RS(860, 820) code over GF(2^10), roots alpha^1 to
   alpha^40. Symbol j of a word is the coefficient of x^(859 - j). */
#define TCR_RS_N 860
#define TCR_RS_K 820
#define TCR_RS_PARITY 40

/* g[i] is the coefficient of x^(40 - i), so g[0] is 1. */
const int *tcr_rs_generator(void);

/* check[k] is the coefficient of x^(39 - k) of m(x) mod g(x). */
void tcr_rs_encode(const int *data, int *check);

/* syndrome[i - 1] = r(alpha^i), i = 1 to 40. */
void tcr_rs_syndromes(const int *word, int *syndrome);

/* Error-and-erasure decoding in place, with erasure[0 .. count - 1] holding
   symbol indices j. Returns the number of symbols changed, or -1 when the
   word fails, in which case it is left as received. */
int tcr_rs_decode(int *word, const int *erasure, int count);

#ifdef __cplusplus
}
#endif

#endif
