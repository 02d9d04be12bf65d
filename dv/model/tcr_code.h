#ifndef TCR_CODE_H
#define TCR_CODE_H

/* Rate-4/5 modulation code: nibble to 5-bit NRZI codeword, MSB first. */
extern const int tcr_code_word[16];

/* Nibble of a codeword; returns 0 and sets *nibble to 0 for an invalid word. */
int tcr_code_decode(int word, int *nibble);

/* EDC syndrome of a block: block bits 0 to 199 count as x^(204 - i) modulo
   x^3 + x + 1, and the parity word's bits 200 to 204 as the fixed columns
   6, 3, 1, 4, 6. tcr_code_edc_step adds one of bits 0 to 199, in order, to the
   syndrome of the earlier ones. */
int tcr_code_edc_step(int syndrome, int level);

/* Syndrome of a whole block from the syndrome of bits 0 to 199 and the NRZ
   levels of the parity word (bit 4 of levels is block bit 200). */
int tcr_code_edc_final(int syndrome, int levels);

/* EDC parity word: the smallest codeword that gives a zero block syndrome,
   given the NRZ level before it (0 or 1) and the syndrome of bits 0 to 199. */
int tcr_code_parity_word(int level, int syndrome);

#endif
