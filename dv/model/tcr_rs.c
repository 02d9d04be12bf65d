#include "tcr_rs.h"

#include "tcr_gf.h"

static int generator[TCR_RS_PARITY + 1];
static int generator_ready;

const int *tcr_rs_generator(void)
{
    if (!generator_ready) {
        /* product of (x + alpha^i), built with g[0] as the leading term */
        generator[0] = 1;
        for (int i = 1; i <= TCR_RS_PARITY; i++) {
            int root = tcr_gf_pow(i);
            generator[i] = 0;
            for (int d = i; d > 0; d--)
                generator[d] ^= tcr_gf_mul(generator[d - 1], root);
        }
        generator_ready = 1;
    }
    return generator;
}

void tcr_rs_encode(const int *data, int *check)
{
    const int *g = tcr_rs_generator();

    for (int k = 0; k < TCR_RS_PARITY; k++)
        check[k] = 0;
    for (int j = 0; j < TCR_RS_K; j++) {
        int feedback = data[j] ^ check[0];
        for (int k = 0; k < TCR_RS_PARITY - 1; k++)
            check[k] = check[k + 1] ^ tcr_gf_mul(feedback, g[k + 1]);
        check[TCR_RS_PARITY - 1] = tcr_gf_mul(feedback, g[TCR_RS_PARITY]);
    }
}

void tcr_rs_syndromes(const int *word, int *syndrome)
{
    for (int i = 1; i <= TCR_RS_PARITY; i++) {
        int root = tcr_gf_pow(i);
        int sum = 0;
        for (int j = 0; j < TCR_RS_N; j++)
            sum = tcr_gf_mul(sum, root) ^ word[j];
        syndrome[i - 1] = sum;
    }
}
