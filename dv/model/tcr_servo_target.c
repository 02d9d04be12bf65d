/* Every model C file is linked into the simulator and the self-tests, so the
   program is compiled only with TCR_SERVO_TARGET_MAIN defined. */
#ifdef TCR_SERVO_TARGET_MAIN

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "tcr_servo_model.h"
#include "tcr_servo_regs.h"

#define WEDGES 2000
#define TARGET 0.999
#define TARGET_BER 1e-3
#define PPM_RANGE 1000.0

/* FORMAT AND SETTINGS */
#define SPC 8
#define PRE 112
#define PAD 16
#define BURST 32
#define GAP 8
#define SAM_PATTERN 0xF1A4u
#define WEDGE_COUNT 0 /* 1,024 */
#define QUAL_THR 8000
#define QUAL_COUNT 4
#define SAM_ERRORS 1
#define SAM_SEARCH 80
#define SAM_TOL 128
#define MISS_LIMIT 3
#define SEARCH_LIMIT 1024
#define GATE_LEAD 2048
#define PERIOD 32000
#define LEAD_MIN 16 /* random cells between the gate's rise and the preamble */
#define LEAD_SPAN 64

/* PORT TIMING */
#define GRID_LATENCY 24
#define SAM_LATENCY 8
#define RESULT_LATENCY 48
#define RESTART_LOW 4
#define RESET_CLOCKS 4
#define TAIL_CLOCKS 64

enum { HIT, NO_SAM, WRONG_BIT, KINDS };
static const char *kind_name[KINDS] = {"found at the exact bit", "no SAM found", "SAM at a wrong bit"};

typedef struct {
    int seed;
    double phase;
    double ppm;
    double offtrack;
    int track;
    int wedge;
    int lead;
} draw_t;

typedef struct {
    int kind;
    int sam_found;     /* evt_sam_found pulses */
    int valid;
    int found;
    int parity_err;
    uint32_t track;
    uint32_t wedge;
    long long offset;  /* srv_anchor against the true anchor, samples */
} outcome_t;

static uint64_t mix64(uint64_t z)
{
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
}

static double uniform(uint64_t key, int index)
{
    return (double)(mix64(key + (uint64_t)index) >> 11) / 9007199254740992.0;
}

/* Field limits at the programmed samples per cell */
static int limits_hold(void)
{
    double s = SPC;
    int ok = 1;
    if (PRE < 16 * (QUAL_COUNT + 1) + (int)ceil(8.0 * GRID_LATENCY / s) + 2)
        ok = 0;
    if (GATE_LEAD < s * (PRE + 31) + SAM_TOL + 8)
        ok = 0;
    if (s * (65 + PAD) < SAM_TOL + 16 + 8 * (SAM_LATENCY + 2))
        ok = 0;
    if (63 + PAD + 4 * BURST + 3 * GAP > 2000)
        ok = 0;
    if (SAM_SEARCH < PRE / 2 + 16)
        ok = 0;
    if (SAM_TOL < MISS_LIMIT * (int)ceil(1e-3 * PERIOD) + 2)
        ok = 0;
    if (PERIOD <= s * (PRE + 32 + 62 + PAD + 4 * BURST + 3 * GAP) + GATE_LEAD + 8 * (RESULT_LATENCY + RESTART_LOW))
        ok = 0;
    return ok && PRE % 4 == 0 && BURST % 4 == 0;
}

static draw_t draw(int seed)
{
    uint64_t key = mix64((uint64_t)(uint32_t)seed ^ 0x7365727620746774ull);
    draw_t d;
    d.seed = seed;
    d.phase = uniform(key, 0);
    d.ppm = (2.0 * uniform(key, 1) - 1.0) * PPM_RANGE;
    d.offtrack = uniform(key, 2) - 0.5;
    d.track = (int)(uniform(key, 3) * (1 << 20));
    d.wedge = (int)(uniform(key, 4) * 1024);
    d.lead = LEAD_MIN + (int)(uniform(key, 5) * LEAD_SPAN);
    return d;
}

/* BENCH */
static void clock_write(unsigned addr, uint32_t data)
{
    tcr_sv_twin_clock(tcr_sv_chan_next(), 0, 1, 1, (int)addr, data, 0xF);
}

static outcome_t run_wedge(const draw_t *d, double snr)
{
    static const struct {
        unsigned addr;
        uint32_t data;
    } setup[] = {
        {TCR_SERVO_ZONE_FREQ(0), 1u << 21},
        {TCR_SERVO_ZONE_PERIOD(0), (uint32_t)PERIOD << 8},
        {TCR_SERVO_FORMAT, PAD << TCR_SERVO_PAD_SHIFT | BURST << TCR_SERVO_BURST_SHIFT | GAP << TCR_SERVO_GAP_SHIFT},
        {TCR_SERVO_SAM, SAM_PATTERN << TCR_SERVO_SAM_PATTERN_SHIFT | WEDGE_COUNT << TCR_SERVO_WEDGE_COUNT_SHIFT},
        {TCR_SERVO_QUAL, QUAL_THR << TCR_SERVO_QUAL_THR_SHIFT | QUAL_COUNT << TCR_SERVO_QUAL_COUNT_SHIFT |
                             SAM_ERRORS << TCR_SERVO_SAM_ERRORS_SHIFT | (uint32_t)SAM_SEARCH << TCR_SERVO_SAM_SEARCH_SHIFT},
        {TCR_SERVO_WINDOW, SAM_TOL << TCR_SERVO_SAM_TOL_SHIFT | MISS_LIMIT << TCR_SERVO_MISS_LIMIT_SHIFT |
                               (uint32_t)SEARCH_LIMIT << TCR_SERVO_SEARCH_LIMIT_SHIFT},
        {TCR_SERVO_GATE_LEAD, GATE_LEAD},
        {TCR_SERVO_CTRL, TCR_SERVO_CTRL_ENABLE},
    };
    const int writes = (int)(sizeof setup / sizeof setup[0]);
    outcome_t out;
    memset(&out, 0, sizeof out);

    /* the gate rises RESTART_LOW + 1 clocks after the enable */
    tcr_sv_chan_start(SPC, d->ppm, d->phase, snr, d->seed, PRE, PAD, BURST, GAP, SAM_PATTERN);
    double rise_cell = d->phase + 8.0 * (writes + RESTART_LOW) * (1.0 + d->ppm * 1e-6) / SPC;
    double start = ceil(rise_cell) + d->lead;
    tcr_sv_chan_wedge(start, d->track, d->wedge, d->offtrack, 0, 0);
    double end = start + PRE + 32 + 62 + PAD + 4 * BURST + 3 * GAP;
    long long last = (long long)(tcr_sv_chan_sample_of_cell(end) / 8.0) + RESULT_LATENCY + TAIL_CLOCKS;
    long long truth = (long long)ceil(tcr_sv_chan_sample_of_cell(tcr_sv_chan_sam_cell(start)));

    for (int i = 0; i < RESET_CLOCKS; i++)
        tcr_sv_twin_reset();
    for (int i = 0; i < writes; i++)
        clock_write(setup[i].addr, setup[i].data);
    for (long long c = writes; c < last && !out.valid; c++) {
        tcr_sv_twin_clock(tcr_sv_chan_next(), 0, 0, 0, 0, 0, 0);
        out.sam_found += (int)tcr_sv_twin_out(TCR_SV_EVT_SAM_FOUND);
        if (!tcr_sv_twin_out(TCR_SV_VALID))
            continue;
        out.valid = 1;
        out.found = (int)tcr_sv_twin_out(TCR_SV_FOUND);
        out.parity_err = (int)tcr_sv_twin_out(TCR_SV_PARITY_ERR);
        out.track = tcr_sv_twin_out(TCR_SV_TRACK);
        out.wedge = tcr_sv_twin_out(TCR_SV_WEDGE);
        out.offset = (long long)(int32_t)(tcr_sv_twin_out(TCR_SV_ANCHOR) - (uint32_t)truth);
    }

    if (!out.valid || !out.found)
        out.kind = NO_SAM;
    else if (llabs(out.offset) >= SPC)
        out.kind = WRONG_BIT;
    else
        out.kind = HIT;
    return out;
}

int main(int argc, char **argv)
{
    int count = WEDGES;
    int base_seed = 1;
    double snr = NAN;

    setvbuf(stdout, NULL, _IOLBF, 0);
    for (int a = 1; a < argc; a++) {
        if (!strncmp(argv[a], "wedges=", 7))
            count = atoi(argv[a] + 7);
        else if (!strncmp(argv[a], "seed=", 5))
            base_seed = atoi(argv[a] + 5);
        else if (!strncmp(argv[a], "snr=", 4))
            snr = atof(argv[a] + 4);
        else {
            fprintf(stderr, "tcr_servo_target: unknown argument %s\n", argv[a]);
            return 2;
        }
    }
    if (!limits_hold()) {
        fprintf(stderr, "tcr_servo_target: the settings break the field limits\n");
        return 2;
    }

    double ber_snr = tcr_sv_float_biphase_snr(TARGET_BER, SPC);
    if (!isfinite(ber_snr)) {
        fprintf(stderr, "tcr_servo_target: no SNR of biphase BER %g found\n", TARGET_BER);
        return 2;
    }
    if (isnan(snr))
        snr = ber_snr;
    printf("Biphase BER %g at %.3f dB (float, %d samples a cell)\n", TARGET_BER, ber_snr, SPC);
    printf("Running %d wedges at %.3f dB: SEARCH, PRE %d, PAD %d, BURST %d, GAP %d, QUAL_THR %d, QUAL_COUNT %d, "
           "SAM_ERRORS %d, ppm within +-%.0f, off-track within +-0.5\n",
           count, snr, PRE, PAD, BURST, GAP, QUAL_THR, QUAL_COUNT, SAM_ERRORS, PPM_RANGE);

    int tally[KINDS] = {0};
    int decoded = 0;
    for (int k = 0; k < count; k++) {
        draw_t d = draw(base_seed + k);
        outcome_t out = run_wedge(&d, snr);
        tally[out.kind]++;
        if (out.kind == HIT) {
            decoded += !out.parity_err && out.track == (uint32_t)d.track && out.wedge == (uint32_t)d.wedge;
            continue;
        }
        printf("MISS seed %d phase %.4f ppm %+.1f offtrack %+.3f lead %d: %s", d.seed, d.phase, d.ppm,
               d.offtrack, d.lead, kind_name[out.kind]);
        if (out.kind == WRONG_BIT)
            printf(", anchor %+lld samples (%+.2f bits)", out.offset, out.offset / (2.0 * SPC));
        else if (out.valid)
            printf(", result without a SAM");
        else if (out.sam_found)
            printf(", %d SAM found events and no result", out.sam_found);
        printf("\n");
    }

    double rate = count ? (double)tally[HIT] / count : 0.0;
    printf("SNR %.3f dB: %d of %d wedges found at the exact bit, %.2f%% against a target of %.1f%%, %s\n", snr,
           tally[HIT], count, 100.0 * rate, 100.0 * TARGET, rate >= TARGET ? "met" : "MISSED");
    for (int kind = 1; kind < KINDS; kind++)
        if (tally[kind])
            printf("  %s: %d\n", kind_name[kind], tally[kind]);
    printf("Track, wedge and parity right in %d of %d wedges found at the exact bit\n", decoded, tally[HIT]);
    return 0;
}

#endif
