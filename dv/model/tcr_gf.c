#include "tcr_gf.h"

static int gf_exp[2 * TCR_GF_ORDER];
static int gf_log[TCR_GF_SIZE];
static int gf_ready;

static void gf_init(void)
{
    int value = 1;
    for (int i = 0; i < TCR_GF_ORDER; i++) {
        gf_exp[i] = value;
        gf_exp[i + TCR_GF_ORDER] = value;
        gf_log[value] = i;
        value <<= 1;
        if (value & TCR_GF_SIZE)
            value ^= 0x409;
    }
    gf_ready = 1;
}

int tcr_gf_mul(int a, int b)
{
    if (!gf_ready)
        gf_init();
    if (a == 0 || b == 0)
        return 0;
    return gf_exp[gf_log[a] + gf_log[b]];
}

int tcr_gf_pow(int e)
{
    if (!gf_ready)
        gf_init();
    e %= TCR_GF_ORDER;
    if (e < 0)
        e += TCR_GF_ORDER;
    return gf_exp[e];
}

int tcr_gf_inv(int a)
{
    if (!gf_ready)
        gf_init();
    return gf_exp[(TCR_GF_ORDER - gf_log[a]) % TCR_GF_ORDER];
}

int tcr_gf_log(int a)
{
    if (!gf_ready)
        gf_init();
    return gf_log[a];
}
