#ifndef TCR_GF_H
#define TCR_GF_H

/* GF(2^10) on x^10 + x^3 + 1, alpha = 2. */
#define TCR_GF_SIZE 1024
#define TCR_GF_ORDER 1023

int tcr_gf_mul(int a, int b);
int tcr_gf_pow(int e); /* alpha^e for any integer e */
int tcr_gf_inv(int a); /* a != 0 */
int tcr_gf_log(int a); /* a != 0, 0 to 1022 */

#endif
