/* Only make retry-gain-model compiles this program. */
#ifdef TCR_RETRY_GAIN_MAIN

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <sys/wait.h>
#include <unistd.h>

#include "tcr_retry_model.h"

#define USER_BYTES 4096
#define CAP 40
#define SEED_BASE 100000
#define WORKERS_MAX 64
#define POINTS_MAX 8
#define K_CAND 63

typedef struct {
    const char *name;
    int margin;
    int window;
    int count;
    int k[8];
    int suspect[8];
} table_t;

/* CANDIDATE TABLES */
static const table_t tables[] = {
    {"trial 0 alone", 2, 0, 0, {0}, {0}},
    {"plain 36 30 24 18", 2, 0, 4, {36, 30, 24, 18}, {0}},
    {"plain 32 24 16 12 8 4 2 0", 2, 0, 8, {32, 24, 16, 12, 8, 4, 2, 0}, {0}},
    {"default, window 0", 2, 0, 8, {32, 24, 16, 8, 0, 36, 20, 8}, {0, 0, 0, 0, 0, 1, 1, 1}},
    {"default", 2, 1, 8, {32, 24, 16, 8, 0, 36, 20, 8}, {0, 0, 0, 0, 0, 1, 1, 1}},
    {"default, window 2", 2, 2, 8, {32, 24, 16, 8, 0, 36, 20, 8}, {0, 0, 0, 0, 0, 1, 1, 1}},
    {"default, window 3", 2, 3, 8, {32, 24, 16, 8, 0, 36, 20, 8}, {0, 0, 0, 0, 0, 1, 1, 1}},
    {"default, margin 3", 3, 1, 8, {32, 24, 16, 8, 0, 36, 20, 8}, {0, 0, 0, 0, 0, 1, 1, 1}},
    {"default, margin 4", 4, 1, 8, {32, 24, 16, 8, 0, 36, 20, 8}, {0, 0, 0, 0, 0, 1, 1, 1}},
    {"p 30 20 10 0, s 36 28 18 8", 2, 1, 8, {30, 20, 10, 0, 36, 28, 18, 8}, {0, 0, 0, 0, 1, 1, 1, 1}},
    {"p 36 24 16 8 0, s 36 24 12", 2, 1, 8, {36, 24, 16, 8, 0, 36, 24, 12}, {0, 0, 0, 0, 0, 1, 1, 1}},
    {"p and s 36 30 24 18", 2, 1, 8, {36, 36, 30, 30, 24, 24, 18, 18}, {0, 1, 0, 1, 0, 1, 0, 1}},
    {"p 36 30 24, s 36 30 20", 4, 1, 6, {36, 36, 30, 30, 24, 20}, {0, 1, 0, 1, 0, 1}},
};
#define TABLES ((int)(sizeof tables / sizeof tables[0]))

typedef struct {
    long long channel; /* tcr_rm_channel_fail */
    long long failed;
    long long wrong; /* delivered without fail but unlike the written data */
    long long trials;
    long long worst;
    long long iterations;
} tally_t;

static void decode_with(int h, const table_t *t)
{
    long long k = 0;
    int suspect = 0;
    for (int e = 0; e < t->count; e++) {
        k |= (long long)t->k[e] << (6 * e);
        suspect |= t->suspect[e] << e;
    }
    tcr_rm_decode(h, CAP, t->margin, t->window, t->count, k, suspect);
}

static int delivered_wrong(int h)
{
    if (tcr_rm_fail(h))
        return 0;
    for (int i = 0; i < USER_BYTES; i++)
        if (tcr_rm_out_byte(h, i) != tcr_rm_written_byte(h, i))
            return 1;
    return 0;
}

/* Sectors worker, worker + workers, ... of one SNR point */
static void measure(double snr, int sectors, int worker, int workers, tally_t *tally)
{
    memset(tally, 0, TABLES * sizeof *tally);
    for (int s = worker; s < sectors; s += workers) {
        int h = tcr_rm_sector_read(SEED_BASE + s, snr);
        tally[0].channel += tcr_rm_channel_fail(h, CAP);
        for (int t = 0; t < TABLES; t++) {
            decode_with(h, &tables[t]);
            tally[t].failed += tcr_rm_fail(h);
            tally[t].wrong += delivered_wrong(h);
            tally[t].trials += tcr_rm_trials(h);
            tally[t].iterations += tcr_rm_iterations(h);
            if (tcr_rm_trials(h) > tally[t].worst)
                tally[t].worst = tcr_rm_trials(h);
        }
        tcr_rm_sector_free(h);
    }
}

int main(int argc, char **argv)
{
    int sectors = argc > 1 ? atoi(argv[1]) : 1000;
    int workers = argc > 2 ? atoi(argv[2]) : 8;
    double snr[POINTS_MAX];
    int points = 0;
    static tally_t total[POINTS_MAX][TABLES];

    for (int i = 3; i < argc && points < POINTS_MAX; i++)
        snr[points++] = atof(argv[i]) / 100.0;
    if (points == 0) {
        static const double fallback[] = {23.2, 23.4, 23.6};
        for (; points < 3; points++)
            snr[points] = fallback[points];
    }
    if (workers < 1)
        workers = 1;
    if (workers > WORKERS_MAX)
        workers = WORKERS_MAX;

    /* one process per worker, each over every point */
    int pipes[WORKERS_MAX];
    pid_t child[WORKERS_MAX];
    for (int w = 0; w < workers; w++) {
        int fd[2];
        if (pipe(fd) != 0) {
            perror("pipe");
            return 2;
        }
        child[w] = fork();
        if (child[w] < 0) {
            perror("fork");
            return 2;
        }
        if (child[w] == 0) {
            static tally_t part[POINTS_MAX][TABLES];
            close(fd[0]);
            for (int p = 0; p < points; p++)
                measure(snr[p], sectors, w, workers, part[p]);
            size_t size = sizeof part;
            const char *bytes = (const char *)part;
            while (size > 0) {
                ssize_t written = write(fd[1], bytes, size);
                if (written <= 0)
                    _exit(1);
                bytes += written;
                size -= (size_t)written;
            }
            _exit(0);
        }
        close(fd[1]);
        pipes[w] = fd[0];
    }

    int broken = 0;
    for (int w = 0; w < workers; w++) {
        static tally_t part[POINTS_MAX][TABLES];
        size_t size = sizeof part;
        char *bytes = (char *)part;
        while (size > 0) {
            ssize_t got = read(pipes[w], bytes, size);
            if (got <= 0)
                break;
            bytes += got;
            size -= (size_t)got;
        }
        int status = 0;
        waitpid(child[w], &status, 0);
        if (size > 0 || !WIFEXITED(status) || WEXITSTATUS(status) != 0) {
            broken = 1;
            continue;
        }
        for (int p = 0; p < points; p++) {
            for (int t = 0; t < TABLES; t++) {
                total[p][t].channel += part[p][t].channel;
                total[p][t].failed += part[p][t].failed;
                total[p][t].wrong += part[p][t].wrong;
                total[p][t].trials += part[p][t].trials;
                total[p][t].iterations += part[p][t].iterations;
                if (part[p][t].worst > total[p][t].worst)
                    total[p][t].worst = part[p][t].worst;
            }
        }
    }
    if (broken) {
        fprintf(stderr, "tcr_retry_gain: a worker failed\n");
        return 2;
    }

    /* REPORT */
    printf("retry decoder gain: %d sectors per point, cap %d, bit-exact detector chain at fixed timing\n", sectors,
           CAP);
    printf("trials: mean over every sector and worst seen; bound: the most that the table allows\n");
    int differing = 0;
    for (int p = 0; p < points; p++) {
        printf("\nSNR %.2f dB, channel failed %lld (%.2f%%)\n", snr[p], total[p][0].channel,
               100.0 * (double)total[p][0].channel / sectors);
        differing |= total[p][0].channel != total[p][0].failed;
        printf("%-30s %6s %6s %6s %8s %6s %6s %6s\n", "table", "margin", "window", "failed", "rate", "trials",
               "worst", "bound");
        for (int t = 0; t < TABLES; t++) {
            const tally_t *a = &total[p][t];
            int suspects = 0;
            for (int e = 0; e < tables[t].count; e++)
                suspects += tables[t].suspect[e];
            printf("%-30s %6d %6d %6lld %7.2f%% %6.2f %6lld %6d\n", tables[t].name, tables[t].margin,
                   tables[t].window, a->failed, 100.0 * (double)a->failed / sectors,
                   (double)a->trials / sectors, a->worst, 4 + 8 * tables[t].count + 12 * suspects);
            if (a->wrong)
                printf("  %lld sectors delivered without fail unlike the written data\n", a->wrong);
        }
    }

    long long wrong = 0;
    for (int p = 0; p < points; p++)
        for (int t = 0; t < TABLES; t++)
            wrong += total[p][t].wrong;
    printf("\nsectors delivered without fail unlike the written data: %lld\n", wrong);
    printf("trial 0 alone %s the channel's own decode\n", differing ? "DIFFERS from" : "fails as");
    return differing || wrong;
}

#endif
