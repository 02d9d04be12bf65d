#include "tcr_rs.h"

#include <string.h>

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

/* DECODER */
#define POLY_SIZE (2 * TCR_RS_PARITY + 2)

static int poly_eval(const int *poly, int degree, int x)
{
    int sum = 0;
    for (int i = degree; i >= 0; i--)
        sum = tcr_gf_mul(sum, x) ^ poly[i];
    return sum;
}

static int poly_degree(const int *poly)
{
    int degree = POLY_SIZE - 1;
    while (degree > 0 && poly[degree] == 0)
        degree--;
    return degree;
}

int tcr_rs_decode(int *word, const int *erasure, int count)
{
    int syndrome[TCR_RS_PARITY];
    int lambda[POLY_SIZE] = {1};
    int previous[POLY_SIZE] = {1};
    int omega[TCR_RS_PARITY] = {0};
    int value[TCR_RS_N];
    int length = count;
    int roots = 0;
    int changed = 0;

    if (count < 0 || count > TCR_RS_PARITY)
        return -1;
    for (int a = 0; a < count; a++) {
        if (erasure[a] < 0 || erasure[a] >= TCR_RS_N)
            return -1;
        for (int b = 0; b < a; b++)
            if (erasure[a] == erasure[b])
                return -1;
    }

    tcr_rs_syndromes(word, syndrome);

    /* erasure locator, coefficient i of x^i */
    for (int a = 0; a < count; a++) {
        int locator = tcr_gf_pow(TCR_RS_N - 1 - erasure[a]);
        for (int i = a + 1; i > 0; i--)
            lambda[i] ^= tcr_gf_mul(lambda[i - 1], locator);
    }
    memcpy(previous, lambda, sizeof previous);

    /* Berlekamp-Massey, steps count + 1 to 40 */
    for (int r = count + 1; r <= TCR_RS_PARITY; r++) {
        int discrepancy = 0;
        for (int i = 0; i < r; i++)
            discrepancy ^= tcr_gf_mul(lambda[i], syndrome[r - 1 - i]);

        int shifted[POLY_SIZE];
        shifted[0] = 0;
        memcpy(shifted + 1, previous, (POLY_SIZE - 1) * sizeof *shifted);

        if (discrepancy == 0) {
            memcpy(previous, shifted, sizeof previous);
            continue;
        }
        int next[POLY_SIZE];
        for (int i = 0; i < POLY_SIZE; i++)
            next[i] = lambda[i] ^ tcr_gf_mul(discrepancy, shifted[i]);
        if (2 * length <= r - 1 + count) {
            int inverse = tcr_gf_inv(discrepancy);
            for (int i = 0; i < POLY_SIZE; i++)
                previous[i] = tcr_gf_mul(inverse, lambda[i]);
            length = r - length + count;
        } else {
            memcpy(previous, shifted, sizeof previous);
        }
        memcpy(lambda, next, sizeof lambda);
    }

    int degree = poly_degree(lambda);
    if (2 * degree - count > TCR_RS_PARITY)
        return -1;

    /* evaluator */
    for (int i = 0; i < TCR_RS_PARITY; i++)
        for (int k = 0; k <= i && k <= degree; k++)
            omega[i] ^= tcr_gf_mul(syndrome[i - k], lambda[k]);

    /* roots over positions 0 to 859 and their values */
    for (int n = 0; n < TCR_RS_N; n++) {
        int x = tcr_gf_pow(-n);
        value[TCR_RS_N - 1 - n] = 0;
        if (poly_eval(lambda, degree, x) != 0)
            continue;

        int derivative = 0;
        for (int i = degree - (degree % 2 == 0); i >= 1; i -= 2)
            derivative = tcr_gf_mul(derivative, tcr_gf_mul(x, x)) ^ lambda[i];
        if (derivative == 0)
            return -1;
        int error = tcr_gf_mul(poly_eval(omega, TCR_RS_PARITY - 1, x), tcr_gf_inv(derivative));
        value[TCR_RS_N - 1 - n] = error;
        roots++;
        changed += error != 0;
    }
    if (roots != degree)
        return -1;

    for (int j = 0; j < TCR_RS_N; j++)
        word[j] ^= value[j];
    return changed;
}
