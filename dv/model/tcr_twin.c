#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../sw/tcr_regs.h"
#include "tcr_model.h"
#include "tcr_twin_units.h"

#define EVENT_KINDS 6
enum { EVT_SYNC_FOUND, EVT_SYNC_TIMEOUT, EVT_SECTOR_END, EVT_ABORT, EVT_OVERRUN, EVT_ZONE_ERROR };

enum { SECTOR_FRAMING, SECTOR_FRAMED, SECTOR_ABORTED };
enum { SLOT_UNDECIDED, SLOT_TAKEN, SLOT_DROPPED };

typedef struct {
    int frame_state;
    int slot_state;
    int holds_slot;
    int overrun_before;
    int erase_cfg_sampled;
    uint32_t erase_cfg;
    int previous;            /* sector delivered before this one, -1 if none */
    int64_t first_bit;
    double first_sample;     /* absolute ADC sample of bit D */
    int64_t last_tap_cycle;
    int64_t tlast_cycle;     /* -1 until accepted */
    twin_result_t *result;
} twin_sector_t;

/* TWIN STATE */
static struct {
    int64_t cycle;
    twin_regs_t regs;
    twin_read_t read;
    int64_t request_cycle; /* back-to-back snapshot request, -1 if none */
    int read_sector;       /* sector being framed in the read */

    twin_sector_t *sectors; /* by mark count since reset */
    int sector_count;
    int sector_capacity;
    int marks;
    int seen;

    int slot_holder[2];
    int slots_busy;
    int dropped_since_delivery;

    int *queue;
    int queue_head;
    int queue_tail;
    int queue_capacity;
    int last_queued;

    long long events[EVENT_KINDS];
    int64_t sync_pos;
    uint32_t loop_cfg_previous; /* LOOP_CFG in the previous cycle */
    int loop_settled;           /* no timing error left for after the last read */
    int64_t loop_freq;
    int eq_tap[10];
    int eq_gain;
    int eq_dc;
    long long internal_errors;
    long long unmatched_tlast;
    int initialized;
} twin;

/* SECTOR RECORDS */
static twin_sector_t *sector(int index)
{
    while (index >= twin.sector_capacity) {
        int capacity = twin.sector_capacity ? 2 * twin.sector_capacity : 64;
        twin.sectors = realloc(twin.sectors, (size_t)capacity * sizeof *twin.sectors);
        if (!twin.sectors)
            abort();
        twin.sector_capacity = capacity;
    }
    while (twin.sector_count <= index) {
        twin_sector_t *s = &twin.sectors[twin.sector_count++];
        memset(s, 0, sizeof *s);
        s->previous = -1;
        s->tlast_cycle = -1;
    }
    return &twin.sectors[index];
}

static void enqueue(int index)
{
    if (twin.queue_tail == twin.queue_capacity) {
        int capacity = twin.queue_capacity ? 2 * twin.queue_capacity : 64;
        twin.queue = realloc(twin.queue, (size_t)capacity * sizeof *twin.queue);
        if (!twin.queue)
            abort();
        twin.queue_capacity = capacity;
    }
    twin.queue[twin.queue_tail++] = index;
}

static void try_deliver(int index)
{
    twin_sector_t *s = sector(index);

    if (s->slot_state == SLOT_DROPPED) {
        free(s->result);
        s->result = NULL;
        return;
    }
    if (s->frame_state != SECTOR_FRAMED || s->slot_state != SLOT_TAKEN)
        return;
    s->previous = twin.last_queued;
    twin.last_queued = index;
    enqueue(index);
}

/* BUFFER SLOTS */
static void release_slot(int index)
{
    for (int i = 0; i < twin.slots_busy; i++) {
        if (twin.slot_holder[i] == index) {
            if (i == 0)
                twin.slot_holder[0] = twin.slot_holder[1];
            twin.slots_busy--;
            sector(index)->holds_slot = 0;
            return;
        }
    }
}

static void sample_erase_cfg(twin_sector_t *s)
{
    if (s->erase_cfg_sampled)
        return;
    s->erase_cfg = twin.regs.erase_cfg;
    s->erase_cfg_sampled = 1;
}

/* ERASE_CFG is taken for a sector in the cycle of its evt_sync_found, before
   an APB write that completes in that cycle. */
static void mark_seen(void)
{
    int index = twin.seen++;
    twin_sector_t *s = sector(index);

    sample_erase_cfg(s);

    if (twin.slots_busy == 2) {
        s->slot_state = SLOT_DROPPED;
        twin.dropped_since_delivery = 1;
        twin.events[EVT_OVERRUN]++;
        try_deliver(index);
        return;
    }

    s->slot_state = SLOT_TAKEN;
    if (s->frame_state == SECTOR_ABORTED)
        return;
    s->overrun_before = twin.dropped_since_delivery;
    twin.dropped_since_delivery = 0;
    s->holds_slot = 1;
    twin.slot_holder[twin.slots_busy++] = index;
    try_deliver(index);
}

static void tlast_seen(int64_t cycle)
{
    if (twin.slots_busy == 0) {
        twin.unmatched_tlast++;
        return;
    }
    int index = twin.slot_holder[0];
    sector(index)->tlast_cycle = cycle;
    release_slot(index);
}

/* FRAMING HOOKS */
void twin_on_mark(twin_read_t *read, int64_t first_bit)
{
    twin_sector_t *s;

    twin.read_sector = twin.marks++;
    s = sector(twin.read_sector);
    s->first_bit = first_bit;
    s->first_sample = 8.0 * (double)(read->start_cycle + TWIN_ITR_START_DELAY) +
                      (double)read->position[first_bit & (TWIN_BIT_RING - 1)] / 16777216.0;
    twin.sync_pos = first_bit;
    twin.events[EVT_SYNC_FOUND]++;
}

void twin_on_timeout(twin_read_t *read)
{
    (void)read;
    twin.events[EVT_SYNC_TIMEOUT]++;
}

void twin_on_abort(twin_read_t *read)
{
    twin_sector_t *s = sector(twin.read_sector);

    (void)read;
    s->frame_state = SECTOR_ABORTED;
    twin.events[EVT_ABORT]++;
    if (s->holds_slot) {
        /* the drop is still owed to the next delivered sector */
        twin.dropped_since_delivery |= s->overrun_before;
        s->overrun_before = 0;
        release_slot(twin.read_sector);
    }
}

void twin_on_sector_end(twin_read_t *read, int64_t last_bit)
{
    twin_sector_t *s = sector(twin.read_sector);

    s->result = malloc(sizeof *s->result);
    if (!s->result)
        abort();
    if (!s->erase_cfg_sampled)
        twin_on_internal_error("sector framed before its evt_sync_found");
    sample_erase_cfg(s);
    twin_decode_field(read->sync.field, read->sync.field_reliability, read->sync.mark_level,
                      read->sync.mark_reliability, s->erase_cfg, s->result);
    s->last_tap_cycle = twin_stream_bit_cycle(read, last_bit);
    s->frame_state = SECTOR_FRAMED;
    twin.events[EVT_SECTOR_END]++;

    twin.request_cycle = s->last_tap_cycle + TWIN_B2B_REQ_DELAY;
    if (twin.request_cycle <= twin.cycle)
        twin_on_internal_error("back-to-back request framed too late");
    twin_stream_sector_start(read, last_bit);
    try_deliver(twin.read_sector);
}

void twin_on_internal_error(const char *what)
{
    if (twin.internal_errors++ < 10)
        fprintf(stderr, "tcr_twin: cycle %lld: %s\n", (long long)twin.cycle, what);
}

/* SECTOR START */
static void sync_settings(twin_read_t *read)
{
    read->sync.qual_len = twin.regs.sync_qual;
    read->sync.acq_limit = twin.regs.sync_acq_limit;
    read->sync.search_window = twin.regs.sync_window;
}

static void zone_error(twin_read_t *read)
{
    twin.events[EVT_ZONE_ERROR]++;
    read->sync.state = SYNC_WAIT_GATE_LOW;
    read->stopped = 1;
}

static void read_start_request(int zone)
{
    twin_read_t *read = &twin.read;
    twin_fields_t fields;

    if (!twin_regs_snapshot(&twin.regs, twin.cycle, zone, &fields)) {
        zone_error(read);
        return;
    }
    read->omega = fields.omega;
    read->phase0 = fields.start_phase;
    read->eq_now = fields;
    read->det_now = fields;
    read->timing_valid = 1;
    twin_stream_loops(read, &fields, 1);
    sync_settings(read);
}

static void back_to_back_request(int zone)
{
    twin_read_t *read = &twin.read;
    twin_fields_t fields;

    if (!twin_regs_snapshot(&twin.regs, twin.cycle, zone, &fields)) {
        read->eq_switch = -1;
        read->det_switch = -1;
        read->dead_from = read->blank_from;
        zone_error(read);
        return;
    }
    read->eq_next = fields;
    read->eq_next_known = 1;
    read->det_next = fields;
    read->det_next_known = 1;
    sync_settings(read);
}

/* RESET */
static void clear_sectors(void)
{
    for (int i = 0; i < twin.sector_count; i++)
        free(twin.sectors[i].result);
    twin.sector_count = 0;
    twin.marks = 0;
    twin.seen = 0;
    twin.slots_busy = 0;
    twin.dropped_since_delivery = 0;
    twin.queue_head = 0;
    twin.queue_tail = 0;
    twin.last_queued = -1;
    twin.read_sector = -1;
}

static void block_reset(void)
{
    long long mismatches = twin.regs.pslverr_mismatches;

    clear_sectors();
    twin_regs_reset(&twin.regs);
    twin.regs.pslverr_mismatches = mismatches;
    memset(&twin.read, 0, sizeof twin.read);
    twin.request_cycle = -1;
    memset(twin.events, 0, sizeof twin.events);
    twin.sync_pos = 0;
    twin.loop_cfg_previous = 0;
    twin.loop_settled = 1;
    twin.loop_freq = TCR_LOOP_FREQ_RESET;
    memset(twin.eq_tap, 0, sizeof twin.eq_tap);
    twin.eq_gain = 0;
    twin.eq_dc = 0;
}

/* Status registers follow the read's loops once it has its fields. */
static void follow_status(const twin_read_t *read)
{
    if (!read->timing_valid)
        return;
    twin.loop_freq = read->loop.integ_last >> 16;
    if (read->next_word == 0)
        return;
    for (int t = 0; t < 10; t++)
        twin.eq_tap[t] = twin_eq_tap(read, t);
    twin.eq_gain = twin_eq_gain(read);
    twin.eq_dc = twin_eq_dc(read);
}

void tcr_twin_reset(void)
{
    twin.initialized = 1;
    block_reset();
    twin.cycle = 0;
    twin.internal_errors = 0;
    twin.unmatched_tlast = 0;
    twin.regs.pslverr_mismatches = 0;
}

/* CYCLE */
void tcr_twin_cycle(int rst_n, long long adc_word, int read_gate, int zone_sel, int apb_write,
                    int paddr, unsigned int pwdata, int pstrb, int pslverr, int tlast_accepted,
                    int sync_found_seen)
{
    twin_read_t *read = &twin.read;

    if (!twin.initialized)
        tcr_twin_reset();

    int64_t cycle = twin.cycle;

    if (!rst_n) {
        block_reset();
        twin.cycle++;
        return;
    }

    /* read gate */
    if (!read->active) {
        if (read_gate)
            twin_stream_begin(read, cycle);
    } else if (read->fall_cycle < 0 && !read_gate) {
        read->fall_cycle = cycle;
    }

    /* snapshot requests */
    if (read->active && cycle == read->start_cycle + TWIN_RISE_REQ_DELAY)
        read_start_request(zone_sel & 15);
    if (cycle == twin.request_cycle) {
        twin.request_cycle = -1;
        /* only while the gate has stayed high through the request cycle */
        if (read->active && read->fall_cycle < 0)
            back_to_back_request(zone_sel & 15);
    }

    /* bit stream */
    if (read->active) {
        read->loop_cfg_before = twin.loop_cfg_previous;
        read->loop_cfg_now = twin.regs.loop_cfg;
        twin_stream_adc(read, cycle, adc_word);
        twin_stream_advance(read, cycle);
        follow_status(read);
        if (read->fall_cycle >= 0 && cycle == read->fall_cycle + TWIN_FLUSH_CYCLES) {
            twin_stream_finish(read);
            if (read->timing_valid)
                twin.loop_settled = !twin_stream_errors_left(read);
            read->active = 0;
            twin_regs_release(&twin.regs, cycle + 1);
        }
    }

    /* buffer slots: a slot freed by this cycle's tlast is still busy for this cycle's mark */
    if (sync_found_seen)
        mark_seen();
    if (tlast_accepted)
        tlast_seen(cycle);

    /* register writes take effect after their access cycle */
    twin.loop_cfg_previous = twin.regs.loop_cfg;
    if (apb_write)
        twin_regs_write(&twin.regs, cycle, (uint32_t)paddr, pwdata, pstrb, pslverr);

    twin.cycle++;
}

/* PREDICTIONS */
static twin_sector_t *head(void)
{
    if (twin.queue_head == twin.queue_tail)
        return NULL;
    return &twin.sectors[twin.queue[twin.queue_head]];
}

int tcr_twin_pending(void)
{
    return twin.queue_tail - twin.queue_head;
}

void tcr_twin_pop(void)
{
    twin_sector_t *s = head();
    if (!s)
        return;
    free(s->result);
    s->result = NULL;
    twin.queue_head++;
}

long long tcr_twin_first_beat_cycle(void)
{
    twin_sector_t *s = head();
    if (!s)
        return -1;

    int64_t first = s->last_tap_cycle + TWIN_LATENCY;
    if (s->previous >= 0) {
        int64_t tlast = twin.sectors[s->previous].tlast_cycle;
        if (tlast >= 0 && tlast + 1 > first)
            first = tlast + 1;
    }
    return first;
}

int tcr_twin_byte(int i)
{
    twin_sector_t *s = head();
    if (!s || !s->result || i < 0 || i >= TWIN_USER_BYTES)
        return -1;
    return s->result->bytes[i];
}

int tcr_twin_fail(void)
{
    twin_sector_t *s = head();
    return s && s->result ? s->result->fail : 0;
}

int tcr_twin_corrected(void)
{
    twin_sector_t *s = head();
    return s && s->result ? s->result->corrected : 0;
}

int tcr_twin_erasures(void)
{
    twin_sector_t *s = head();
    return s && s->result ? s->result->erasures : 0;
}

int tcr_twin_erasure_count(int interleave)
{
    twin_sector_t *s = head();
    if (!s || !s->result || interleave < 0 || interleave >= TWIN_INTERLEAVES)
        return -1;
    return s->result->list_count[interleave];
}

int tcr_twin_erasure_index(int interleave, int entry)
{
    twin_sector_t *s = head();
    if (!s || !s->result || interleave < 0 || interleave >= TWIN_INTERLEAVES || entry < 0 ||
        entry >= s->result->list_count[interleave])
        return -1;
    return s->result->list[interleave][entry];
}

int tcr_twin_edc_failed(int block)
{
    twin_sector_t *s = head();
    if (!s || !s->result || block < 0 || block >= TWIN_EDC_BLOCKS)
        return -1;
    return s->result->edc_failed[block];
}

int tcr_twin_received_symbol(int p)
{
    twin_sector_t *s = head();
    if (!s || !s->result || p < 0 || p >= TWIN_SYMBOLS)
        return -1;
    return s->result->received[p];
}

int tcr_twin_symbol_score(int p)
{
    twin_sector_t *s = head();
    if (!s || !s->result || p < 0 || p >= TWIN_SYMBOLS)
        return -1;
    return s->result->score[p];
}

int tcr_twin_symbol_candidate(int p)
{
    twin_sector_t *s = head();
    if (!s || !s->result || p < 0 || p >= TWIN_SYMBOLS)
        return -1;
    return s->result->candidate[p];
}

int tcr_twin_interleave_fail(int interleave)
{
    twin_sector_t *s = head();
    if (!s || !s->result || interleave < 0 || interleave >= TWIN_INTERLEAVES)
        return -1;
    return s->result->interleave_fail[interleave];
}

int tcr_twin_erase_cfg(void)
{
    twin_sector_t *s = head();
    return s && s->result ? (int)s->result->erase_cfg : -1;
}

const twin_result_t *twin_head_result(void)
{
    twin_sector_t *s = head();
    return s ? s->result : NULL;
}

int tcr_twin_seq(void)
{
    twin_sector_t *s = head();
    return s ? (int)((s - twin.sectors) & 0xFFFF) : -1;
}

int tcr_twin_overrun_before(void)
{
    twin_sector_t *s = head();
    return s ? s->overrun_before : 0;
}

long long tcr_twin_first_bit(void)
{
    twin_sector_t *s = head();
    return s ? s->first_bit : -1;
}

int tcr_twin_event_count(int kind)
{
    if (kind < 0 || kind >= EVENT_KINDS)
        return 0;
    return (int)twin.events[kind];
}

long long tcr_twin_cycle_count(void)
{
    return twin.cycle;
}

long long tcr_twin_debug_count(int kind)
{
    switch (kind) {
    case 0:
        return twin.regs.pslverr_mismatches;
    case 1:
        return twin.internal_errors;
    case 2:
        return twin.unmatched_tlast;
    default:
        return 0;
    }
}

/* LOOPS AND STATUS REGISTERS */
long long tcr_twin_sync_pos(void)
{
    return twin.sync_pos;
}

long long tcr_twin_loop_freq(void)
{
    return twin.loop_freq;
}

int tcr_twin_eq_gain(void)
{
    return twin.eq_gain;
}

int tcr_twin_eq_dc(void)
{
    return twin.eq_dc;
}

int tcr_twin_eq_tap(int t)
{
    return t >= 0 && t < 10 ? twin.eq_tap[t] : 0;
}

int tcr_twin_loop_settled(void)
{
    return twin.loop_settled;
}

long long tcr_twin_bit_cycle(long long bit)
{
    if (!twin.read.active)
        return -1;
    return twin_stream_predict_cycle(&twin.read, bit, twin.regs.loop_cfg);
}

static twin_sector_t *sector_by_mark(int mark)
{
    return mark >= 0 && mark < twin.marks ? &twin.sectors[mark] : NULL;
}

long long tcr_twin_sector_first_bit(int mark)
{
    twin_sector_t *s = sector_by_mark(mark);
    return s ? s->first_bit : -1;
}

double tcr_twin_sector_first_sample(int mark)
{
    twin_sector_t *s = sector_by_mark(mark);
    return s ? s->first_sample : -1.0;
}

long long tcr_twin_sector_last_tap(int mark)
{
    twin_sector_t *s = sector_by_mark(mark);
    return s && s->frame_state == SECTOR_FRAMED ? s->last_tap_cycle : -1;
}

long long tcr_twin_last_tap_cycle(void)
{
    twin_sector_t *s = head();
    return s ? s->last_tap_cycle : -1;
}

const twin_read_t *twin_current_read(void)
{
    return &twin.read;
}
