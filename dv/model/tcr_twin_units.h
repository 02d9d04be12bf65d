#ifndef TCR_TWIN_UNITS_H
#define TCR_TWIN_UNITS_H

#include <stdint.h>

/* CONSTANTS */
#define TWIN_ZONES 16
#define TWIN_ZONE_PARTS 32 /* 32-bit parts of a 1,024-bit zone */
#define TWIN_ITR_START_DELAY 20
#define TWIN_FLUSH_CYCLES 8
#define TWIN_RISE_REQ_DELAY 1
#define TWIN_B2B_REQ_DELAY 8
#define TWIN_EQ_SWITCH_WORDS 32
#define TWIN_DET_READY_READ 16
#define TWIN_DET_READY_B2B 48
#define TWIN_LATENCY 1344
#define TWIN_FIELD_BITS 44075
#define TWIN_USER_BYTES 4096
#define TWIN_SYNC_MARK 0x94882Au
#define TWIN_SYNC_MAX_ERR 2

#define TWIN_ADC_RING 16
#define TWIN_BIT_RING 64
#define TWIN_WORD_RING 32
#define TWIN_NEVER INT64_MAX

/* TIMING AND EQUALIZER LOOPS */
#define TWIN_S_MAX 19173961     /* largest Q2.24 step below 8/7 */
#define TWIN_ERROR_RING 64      /* loop errors by ADC word */
#define TWIN_SECTOR_HISTORY 4   /* sector records kept per read */
#define TWIN_ACQ_LATENCY 5      /* group m to ADC word m + 5 */
#define TWIN_JUMP_LATENCY 12    /* A(w_d) to the jump's first word */
#define TWIN_TRACK_WORDS 20     /* word w to A(w + 20) + 9 */
#define TWIN_TRACK_LATENCY 9
#define TWIN_TRACK_DELAY_MIN 24
#define TWIN_TRACK_HOLD 64      /* residual from which a tracking word is held */
#define TWIN_TRACK_HOLD_SHIFT 2 /* extra shift of a held word's P */
#define TWIN_EQ_WORDS 20        /* result of word v - 20 updates word v */
#define TWIN_DETECT_RUN 4       /* 2T-like words in a row */
#define TWIN_LOOP_HORIZON 4     /* ADC words ahead whose steps are known */

/* ZONE FIELDS */
typedef struct {
    uint32_t part[TWIN_ZONE_PARTS]; /* zone bits 32i to 32i + 31 */
} twin_zone_t;

typedef struct {
    int64_t omega;
    int64_t start_phase;
    int kp_acq;
    int ki_acq;
    int kp_trk;
    int ki_trk;
    int eq_tap[10];
    int eq_gain;
    int eq_dc;
    int slice_thr;
    int lms_shift;
    int gain_shift;
    int dc_shift;
    int track_delay;
    int det_q[3][3];
    int det_thr[2][5];
    int resp[5];
    uint32_t dtab[2];
    int rel_scale[5];
    int rel_shift;
    int32_t threshold[16][5]; /* T[h][b], 2^-7 output LSB */
} twin_fields_t;

void twin_fields_decode(const twin_zone_t *zone, twin_fields_t *fields);

/* REGISTERS AND ZONE TABLE */
typedef struct {
    twin_zone_t shadow[TWIN_ZONES];
    twin_zone_t active[TWIN_ZONES];
    uint32_t zone_valid;
    uint32_t pending;                   /* commit not yet applied to the active bank here */
    int64_t clear_earliest[TWIN_ZONES]; /* pending bit clears in this range of cycles */
    int64_t clear_latest[TWIN_ZONES];
    int in_use;
    uint32_t sync_qual;
    uint32_t sync_acq_limit;
    uint32_t sync_window;
    uint32_t erase_cfg;
    uint32_t loop_cfg;
    uint32_t tap_ctrl;
    long long pslverr_mismatches;
} twin_regs_t;

void twin_regs_reset(twin_regs_t *regs);
void twin_regs_write(twin_regs_t *regs, int64_t cycle, uint32_t addr, uint32_t data, int strb,
                     int pslverr);
int twin_regs_snapshot(twin_regs_t *regs, int64_t cycle, int zone, twin_fields_t *fields);
void twin_regs_release(twin_regs_t *regs, int64_t cycle);

/* SYNC AND FRAMING */
enum { SYNC_IDLE, SYNC_ACQUIRE, SYNC_SEARCH, SYNC_DATA, SYNC_WAIT_GATE_LOW };

typedef struct {
    int state;
    int64_t acquire_first;
    unsigned run;
    int64_t qual_bit;
    int64_t data_first;
    int64_t data_last;
    int mark_level;
    int mark_reliability;
    uint32_t nrzi;   /* NRZI of the latest 24 decisions, latest in bit 0 */
    uint32_t levels; /* the latest 24 decisions, latest in bit 0 */
    unsigned qual_len;
    unsigned acq_limit;
    unsigned search_window;
    unsigned char field[TWIN_FIELD_BITS];
    unsigned char field_reliability[TWIN_FIELD_BITS];
} twin_sync_t;

/* TIMING LOOP */
typedef struct {
    int64_t word;     /* ADC word it falls in, -1 if none */
    int64_t source;   /* tracking word, -1 for acquisition */
    int64_t step;     /* P, Q2.24 */
    int64_t integral; /* delta I, Q2.40 */
} twin_loop_error_t;

enum { JUMP_NONE, JUMP_WAIT, JUMP_HOLD, JUMP_KICK };
enum { ACQ_NONE, ACQ_WAIT, ACQ_RUN };

typedef struct {
    int64_t word;  /* m_z */
    int64_t total; /* J */
    int rho;
    int sector;
    int integral;  /* ki_acq of the acquisition after it */
} twin_jump_t;

typedef struct {
    int on;
    int kp_acq;
    int ki_acq;
    int kp_trk;
    int ki_trk;
    int track_delay;
    int64_t integ_low;
    int64_t integ_high;

    /* NCO */
    int64_t word;         /* next ADC word */
    int64_t position;     /* p of the next bit, Q2.24 */
    int64_t next_bit;
    int64_t integ_last;   /* I of the previous ADC word, Q2.40 */
    int64_t integ_before; /* I two ADC words back */
    twin_loop_error_t acquisition[TWIN_ERROR_RING];
    twin_loop_error_t tracking[TWIN_ERROR_RING];

    /* zero-phase jump */
    int jump_state;
    int64_t jump_word;  /* m_z */
    int64_t jump_total; /* J */
    int64_t jump_step;  /* x */
    int64_t jump_rest;  /* R */
    int64_t jump_end;   /* m_e, -1 until known */
    int jump_queued;
    twin_jump_t next_jump; /* detected before the previous jump ended */

    /* acquisition */
    int acq_state;
    int acq_integral; /* ki_acq in use, 0 back-to-back */
    int rho;
    int64_t acq_from;
    int acq_sector;
} twin_loop_t;

/* SECTORS OF A READ */
typedef struct {
    int64_t start;       /* w_s */
    int64_t detect;      /* w_d, -1 until detected */
    int64_t track;       /* w_t, -1 until qualified */
    int64_t data_first;  /* D, -1 until the mark */
    int64_t end_word;    /* next sector start if the field completes, -1 unknown */
    int index;           /* sector of the read, from 0 */
    int first;           /* the read's first sector */
    int next_known;      /* next record pushed or ruled out */
} twin_span_t;

/* READ STREAM */
typedef struct {
    int active;
    int64_t start_cycle;
    int64_t fall_cycle; /* -1 while the gate is high */
    int timing_valid;
    int stopped;
    int ended;
    int64_t omega;
    int64_t phase0;
    uint32_t loop_cfg_before; /* LOOP_CFG in the previous cycle */
    uint32_t loop_cfg_now;    /* LOOP_CFG in this cycle */

    int8_t adc[TWIN_ADC_RING][8]; /* word w at (w + 1) mod ring */
    int64_t next_word;            /* next word to equalize */

    int y[TWIN_BIT_RING];
    int z[TWIN_BIT_RING];
    int v[TWIN_BIT_RING];         /* two-sample value for acquisition */
    int64_t position[TWIN_BIT_RING];
    int64_t group[TWIN_BIT_RING]; /* ADC word of the last tap */
    int tentative[TWIN_BIT_RING];
    int decision[TWIN_BIT_RING];
    unsigned char reliability[TWIN_BIT_RING];
    unsigned char gate[TWIN_BIT_RING];

    /* per word */
    int64_t word_adc[TWIN_WORD_RING]; /* A(w) */
    int word_resp[TWIN_WORD_RING][5];
    int word_2t[TWIN_WORD_RING];
    int word_c[TWIN_WORD_RING];
    int word_s[TWIN_WORD_RING];
    unsigned char word_ready[TWIN_WORD_RING];
    int64_t result_word[TWIN_WORD_RING]; /* word of the result held, -1 if none */
    int64_t result_gain[TWIN_WORD_RING];
    int64_t result_dc[TWIN_WORD_RING];
    int result_lms[TWIN_WORD_RING][10];
    int64_t result_track[TWIN_WORD_RING];
    int64_t result_residual[TWIN_WORD_RING];
    int64_t detect_checked; /* next word for 2T detection */

    twin_loop_t loop;
    twin_span_t span[TWIN_SECTOR_HISTORY];
    int spans; /* records pushed in this read */

    /* adaptive equalizer */
    int adapt_on;
    int64_t acc_tap[10]; /* Q.16 below each field's LSB */
    int64_t acc_gain;
    int64_t acc_dc;
    int64_t eq_change; /* change-over word in effect */

    twin_fields_t eq_now;
    twin_fields_t eq_next;
    int64_t eq_switch;
    int eq_next_known;

    twin_fields_t det_now;
    twin_fields_t det_next;
    int64_t det_word;
    int64_t det_switch;
    int det_next_known;
    int64_t blank_from; /* words not ready */
    int64_t blank_to;
    int64_t dead_from;
    unsigned history; /* bit i - 1 is the decision of bit k - i */

    twin_sync_t sync;
} twin_read_t;

void twin_stream_begin(twin_read_t *read, int64_t cycle);
void twin_stream_adc(twin_read_t *read, int64_t cycle, long long adc_word);
void twin_stream_advance(twin_read_t *read, int64_t cycle);
void twin_stream_finish(twin_read_t *read);
int twin_stream_errors_left(const twin_read_t *read); /* timing errors due after the last ADC word */
void twin_stream_sector_start(twin_read_t *read, int64_t last_bit);
/* Timing from the read start's fields; closed 0 keeps both loops open. */
void twin_stream_loops(twin_read_t *read, const twin_fields_t *fields, int closed);
int64_t twin_stream_bit_cycle(const twin_read_t *read, int64_t bit);
int64_t twin_stream_predict_cycle(const twin_read_t *read, int64_t bit, uint32_t loop_cfg);
twin_span_t *twin_stream_span(twin_read_t *read, int64_t word);
void twin_stream_qualified(twin_read_t *read, int64_t bit);
void twin_stream_mark(twin_read_t *read, int64_t first_bit);

/* Equalizer values in use: taps, gain and DC. */
int twin_eq_tap(const twin_read_t *read, int t);
int twin_eq_gain(const twin_read_t *read);
int twin_eq_dc(const twin_read_t *read);

void twin_sync_word(twin_read_t *read, int64_t word, int ready);

/* Mark distance of the 24 decisions ending at a bit, latest in bit 0. */
uint32_t twin_sync_mark_levels(void);
int twin_sync_distance(uint32_t nrzi, uint32_t levels);

/* Hooks from framing into the sector bookkeeping. */
void twin_on_mark(twin_read_t *read, int64_t first_bit);
void twin_on_timeout(twin_read_t *read);
void twin_on_abort(twin_read_t *read);
void twin_on_sector_end(twin_read_t *read, int64_t last_bit);
void twin_on_internal_error(const char *what);

/* MODULATION DECODER, ERASURE MARKER AND RS DECODER */
#define TWIN_INTERLEAVES 4
#define TWIN_ERASE_MAX 40
#define TWIN_EDC_BLOCKS 215
#define TWIN_SYMBOLS 3440

typedef struct {
    unsigned char bytes[TWIN_USER_BYTES];
    uint32_t erase_cfg;
    int fail;
    int corrected;
    int erasures;
    int list_count[TWIN_INTERLEAVES];
    short list[TWIN_INTERLEAVES][TWIN_ERASE_MAX]; /* index j, ascending */
    int interleave_fail[TWIN_INTERLEAVES];
    int corrected_on_list; /* changed symbols that were on a list */
    int edc_failures;
    unsigned char edc_failed[TWIN_EDC_BLOCKS];
    short received[TWIN_SYMBOLS]; /* symbols as decoded, before the RS decoder */
    unsigned char score[TWIN_SYMBOLS];
    unsigned char candidate[TWIN_SYMBOLS];
} twin_result_t;

void twin_decode_field(const unsigned char *field, const unsigned char *reliability, int mark_level,
                       int mark_reliability, uint32_t erase_cfg, twin_result_t *result);

/* Result of the oldest predicted sector, NULL if none. */
const twin_result_t *twin_head_result(void);

/* The read being followed, for model programs. */
const twin_read_t *twin_current_read(void);

/* DETECTOR RUNS OUTSIDE THE CYCLE MODEL */
typedef struct {
    long long bits;         /* read bits 0 to bits - 1 */
    unsigned char *decision;
    unsigned char *reliability;
    signed char *z;         /* optional */
} twin_run_log_t;

/* Runs one read from bit 0 with fixed fields and no framing, with read
   sample m taken from adc_sample(m). */
void twin_run_detector(const twin_fields_t *fields, int (*adc_sample)(long long), twin_run_log_t *log);

/* Sets rel_scale so that one reliability step is unit times the standard
   deviation of the boundary filter's noise, measured as z_noisy - z_clean
   over bits first to last. Returns the rel_shift used. */
int twin_reliability_scale(twin_fields_t *fields, const signed char *z_clean,
                           const signed char *z_noisy, long long first, long long last, double unit);

/* Debug counters, not in the DPI set: 0 pslverr differing from the twin's own
   prediction, 1 internal errors, 2 tlast acceptances with no slot holder. */
long long tcr_twin_debug_count(int kind);

#endif
