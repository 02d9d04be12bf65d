#ifndef TCR_CODE_H
#define TCR_CODE_H

/* Rate-4/5 modulation code: nibble to 5-bit NRZI codeword, MSB first. */
extern const int tcr_code_word[16];

/* Nibble of a codeword; returns 0 and sets *nibble to 0 for an invalid word. */
int tcr_code_decode(int word, int *nibble);

/* EDC parity word: the smallest codeword that makes both parities even, given
   the NRZ level before it (0 or 1) and the parities so far of the block's even
   and odd positions (positions 0 to 199). */
int tcr_code_parity_word(int level, int even_parity, int odd_parity);

#endif
