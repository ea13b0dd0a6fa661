/* Vulpecula-TRG reference model */

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "vt_model.h"
#include "../../sw/vt_regs.h"

enum {
    MAX_TOWERS = 16,
    EXT_LINES = 8,
    MAX_LINES = 584,
    MAX_DISTANCE_CLASSES = 9,
    IMAGE_SIZE = (int)VT_IMG_WORDS,
    ENGINES = VT_NUM_ENGINES
};

/* Pipeline offsets in ticks */
enum {
    CHANNEL_LAG = 5,
    REQUEST_LAG = 12,
    ACCEPT_LAG = 40,
    DECISION_LAG = 28,
    BLOCK_TICKS = 9,
    BUSY_LAG = 3,
    PPS_LAG = 3,
    IRQ_LAG = 2,
    ARM_RESULT_LAG = 7,
    CHECK_RESULT_LAG = 5,
    MON_READ_SETUP = 6,
    EDGE_COUNT_LAG = 6,
    SELECT_COUNT_LAG = 27
};

/*
 * Ticks on which the datapath reads the active image, from the aligned
 * tick a or the request tick T. An injection into an active word reaches
 * each read from the tick after it writes.
 */
enum {
    DELAY_READ = 2,
    TOWER_READ = 6,
    CNO_READ = 8,
    SPARE_READ = 11,
    ENGINE_READ = 2,
    SETTLE_READ = 15,
    LIMIT_READ = 17,
    GATE_READ = 20,
    WINDOW_READ = 22
};

/* Ticks on which the sum chain reads the active image, from the aligned tick a */
enum {
    CAL_DELAY_READ = 2,
    CAL_LINK_READ = 5,
    CAL_SUM_READ = 6,
    CAL_LEVEL_READ = 8,
    CAL_STRETCH_READ = 9,
    CAL_SOURCE_READ = 11
};

/* Ticks from the aligned tick a to the sum's events, counts, status and monitor edges */
enum { CAL_EVENT_LAG = 6, CAL_COUNT_LAG = 7, CAL_STATUS_LAG = 10, CAL_EDGE_COUNT_LAG = 10 };

enum { CAL_HISTORY = 4, CAL_SUM_MAX = 0xFFFF, CAL_COUNT_MAX = 0xFFFF, CAL_AGE_MAX = 511, CAL_PRIMS = 2 };

/*
 * An injection writes its word on its access tick + 6 in every image, so
 * the word holds the new value and INJ_CTRL[31] reads 0 from + 7. One
 * restarted by a switch lands at the model's own pick, 2 ticks after the
 * copy, inside the restart bound.
 */
enum { INJECT_TICKS = 7, RESTART_TICKS = 2 };

/*
 * Decoded active images kept, at most one per tick. Keep 32 so that an
 * accept can still look up the engine word read 26 ticks earlier when the
 * image has changed on every tick since.
 */
enum { CONFIG_HISTORY = 32, PLAIN_WORDS = 0x100 };

/*
 * Bounds where the specification gives no exact tick. The scrubber spans
 * of an injected word count SCRUB_START idle ticks from the injection's
 * access before the scrubber's own period.
 */
enum {
    SCRUB_START = 8,
    RESTART_BOUND = 16,
    FALLBACK_BOUND = 16,
    SCRUB_LAG = 8,
};

enum {
    RAW_DEPTH = 32,
    ALIGNED_DEPTH = 64,
    REQUEST_DEPTH = 64,
    PILEUP_DEPTH = 2048,
    QUEUE_DEPTH = 1024,
    MON_WORDS = MAX_LINES + 2 * ENGINES + CAL_PRIMS,
    MON_BANKS = 4
};

enum { STAGING, ACTIVE, LASTGOOD };
enum { HOLE, PLAIN, ECC };

enum { CLASS_LIVE, CLASS_WINDOW, CLASS_BUSY, CLASS_FIFO, CLASS_CONFIG };
enum { COUNT_LIVE, COUNT_DEAD_WINDOW, COUNT_DEAD_BUSY, COUNT_DEAD_FIFO, COUNT_DEAD_CONFIG,
       COUNT_LOST_WINDOW, COUNT_LOST_BUSY, COUNT_LOST_FIFO, COUNT_FILTERED, COUNTERS };

enum { WALK_NONE, WALK_ARM, WALK_ROLLBACK, WALK_FALLBACK };
enum { SWITCH_NONE, SWITCH_COMMIT, SWITCH_ROLLBACK, SWITCH_FALLBACK };
enum { STROBE_NONE, STROBE_PPS, STROBE_FLYWHEEL };
enum { COMMAND_NONE, COMMAND_CMD, COMMAND_KEY };

enum { SPAN_MAX = 256, IRQ_SPANS = 10, ERROR_QUEUE = 16, SLOTS = 8, MASK_WORDS_MAX = 19 };
enum { SPAN_SET, SPAN_XOR, SPAN_ADD, SPAN_PULSE };
enum { CLOSE_FIXED, CLOSE_PARENT, CLOSE_IDLE, CLOSE_NOMINAL, CLOSE_QUIET };

/* Model events that name the tick of a span, as key = event * 4096 + image * 512 + address, or + injection number */
enum { EVENT_LAND = 1, EVENT_SCRUB_FIX, EVENT_ACTIVE_FLAG, EVENT_LASTGOOD_LOST, EVENT_WALK_END, EVENT_SWITCH,
       EVENT_UPSET_FLAG, EVENT_UPSET_COUNT, EVENT_SPW };

/* Ticks from a copy disagreement to its flag and to the count that shows the flag's rise */
enum { UPSET_FLAG_LAG = 2, UPSET_COUNT_LAG = 3, UPSET_HISTORY = 8 };

#ifndef VT_REG_MON_CTRL
#define VT_REG_MON_CTRL 0x100u
#define VT_REG_MON_PROPOSALS 0x104u
#define VT_REG_MON_THRESHOLD 0x110u
#endif
#ifndef VT_MON_LAST
#define VT_MON_LAST 0x4000u
#define VT_MON_PREV 0x6000u
#endif
#ifndef VT_REG_RMAP_CTRL
#define VT_REG_RMAP_CTRL 0x168u
#define VT_REG_RMAP_STATUS 0x16Cu
#define VT_REG_RMAP_COUNT0 0x170u
#define VT_REG_RMAP_COUNT1 0x174u
#define VT_REG_RMAP_COUNT2 0x178u
#endif
#ifndef VT_RMAP_CTRL_RESET
#define VT_RMAP_CTRL_RESET 0x0000FE01u
#endif
#ifndef VT_IRQ_RMAP
#define VT_IRQ_RMAP (1u << 14)
#endif
#ifndef VT_SPW_PID_ENABLE
#define VT_SPW_PID_ENABLE (1u << 2)
#define VT_SPW_PID_SHIFT 24u
#define VT_SPW_PID_MASK (0xFFu << VT_SPW_PID_SHIFT)
#endif
#define RMAP_CTRL_MASK 0x00FFFF01u
#define IRQ_BITS (VT_IRQ_ALL | VT_IRQ_RMAP)
#define MON_WINDOW_BYTES 0x2000u
#define LOCAL_WORDS (VT_REG_RMAP_COUNT2 / 4u + 1u)
#define REG_SNAP_WORDS VT_NUM_SNAP_WORDS
#define WINDOW_BYTES (IMAGE_SIZE * 4u)

struct build {
    int towers, pairs, tracker_lines, tiles, lines;
    int mask_words, delay_words, map_words_per_tower;
    int grid_columns, distance_classes;
    uint8_t distance[MAX_TOWERS][MAX_TOWERS];
    uint16_t neighbours[MAX_TOWERS];
    int image_words, ecc_words;
    uint32_t build_register;
};

/* Active image decoded for the datapath */
struct config {
    unsigned window, tower_step, tower_enable, busy_enable, pre_window, cno_threshold, request_mask, spare_enable;
    unsigned sample_value, settle;
    unsigned cal_threshold[CAL_PRIMS], cal_source[CAL_PRIMS];
    unsigned cal_length, cal_delay, cal_stretch, cal_timeout, cal_span;
    uint8_t limit_min[MAX_DISTANCE_CLASSES], limit_max[MAX_DISTANCE_CLASSES];
    unsigned stretch[4], filter[4], stale[4];
    uint16_t layer_mask[MAX_TOWERS];
    uint8_t or_mode[MAX_TOWERS], run[MAX_TOWERS];
    unsigned prescale[ENGINES], mode[ENGINES], filter_mask[ENGINES], scope[ENGINES];
    uint16_t inhibit;
    uint8_t masked[MAX_LINES], delay[MAX_LINES];
    uint16_t table[256];
    uint8_t table_error[128];
    uint32_t map[MAX_TOWERS][3];
    int map_error;
};

/* Everything known about one aligned tick, filled in stage by stage */
struct aligned {
    uint8_t word;
    uint16_t towers, shadows;
    uint64_t first_pairs;
    uint8_t multiplicity, high_count, cno, map_error, spares, cal_lines;
    uint16_t stale_layers;
    uint64_t prompt[2], tile_edges[2];
};

/* Outcome of one request tick, filled in stage by stage up to its accept */
struct request {
    uint8_t config, formed, pass, engine, mode, word, ecc, filter_mask, scope, filter, removed, sampled;
    uint16_t engines, set, towers;
    uint64_t first_pairs;
    unsigned length;
};

struct message { uint64_t beat[3]; long long due; };

/* SpaceWire port: guard time, count and interrupt lag, message queue and link timers after a reset */
enum { SPW_GUARD = 3456, SPW_SHOW_LAG = 4, SPW_QUEUE = 64, SPW_CHANGES = 64, SPW_COUNT_MAX = 0xFFFF };
enum { SPW_RESET_TICKS = 3072, SPW_WAIT_TICKS = 6144 };

/* Counts of the port by the header's event codes, two to a word from SPW_ERRORS0, and interrupt bit 12 alone */
enum { SPW_FIELDS = VT_SPW_NUM_COUNTS, SPW_IRQ_ONLY = -1 };

/* A message from its accept to its release */
struct queued {
    uint32_t seq;
    uint8_t route, stream_done, link_done, abandoned, sent;
    long long accept, finish;
};

/* A count or interrupt change the model takes on its own tick inside the span */
struct spw_change { int field, key; long long due; uint32_t value; };

/*
 * Time codes: counts by the header's event codes, the ticks from a code's
 * first bit to the pins and from an event to its count, the bits of a code,
 * and the ticks from the flag after a received code to the tick it is taken
 */
enum { TC_FIELDS = VT_SPW_TC_NUM_COUNTS, TC_STEPS = 1024, TC_CODES = 64, TC_RECEIVED = 16, TC_COUNT_MAX = 0xFFFF };
enum { TC_READS = 2048 };
enum { TC_PIN_LAG = 3, TC_SHOW_LAG = 4, TC_CODE_BITS = 14, TC_TAKE_LAG = 3 };
enum { SPW_START_PERIOD = 48, SPW_MIN_PERIOD = 2, SPW_MAX_PERIOD = 240 };

/*
 * Ticks after the last tick a sent code may show on the pins by which the
 * testbench has decoded it, or told a link exit that dropped it
 */
enum { TC_REPORT_SLACK = 2 * SPW_START_PERIOD + 16 };

enum { TC_SENT, TC_LOST, TC_EITHER, TC_WAITING, TC_READS_OPEN, TC_PAIRS_OPEN };

/* A count step is sure, open until its code is decided, or one of a pair of which exactly one steps */
enum { STEP_OPEN, STEP_SURE, STEP_PAIR };

/* A code queued by a strobe, until the pins show it or it is known lost */
struct tc_code {
    uint8_t value;
    int state;
    long long strobe, replaced, dropped_lo, dropped_hi, maybe_dropped, cut, period;
};

/* A step of a time-code count, shown from a tick in lo to hi, or undecided from lo on */
struct tc_step {
    int field, kind;
    unsigned serial;
    long long lo, hi;
};

/* A read of a count register, judged once every code that may show on its tick is decided */
struct tc_read {
    unsigned addr;
    long long tick;
    uint32_t seen;
};

/* A code from the node, taken or not on its tick due */
struct tc_taken {
    int code, taken;
    long long k, due;
};

/* One aligned tick of the sum chain, filled in stage by stage */
struct cal_tick {
    uint8_t sample, bad, link_up, loss;
    uint8_t edge[CAL_PRIMS], active[CAL_PRIMS];
    uint16_t value, sum, age[CAL_PRIMS];
    uint16_t history[CAL_HISTORY];
};

/* One register field whose change is bounded in time */
struct span {
    const char *what;
    unsigned addr;
    uint32_t mask, old_value, new_value;
    int kind, close, parent, source, offset, key, done;
    long long lo, hi, dlo, dhi, idle_left, nominal, pin_lo, pin_hi;
};

struct detect_run {
    int open, stopped, unbounded, count, written_lo, proposed_lo;
    long long start, end;
    uint16_t channel[MAX_LINES];
    uint32_t old_word[MASK_WORDS_MAX];
    uint32_t old_proposals;
    uint32_t flip[MASK_WORDS_MAX];
    int flip_lo[MASK_WORDS_MAX];
};

/* An uncorrectable ECC word that the scrubber counts on every pass */
struct slot {
    int used, live, image, address, switches, nominal;
    long long delay, ticks_min, ticks_max;
};
struct record { uint64_t beat[8]; long long due; };

/*
 * RMAP target: the characters the node sent, each with the tick from which
 * the target can read it (and the earliest such tick when a link exit
 * leaves it open), the replies, the settings of SPW_CTRL by tick, and the
 * ticks from an end to RMAP_STATUS and to the interrupt
 */
enum { RMAP_CHARS = 1024, RMAP_REPLY_BYTES = 288, RMAP_REPLIES = 16, RMAP_HEADER_MAX = 28, RMAP_WORDS = 64 };
enum { CTRL_HISTORY = 32, RMAP_CLEARS = 16, RMAP_STATUS_LAG = 1, RMAP_IRQ_LAG = 2 };
enum { RMAP_KIND_DATA, RMAP_KIND_EOP, RMAP_KIND_EEP };
enum { MASTER_APB, MASTER_RMAP };

/* Counts of RMAP_COUNT0 to RMAP_COUNT2 in order, two to a word, then the model's own */
enum { RM_DONE, RM_ERROR, RM_HEADER, RM_DISCARDED, RM_SENT, RM_DROPPED, RM_COUNTS };

/* Fields of the SpaceWire change list that belong to the target */
enum { RMAP_FIELD = 100, RMAP_IRQ_FIELD = 120, RMAP_STATUS_FIELD, RMAP_CLEAR_FIELD };

/* Reading phases of a packet */
enum { PH_FIRST, PH_PROTOCOL, PH_HEADER, PH_DATA, PH_DATA_CRC, PH_END, PH_SKIP, PH_DISCARD, PH_DROP_HEADER };

/* Access of the register block by the target: none, waiting from its setup, or started */
enum { ACCESS_NONE, ACCESS_WAITING, ACCESS_STARTED };

struct rmap_char { uint8_t kind, data; long long readable, lo; };

struct rmap_reply { int length; long long ready, earliest; uint8_t bytes[RMAP_REPLY_BYTES]; };

struct rmap_target {
    uint32_t ctrl, status_word, count[RM_COUNTS];
    long long accesses, chars_read, apb_waited;

    /* receive queue as told, with the reading position */
    struct rmap_char queue[RMAP_CHARS];
    unsigned head, tail;
    int packet_open;
    long long down_first, down_last;

    /* the packet being read */
    int phase, count_bytes, header_length;
    uint8_t header[RMAP_HEADER_MAX];
    uint32_t sampled;
    int status, command, reply, tid, data_length, words, word_bytes;
    uint32_t address, word_value;
    uint8_t data_crc;
    uint32_t buffer[RMAP_WORDS];
    int packet_ended, executing, next_word;
    long long last_char, last_answer, resume, slack;

    /* register access and the APB master */
    int access, access_write, last_starter;
    unsigned access_addr;
    uint32_t access_data;
    long long access_setup, access_answer;
    int apb_told, apb_waiting, apb_busy;
    long long apb_setup, apb_start;

    /* reply under way: ready from, ended or not, and the span of a drop that a link exit makes */
    int waiting;
    long long ready, drop_first, drop_last;
    struct rmap_reply replies[RMAP_REPLIES];
    unsigned reply_head, reply_tail, reply_built;
    int pairs;

    /* deferred clear of the link enable, and the clears told to the testbench */
    int clear_pending;
    long long clears[RMAP_CLEARS];
    unsigned clear_head, clear_tail;

    /* pair latches of the target, and the last end */
    uint32_t time_hi, tc_hi, tc_code;
    long long end_tick, end_due, last_sent;
    int end_status, end_tid;

    /* SPW_CTRL as it reads from each tick */
    uint32_t ctrl_value[CTRL_HISTORY];
    long long ctrl_from[CTRL_HISTORY];
    unsigned ctrl_count;
    int master;
};

/*
 * Model states kept at once. A calorimeter sample whose capture tick is
 * open (the capture window, or a reset while it is in flight) gives one
 * state for each outcome until a check rules the others out.
 */
enum { BRANCHES = 16 };

static struct model {
    int small;
    struct build b;

    /* image store and layout */
    uint32_t data[3][IMAGE_SIZE];
    uint8_t check[3][IMAGE_SIZE];
    uint8_t kind[IMAGE_SIZE];
    uint32_t field_mask[IMAGE_SIZE];
    uint32_t default_word[IMAGE_SIZE];
    uint16_t walk_order[IMAGE_SIZE];
    uint16_t ecc_order[IMAGE_SIZE];
    struct config cfg;
    int cfg_dirty;

    /* active image as decoded on each of its last changes, its plain words, and the tick each is in use from */
    struct config cfg_history[CONFIG_HISTORY];
    uint32_t cfg_words[CONFIG_HISTORY][PLAIN_WORDS];
    long long cfg_from[CONFIG_HISTORY];
    int cfg_latest;
    uint8_t channel_class[MAX_LINES];

    long long tick;

    /* channel chain */
    uint8_t raw[RAW_DEPTH][MAX_LINES];
    long long force_until[MAX_LINES];
    uint8_t level_prev[MAX_LINES];
    uint16_t age[MAX_LINES];
    uint8_t line[MAX_LINES], edge[MAX_LINES], stale[MAX_LINES];
    struct aligned aligned[ALIGNED_DEPTH];

    /* calorimeter sum: captures by tick, the chain by aligned tick and its running state */
    int cal_pending, cal_pending_sum, cal_pending_parity;
    int cal_later, cal_later_sum, cal_later_parity;
    uint8_t cal_captured[RAW_DEPTH], cal_capture_bad[RAW_DEPTH];
    uint16_t cal_capture_sum[RAW_DEPTH];
    long long cal_capture_tick[RAW_DEPTH];
    struct cal_tick cal[ALIGNED_DEPTH];
    long long cal_arrival, cal_drop_until, cal_drop_from;
    uint16_t cal_history[CAL_HISTORY], cal_last_good, cal_age[CAL_PRIMS];
    uint8_t cal_link_prev, cal_level[CAL_PRIMS];
    uint32_t cal_bad_count, cal_loss_count;
    int energy_open, energy_record;
    long long energy_last;

    /* requests and accept stage */
    struct request request[REQUEST_DEPTH];
    uint8_t pileup[PILEUP_DEPTH];
    long long last_formed;
    unsigned prescale_count[ENGINES];
    uint16_t sample_count;
    uint8_t busy[8];
    unsigned long long accepts, rec_handshakes;
    unsigned long long rec_handshakes_prev, rec_handshakes_prev2;
    unsigned level_msg, level_rec;
    uint32_t seq_next, evt_seq;
    int window_valid;
    long long window_accept, window_last;
    int window_record;
    int accept_now;
    unsigned tower_read;

    /* dead-time counters */
    uint32_t counter[COUNTERS];
    int class_prev, lost_prev, filtered_prev;

    /* time */
    uint8_t pps_prev;
    uint8_t strobe_due[8];
    long long last_strobe;
    int strobe_prev;
    uint32_t snap[2][REG_SNAP_WORDS];
    uint32_t snap_count;
    int time_flywheel;
    uint32_t time_hi;

    /* configuration control */
    int walk, walk_remaining;
    long long walk_start, walk_result;
    int armed, locked, pending;
    long long pending_since, pending_bound, decision, block_from, block_to;
    int hold, lastgood_valid, active_flag, last_error;
    unsigned epoch;
    uint32_t last_crc;
    int command;
    uint32_t command_value;
    long long command_tick;
    uint32_t command_before, command_changed;
    long long image_access;
    long long inject_due, inject_access;
    long long disarm_tick;
    int inject_serial;
    int scrub_position, scrub_lastgood;

    /* registers */
    uint32_t cfg_crc, cfg_bound, scrub_ctrl, scrub_corrected, scrub_uncorrectable;
    uint32_t inj_data, inj_check, inj_ctrl, fly_period;
    uint32_t irq_status, irq_enable, irq_enable_next, irq_clear, irq_pending[4];
    uint32_t irq_status_before, irq_enable_before;
    int irq_must, irq_may, irq_count, irq_list[IRQ_SPANS];
    long long irq_tick;
    uint32_t held[LOCAL_WORDS];
    int held_locked, held_injecting;
    long long held_tick;

    /* tick count deposited by a testbench: value on tick time_preset_tick, counting on from there */
    int time_preset;
    long long time_preset_tick;
    uint64_t time_preset_value;

    /* copy disagreements by tick, gathered flags and their count */
    uint32_t upset_seen[UPSET_HISTORY];
    int upset_key[UPSET_HISTORY];
    uint32_t upset_flags, upset_count;
    int upset_rises;

    /* rate monitor */
    uint32_t mon_live[MON_WORDS], mon_bank[MON_BANKS][MON_WORDS];
    long long mon_strobe[MON_BANKS];
    uint16_t mon_rises[MAX_LINES];
    int mon_rise_count, detect_pending, detect_waited;
    long long detect_from;
    uint8_t mon_selection[32];
    uint32_t mon_ctrl, mon_threshold[4], mon_proposals;

    /* bounded events and check messages */
    struct span span[SPAN_MAX];
    int spans;
    struct detect_run run;
    struct slot slot[SLOTS];
    char allowed[512];
    uint32_t last_read;
    int allowed_range, bounded_reads;
    char error[ERROR_QUEUE][200];
    int error_head, error_count;

    /* SpaceWire port: queue, settings, counts and the changes still to show */
    struct queued queue[SPW_QUEUE];
    unsigned queue_head, queue_tail;
    unsigned long long releases, releases_prev, releases_prev2;
    uint32_t spw_ctrl, spw_rate, spw_credit_timeout;
    uint32_t spw_count[SPW_FIELDS];
    struct spw_change change[SPW_CHANGES];
    int changes, spw_serial, spw_state_unknown, spw_enabled;
    uint32_t abandon_seq[QUEUE_DEPTH];
    unsigned abandon_head, abandon_tail;

    /* time codes: registers, the capture as held on the tick before, and the latch of a TIME_LO read */
    uint32_t fly_period_before;
    uint32_t tc_ctrl, tc_tx, tc_rx, tc_last, tc_code, tc_held_code, tc_latched_hi, tc_latched_code;
    uint64_t tc_time, tc_held_time;

    /* transmit side: the step due, the last strobe, the link's Run as told, and the codes queued */
    uint32_t tc_step_value;
    long long tc_step_due, tc_strobe_tick;
    int tc_strobe_flywheel;
    long long tc_run_first, tc_run_last, tc_exit_first, tc_exit_last;
    struct tc_code tc_queue[TC_CODES];
    unsigned tc_head, tc_tail;
    long long tc_outcome[TC_WAITING], tc_wait_longest, tc_wait_bound;

    /* counts: steps still open, the steps every read sees, the last value read, and codes sent or lost */
    struct tc_step tc_steps[TC_STEPS];
    int tc_step_count;
    uint32_t tc_base[TC_FIELDS], tc_seen[TC_FIELDS];
    struct tc_read tc_reads[TC_READS];
    int tc_read_count, tc_decided;

    /* codes from the node still to be taken */
    struct tc_taken tc_node[TC_RECEIVED];
    int tc_node_count;

    /* output queues, the stream's and the link's messages apart */
    struct message msg[QUEUE_DEPTH];
    struct message link[QUEUE_DEPTH];
    uint8_t link_route[QUEUE_DEPTH];
    struct record rec[QUEUE_DEPTH];
    unsigned msg_head, msg_tail, link_head, link_tail, rec_head, rec_tail;

    /* RMAP target */
    struct rmap_target rm;
} model_store[BRANCHES], *model_now = model_store;

/* The state every step and check works on: the first branch, or each branch in turn */
#define m (*model_now)

/* Live branches, each with the open samples that it took a tick late and those that it lost */
struct branch {
    struct model *state;
    long long late, lost;
};

static struct branch branch[BRANCHES] = { { model_store, 0, 0 } };
static int branches = 1;

static void branch_select(int i);

/* Tick count on tick t, which differs from t only after a deposit */
static uint64_t time_of(long long t)
{
    if (m.time_preset && t >= m.time_preset_tick)
        return m.time_preset_value + (uint64_t)(t - m.time_preset_tick);
    return (uint64_t)t;
}

static unsigned window_base(int image);
static void model_error(const char *format, ...);

/* Print model events when VT_MODEL_TRACE is set in the environment */
static int trace_on;

static void trace(const char *format, ...)
{
    va_list args;

    if (!trace_on)
        return;
    printf("model %lld: ", m.tick);
    va_start(args, format);
    vprintf(format, args);
    va_end(args);
    putchar('\n');
}

static int ceil_div(int a, int b)
{
    return (a + b - 1) / b;
}

static uint32_t saturate_add32(uint32_t value)
{
    return value == 0xFFFFFFFFu ? value : value + 1;
}

/* SEC-DED and CRC-32 */

static uint8_t hsiao_column[32];

static void hsiao_init(void)
{
    int i = 0;

    for (unsigned v = 0; v < 128 && i < 32; v++)
        if (__builtin_popcount(v) == 3)
            hsiao_column[i++] = (uint8_t)v;
}

uint32_t vt_model_secded_check(uint32_t data)
{
    uint32_t check = 0;

    if (!hsiao_column[0])
        hsiao_init();
    for (int i = 0; i < 32; i++)
        if ((data >> i) & 1)
            check ^= hsiao_column[i];
    return check;
}

/* Returns 0 clean, 1 corrected, 2 uncorrectable (data left as stored) */
int vt_model_secded_decode(uint32_t data, uint32_t check, uint32_t *corrected)
{
    uint32_t syndrome = (check ^ vt_model_secded_check(data)) & 0x7F;

    *corrected = data;
    if (syndrome == 0)
        return 0;
    if (__builtin_popcount(syndrome) == 1)
        return 1;
    for (int i = 0; i < 32; i++)
        if (hsiao_column[i] == syndrome) {
            *corrected = data ^ (1u << i);
            return 1;
        }
    return 2;
}

uint32_t vt_model_crc32(uint32_t crc, const uint8_t *bytes, unsigned length)
{
    crc = ~crc;
    for (unsigned i = 0; i < length; i++) {
        crc ^= bytes[i];
        for (int bit = 0; bit < 8; bit++)
            crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1)));
    }
    return ~crc;
}

/* Images */

static void layout_plain(int address, uint32_t mask, uint32_t value)
{
    m.kind[address] = PLAIN;
    m.field_mask[address] = mask;
    m.default_word[address] = value;
}

static void layout_ecc(int address, uint32_t value)
{
    m.kind[address] = ECC;
    m.field_mask[address] = 0xFFFFFFFFu;
    m.default_word[address] = value;
}

static void layout_init(void)
{
    struct build *b = &m.b;
    int walk = 0, ecc = 0;

    memset(m.kind, HOLE, sizeof m.kind);
    memset(m.field_mask, 0, sizeof m.field_mask);
    memset(m.default_word, 0, sizeof m.default_word);

    /* lay out global words */
    layout_plain(VT_IMG_RO_CTRL, VT_RO_WINDOW_LEN_MASK | VT_RO_BUSY_ENABLE_MASK | VT_RO_TOWER_STEP_MASK,
                 VT_DEFAULT_RO_CTRL);
    layout_plain(VT_IMG_PU_CTRL, VT_PU_PRE_WINDOW_MASK, VT_DEFAULT_PU_CTRL);
    layout_plain(VT_IMG_ACD_CTRL, VT_ACD_CNO_MIN_MASK, VT_DEFAULT_ACD_CTRL);
    layout_plain(VT_IMG_MENU_CTRL,
                 VT_MENU_REQUEST_MASK_MASK | VT_MENU_SPARE_ENABLE_MASK | VT_MENU_CAL_LO_SOURCE_MASK |
                     VT_MENU_CAL_HI_SOURCE_MASK,
                 VT_DEFAULT_MENU_CTRL);
    layout_plain(VT_IMG_L2_CTRL, VT_L2_SAMPLE_MASK | VT_L2_SETTLE_MASK, VT_DEFAULT_L2_CTRL);
    layout_plain(VT_IMG_RO_TOWERS, (1u << b->towers) - 1, (1u << b->towers) - 1);
    for (int k = 0; k < b->distance_classes; k++)
        layout_plain(VT_IMG_L2_LIMIT_BASE + k, VT_L2_MIN_DIFF_MASK | VT_L2_MAX_DIFF_MASK, VT_DEFAULT_L2_LIMIT);

    /* lay out class words, stretch bits 8:7 are stored but unused outside the tracker */
    for (unsigned k = 0; k < VT_NUM_IN_CLASSES; k++)
        layout_plain((int)(VT_IMG_IN_CLASS_BASE + k), VT_IN_STRETCH_MASK | VT_IN_FILTER_MASK | VT_IN_STALE_MASK,
                     VT_DEFAULT_IN_CLASS);

    /* lay out the sum words */
    layout_plain(VT_IMG_CAL_THRESHOLD, VT_CAL_LOW_MASK | VT_CAL_HIGH_MASK, VT_DEFAULT_CAL_THRESHOLD);
    layout_plain(VT_IMG_CAL_CTRL,
                 VT_CAL_SAMPLES_MASK | VT_CAL_DELAY_MASK | VT_CAL_STRETCH_MASK | VT_CAL_TIMEOUT_MASK | VT_CAL_PEAK_SPAN_MASK,
                 VT_DEFAULT_CAL_CTRL);

    for (int t = 0; t < b->towers; t++)
        layout_plain(VT_IMG_TRK_BASE + t, VT_TRK_LAYER_MASK_MASK | VT_TRK_OR_MODE | VT_TRK_RUN_LEN_MASK,
                     VT_DEFAULT_TRK_CTRL);
    for (int e = 0; e < ENGINES; e++)
        layout_plain(VT_IMG_ENGINE_BASE + e,
                     VT_ENGINE_PRESCALE_MASK | VT_ENGINE_MODE_MASK | VT_ENGINE_INHIBIT | VT_ENGINE_FILTER_MASK_MASK |
                         VT_ENGINE_SCOPE_MASK,
                     VT_DEFAULT_ENGINE_CTRL);

    /* lay out masks and delays, the last word may be partial */
    for (int i = 0; i < b->mask_words; i++) {
        int bits = b->lines - 32 * i;
        layout_plain(VT_IMG_MASK_BASE + i, bits >= 32 ? 0xFFFFFFFFu : (1u << bits) - 1, 0);
    }
    for (int i = 0; i < b->delay_words; i++) {
        int channels = b->lines - 8 * i;
        layout_plain(VT_IMG_DELAY_BASE + i, channels >= 8 ? 0xFFFFFFFFu : (1u << (4 * channels)) - 1, 0);
    }

    for (unsigned i = 0; i < VT_NUM_TABLE_WORDS; i++)
        layout_ecc((int)(VT_IMG_TABLE_BASE + i), VT_DEFAULT_TABLE_WORD);
    for (int i = 0; i < b->towers * b->map_words_per_tower; i++)
        layout_ecc(VT_IMG_MAP_BASE + i, VT_DEFAULT_MAP_WORD);

    for (int a = 0; a < IMAGE_SIZE; a++) {
        if (m.kind[a] != HOLE)
            m.walk_order[walk++] = (uint16_t)a;
        if (m.kind[a] == ECC)
            m.ecc_order[ecc++] = (uint16_t)a;
    }
    b->image_words = walk;
    b->ecc_words = ecc;
}

static void image_load_default(int image)
{
    for (int a = 0; a < IMAGE_SIZE; a++) {
        m.data[image][a] = m.default_word[a];
        m.check[image][a] = m.kind[a] == ECC ? (uint8_t)vt_model_secded_check(m.default_word[a]) : 0;
    }
}

static void image_copy(int to, int from)
{
    memcpy(m.data[to], m.data[from], sizeof m.data[to]);
    memcpy(m.check[to], m.check[from], sizeof m.check[to]);
    if (to == ACTIVE)
        m.cfg_dirty = 1;
}

/* Data as the datapath and the walks see it, with the decode status */
static uint32_t image_read(int image, int address, int *status)
{
    uint32_t value = m.data[image][address];

    *status = 0;
    if (m.kind[address] == ECC)
        *status = vt_model_secded_decode(value, m.check[image][address], &value);
    return value;
}

uint32_t vt_model_image_crc(int image)
{
    uint32_t crc = 0;
    int status;

    for (int i = 0; i < m.b.image_words; i++) {
        uint32_t value = image_read(image, m.walk_order[i], &status);
        uint8_t bytes[4] = { (uint8_t)value, (uint8_t)(value >> 8), (uint8_t)(value >> 16),
                             (uint8_t)(value >> 24) };
        crc = vt_model_crc32(crc, bytes, 4);
    }
    return crc;
}

static int image_uncorrectable(int image)
{
    int status, bad = 0;

    for (int i = 0; i < m.b.ecc_words; i++) {
        image_read(image, m.ecc_order[i], &status);
        bad |= status == 2;
    }
    return bad;
}

/* Unit that holds a plain word, whose flag shows a disagreement of its copies */
static int upset_unit(int address)
{
    if (address == VT_IMG_RO_CTRL || address == VT_IMG_RO_TOWERS)
        return VT_UPSET_RO;
    if (address == VT_IMG_PU_CTRL)
        return VT_UPSET_PU;
    if (address == VT_IMG_CAL_THRESHOLD || address == VT_IMG_CAL_CTRL)
        return VT_UPSET_CAL;
    if (address == VT_IMG_ACD_CTRL)
        return VT_UPSET_ACD;
    if (address == VT_IMG_MENU_CTRL || (address >= (int)VT_IMG_ENGINE_BASE && address < (int)VT_IMG_MASK_BASE))
        return VT_UPSET_MENU;
    if (address == VT_IMG_L2_CTRL || (address >= (int)VT_IMG_L2_LIMIT_BASE && address < (int)VT_IMG_IN_CLASS_BASE))
        return VT_UPSET_L2;
    if (address >= (int)VT_IMG_TRK_BASE && address < (int)VT_IMG_ENGINE_BASE)
        return VT_UPSET_TRK;
    return VT_UPSET_IN;
}

/* Copies named by INJ_CTRL, all three for a mask of 0 and for an ECC word */
static unsigned injection_copies(int address)
{
    unsigned copies = (m.inj_ctrl & VT_INJ_COPIES_MASK) >> VT_INJ_COPIES_SHIFT;

    return copies == 0 || m.kind[address] != PLAIN ? 7u : copies;
}

/* Data bits that an injection flips in the vote of a word */
static uint32_t injection_vote_flip(int address)
{
    uint32_t flip = m.inj_data & m.field_mask[address];

    return __builtin_popcount(injection_copies(address)) >= 2 ? flip : 0;
}

/* An injection into a plain word that leaves its copies apart for a tick */
static int injection_splits(int address)
{
    unsigned copies = injection_copies(address);

    return m.kind[address] == PLAIN && (m.inj_data & m.field_mask[address]) && copies != 7;
}

int vt_model_image_words(void) { return m.b.image_words; }
int vt_model_ecc_words(void) { return m.b.ecc_words; }
uint32_t vt_model_image_word(int image, int address) { return m.data[image][address & 0x1FF]; }
uint32_t vt_model_image_check(int image, int address) { return m.check[image][address & 0x1FF]; }

static void config_decode(void)
{
    struct config *c = &m.cfg;
    const struct build *b = &m.b;
    int status;
    uint32_t w;

    memset(c, 0, sizeof *c);

    w = image_read(ACTIVE, VT_IMG_RO_CTRL, &status);
    c->window = (w & VT_RO_WINDOW_LEN_MASK) >> VT_RO_WINDOW_LEN_SHIFT;
    if (c->window < 64)
        c->window = 64;
    c->busy_enable = (w & VT_RO_BUSY_ENABLE_MASK) >> VT_RO_BUSY_ENABLE_SHIFT;
    c->tower_step = (w & VT_RO_TOWER_STEP_MASK) >> VT_RO_TOWER_STEP_SHIFT;
    c->tower_enable = image_read(ACTIVE, VT_IMG_RO_TOWERS, &status) & ((1u << b->towers) - 1);
    c->pre_window = image_read(ACTIVE, VT_IMG_PU_CTRL, &status) & VT_PU_PRE_WINDOW_MASK;
    c->cno_threshold = image_read(ACTIVE, VT_IMG_ACD_CTRL, &status) & VT_ACD_CNO_MIN_MASK;
    w = image_read(ACTIVE, VT_IMG_MENU_CTRL, &status);
    c->request_mask = (w & VT_MENU_REQUEST_MASK_MASK) >> VT_MENU_REQUEST_MASK_SHIFT;
    c->spare_enable = (w & VT_MENU_SPARE_ENABLE_MASK) >> VT_MENU_SPARE_ENABLE_SHIFT;
    c->cal_source[0] = (w & VT_MENU_CAL_LO_SOURCE_MASK) >> VT_MENU_CAL_LO_SOURCE_SHIFT;
    c->cal_source[1] = (w & VT_MENU_CAL_HI_SOURCE_MASK) >> VT_MENU_CAL_HI_SOURCE_SHIFT;

    w = image_read(ACTIVE, VT_IMG_CAL_THRESHOLD, &status);
    c->cal_threshold[0] = (w & VT_CAL_LOW_MASK) >> VT_CAL_LOW_SHIFT;
    c->cal_threshold[1] = (w & VT_CAL_HIGH_MASK) >> VT_CAL_HIGH_SHIFT;
    w = image_read(ACTIVE, VT_IMG_CAL_CTRL, &status);
    c->cal_length = ((w & VT_CAL_SAMPLES_MASK) >> VT_CAL_SAMPLES_SHIFT) + 1;
    c->cal_delay = (w & VT_CAL_DELAY_MASK) >> VT_CAL_DELAY_SHIFT;
    c->cal_stretch = (w & VT_CAL_STRETCH_MASK) >> VT_CAL_STRETCH_SHIFT;
    c->cal_timeout = (w & VT_CAL_TIMEOUT_MASK) >> VT_CAL_TIMEOUT_SHIFT;
    c->cal_span = (w & VT_CAL_PEAK_SPAN_MASK) >> VT_CAL_PEAK_SPAN_SHIFT;

    w = image_read(ACTIVE, VT_IMG_L2_CTRL, &status);
    c->sample_value = (w & VT_L2_SAMPLE_MASK) >> VT_L2_SAMPLE_SHIFT;
    c->settle = (w & VT_L2_SETTLE_MASK) >> VT_L2_SETTLE_SHIFT;
    for (int k = 0; k < b->distance_classes; k++) {
        w = image_read(ACTIVE, VT_IMG_L2_LIMIT_BASE + k, &status);
        c->limit_min[k] = (uint8_t)((w & VT_L2_MIN_DIFF_MASK) >> VT_L2_MIN_DIFF_SHIFT);
        c->limit_max[k] = (uint8_t)((w & VT_L2_MAX_DIFF_MASK) >> VT_L2_MAX_DIFF_SHIFT);
    }

    for (unsigned k = 0; k < VT_NUM_IN_CLASSES; k++) {
        w = image_read(ACTIVE, (int)(VT_IMG_IN_CLASS_BASE + k), &status);
        c->stretch[k] = ((w & VT_IN_STRETCH_MASK) >> VT_IN_STRETCH_SHIFT) & (k == VT_CLASS_TRK ? 0x1FFu : 0x7Fu);
        c->filter[k] = (w & VT_IN_FILTER_MASK) >> VT_IN_FILTER_SHIFT;
        if (c->filter[k] == 0)
            c->filter[k] = 1;
        c->stale[k] = (w & VT_IN_STALE_MASK) >> VT_IN_STALE_SHIFT;
    }

    for (int t = 0; t < b->towers; t++) {
        w = image_read(ACTIVE, VT_IMG_TRK_BASE + t, &status);
        c->layer_mask[t] = (uint16_t)((w & VT_TRK_LAYER_MASK_MASK) >> VT_TRK_LAYER_MASK_SHIFT);
        c->or_mode[t] = (w & VT_TRK_OR_MODE) != 0;
        unsigned run = (w & VT_TRK_RUN_LEN_MASK) >> VT_TRK_RUN_LEN_SHIFT;
        c->run[t] = (uint8_t)(run < 2 ? 2 : run > 4 ? 4 : run);
    }

    for (int e = 0; e < ENGINES; e++) {
        w = image_read(ACTIVE, VT_IMG_ENGINE_BASE + e, &status);
        c->prescale[e] = (w & VT_ENGINE_PRESCALE_MASK) >> VT_ENGINE_PRESCALE_SHIFT;
        c->mode[e] = (w & VT_ENGINE_MODE_MASK) >> VT_ENGINE_MODE_SHIFT;
        c->filter_mask[e] = (w & VT_ENGINE_FILTER_MASK_MASK) >> VT_ENGINE_FILTER_MASK_SHIFT;
        c->scope[e] = (w & VT_ENGINE_SCOPE_MASK) >> VT_ENGINE_SCOPE_SHIFT;
        if (w & VT_ENGINE_INHIBIT)
            c->inhibit |= (uint16_t)(1u << e);
    }

    for (int ch = 0; ch < b->lines; ch++) {
        c->masked[ch] = (image_read(ACTIVE, VT_IMG_MASK_BASE + ch / 32, &status) >> (ch % 32)) & 1;
        c->delay[ch] = (image_read(ACTIVE, VT_IMG_DELAY_BASE + ch / 8, &status) >> (4 * (ch % 8))) & VT_DELAY_MASK;
    }

    for (unsigned i = 0; i < VT_NUM_TABLE_WORDS; i++) {
        w = image_read(ACTIVE, (int)(VT_IMG_TABLE_BASE + i), &status);
        c->table[2 * i] = (uint16_t)(w & 0xFFFF);
        c->table[2 * i + 1] = (uint16_t)(w >> 16);
        c->table_error[i] = status == 2;
    }

    for (int t = 0; t < b->towers; t++)
        for (int j = 0; j < b->map_words_per_tower; j++) {
            c->map[t][j] = image_read(ACTIVE, VT_IMG_MAP_BASE + t * b->map_words_per_tower + j, &status);
            c->map_error |= status == 2;
        }

    m.cfg_dirty = 0;

    /* keep the decoded image by the tick it is in use from */
    if (m.cfg_from[m.cfg_latest] != m.tick)
        m.cfg_latest = (m.cfg_latest + 1) % CONFIG_HISTORY;
    m.cfg_history[m.cfg_latest] = *c;
    memcpy(m.cfg_words[m.cfg_latest], m.data[ACTIVE], sizeof m.cfg_words[0]);
    m.cfg_from[m.cfg_latest] = m.tick;
}

/* Entry of the history in use on tick t, or -1 when t is older than every entry kept */
static int history_entry(long long t)
{
    int k = m.cfg_latest;

    for (int n = 0; n < CONFIG_HISTORY; n++, k = (k + CONFIG_HISTORY - 1) % CONFIG_HISTORY)
        if (m.cfg_from[k] <= t)
            return k;
    return -1;
}

/* The active image as the datapath reads it on tick t, t being at most a few ticks back */
static const struct config *config_at(long long t)
{
    int k = history_entry(t);

    if (k < 0) {
        model_error("active image of tick %lld is older than the history kept", t);
        k = (m.cfg_latest + 1) % CONFIG_HISTORY;
    }
    return &m.cfg_history[k];
}

unsigned vt_model_active_word_at(int address, long long tick)
{
    int k = history_entry(tick);

    if (address < 0 || address >= PLAIN_WORDS || m.kind[address] != PLAIN) {
        model_error("active word 0x%03x asked for on tick %lld is not a plain word", (unsigned)address, tick);
        return 0;
    }
    if (tick > m.tick) {
        model_error("active word 0x%03x asked for on tick %lld, after the model's tick %lld", (unsigned)address,
                    tick, m.tick);
        return 0;
    }
    if (k < 0) {
        model_error("active word 0x%03x of tick %lld is older than the history kept", (unsigned)address, tick);
        return 0;
    }
    return m.cfg_words[k][address];
}

/* Bounded events */

/*
 * Where the specification bounds a tick instead of fixing it, the model
 * keeps its own pick and a span per register field: before lo the field
 * holds its old value, from hi its new one, and in between either. Reads
 * and irq_o pin a span when they show which side it is on, so a field that
 * moves back or moves late still fails. Ticks here are the ticks on which
 * a register holds the value (the setup tick of a local read, the access
 * tick of a window read).
 */
#define NEVER (1LL << 60)

/* Bounds from the specification alone, before any pin */
static long long span_bound_lo(int i)
{
    const struct span *s = &m.span[i];
    long long lo = s->lo;

    if (s->parent >= 0 && span_bound_lo(s->parent) + s->dlo > lo)
        lo = span_bound_lo(s->parent) + s->dlo;
    return lo;
}

static long long span_bound_hi(int i)
{
    const struct span *s = &m.span[i];
    long long hi = s->hi;

    if (s->parent >= 0) {
        long long parent = span_bound_hi(s->parent);
        if (parent < NEVER && parent + s->dhi < hi)
            hi = parent + s->dhi;
        if (parent >= NEVER && s->close == CLOSE_PARENT)
            hi = NEVER;
    }
    return hi;
}

static long long span_lo(int i)
{
    long long lo = span_bound_lo(i);

    return m.span[i].pin_lo > lo ? m.span[i].pin_lo : lo;
}

static long long span_hi(int i)
{
    long long hi = span_bound_hi(i);

    return m.span[i].pin_hi < hi ? m.span[i].pin_hi : hi;
}

static void model_error(const char *format, ...)
{
    va_list args;
    char text[sizeof m.error[0]];

    va_start(args, format);
    vsnprintf(text, sizeof text, format, args);
    va_end(args);
    trace("check error: %s", text);
    if (m.error_count < ERROR_QUEUE)
        snprintf(m.error[(m.error_head + m.error_count++) % ERROR_QUEUE], sizeof m.error[0], "%s", text);
}

/*
 * Take a fresh span, or once the table is full a retired one. A retired
 * span stays put while a live span takes its bounds from it, and so do the
 * interrupt spans that irq_o of this tick is still to be checked against.
 */
static int span_slot(void)
{
    uint8_t kept[SPAN_MAX];

    if (m.spans < SPAN_MAX)
        return m.spans++;
    memset(kept, 0, sizeof kept);
    for (int i = 0; i < m.spans; i++) {
        if (m.span[i].done)
            continue;
        for (int k = m.span[i].parent; k >= 0; k = m.span[k].parent)
            kept[k] = 1;
        for (int k = m.span[i].source; k >= 0; k = m.span[k].parent)
            kept[k] = 1;
    }
    for (int k = 0; k < m.irq_count; k++)
        kept[m.irq_list[k]] = 1;
    for (int i = 0; i < m.spans; i++)
        if (m.span[i].done && !kept[i])
            return i;
    return -1;
}

static int span_new(const char *what, unsigned addr, uint32_t mask, uint32_t old_value, uint32_t new_value,
                    long long lo, long long hi)
{
    struct span *s;
    int slot = span_slot();

    if (slot < 0) {
        model_error("more than %d bounded events open at once", SPAN_MAX);
        return SPAN_MAX - 1;
    }
    s = &m.span[slot];
    memset(s, 0, sizeof *s);
    s->what = what;
    s->addr = addr;
    s->mask = mask;
    s->old_value = old_value & mask;
    s->new_value = new_value & mask;
    s->kind = SPAN_SET;
    s->lo = lo;
    s->hi = hi;
    s->parent = -1;
    s->close = CLOSE_FIXED;
    s->nominal = -1;
    s->key = -1;
    s->source = -1;
    s->pin_lo = -NEVER;
    s->pin_hi = NEVER;
    trace("span %d: %s, 0x%04x mask 0x%08x from %lld to %lld", slot, what, addr, mask, lo, hi);
    return slot;
}

/* A span whose bounds follow another's, shifted by dlo and dhi */
static int span_child(int parent, const char *what, unsigned addr, uint32_t mask, uint32_t old_value,
                      uint32_t new_value, long long dlo, long long dhi)
{
    int i = span_new(what, addr, mask, old_value, new_value, -NEVER, NEVER);

    m.span[i].parent = parent;
    m.span[i].dlo = dlo;
    m.span[i].dhi = dhi;
    m.span[i].close = CLOSE_PARENT;
    return i;
}

/* Interrupt bits are set spans: the model's own tick is found by reading the bit */
static int span_irq(int parent, const char *what, uint32_t bit, long long dlo, long long dhi)
{
    return span_child(parent, what, VT_REG_IRQ_STATUS, bit, 0, bit, dlo, dhi);
}

/* Other fields toggle or count, and the model names its own tick through the key */
static int span_change(int parent, const char *what, unsigned addr, uint32_t mask, uint32_t delta, int kind,
                       int key, long long dlo, long long dhi)
{
    int i = span_child(parent, what, addr, mask, 0, delta, dlo, dhi);

    m.span[i].kind = kind;
    m.span[i].new_value = delta;
    m.span[i].key = key;
    return i;
}

static int span_open(int i, long long t)
{
    return !m.span[i].done && t >= span_lo(i) && t < span_hi(i);
}

/* A value under one choice (1 new, 0 old) of span i, read on tick t */
static uint32_t span_apply(int i, uint32_t value, int choice, long long t)
{
    const struct span *s = &m.span[i];
    int nominal = s->nominal >= 0 && t >= s->nominal;
    uint32_t field = value & s->mask;

    if (s->kind == SPAN_SET)
        return (value & ~s->mask) | (choice ? s->new_value : s->old_value);
    if (s->kind == SPAN_PULSE)
        nominal = s->nominal >= 0 && t == s->nominal;
    if (choice == nominal)
        return value;
    if (s->kind == SPAN_XOR || s->kind == SPAN_PULSE)
        return value ^ s->new_value;
    field = choice ? field + s->new_value : field - s->new_value;
    return (value & ~s->mask) | (field & s->mask);
}

/*
 * Check a value read on tick t against every choice of the spans on its
 * address, and pin each span that all matching choices agree on. Returns
 * 1 when the value is allowed. The allowed values go into m.allowed.
 */
static int spans_check(unsigned addr, long long t, uint32_t nominal, uint32_t seen, uint32_t ignore)
{
    int list[12], choices[12], count = 0, matched = 0;
    int agree_new[12], agree_old[12];
    size_t used = 0;

    for (int i = 0; i < m.spans; i++) {
        if (m.span[i].done || m.span[i].addr != addr)
            continue;
        if (count == 12) {
            model_error("more than 12 bounded events on register 0x%04x", addr);
            return 1;
        }
        list[count] = i;
        choices[count] = t < span_lo(i) ? 1 : t >= span_hi(i) ? 2 : 3;
        /* a pulse is low outside its span, and high on a span of one tick */
        if (m.span[i].kind == SPAN_PULSE)
            choices[count] = choices[count] != 3 ? 1 : span_hi(i) - span_lo(i) == 1 ? 2 : 3;
        agree_new[count] = agree_old[count] = 0;
        count++;
    }

    m.allowed[0] = 0;
    for (unsigned combo = 0; combo < (1u << count); combo++) {
        uint32_t value = nominal;
        int legal = 1;

        for (int k = 0; k < count; k++) {
            int choice = (combo >> k) & 1;
            if (!((choices[k] >> choice) & 1))
                legal = 0;
        }
        if (!legal)
            continue;
        for (int k = 0; k < count; k++)
            value = span_apply(list[k], value, (combo >> k) & 1, t);
        if (used + 12 < sizeof m.allowed && !strstr(m.allowed, "...")) {
            char item[16];
            snprintf(item, sizeof item, "%08x", value);
            if (!strstr(m.allowed, item))
                used += (size_t)snprintf(m.allowed + used, sizeof m.allowed - used, "%s%s", used ? " " : "", item);
        }
        if (((value ^ seen) & ~ignore) != 0)
            continue;
        matched = 1;
        for (int k = 0; k < count; k++) {
            if ((combo >> k) & 1)
                agree_new[k] = 1;
            else
                agree_old[k] = 1;
        }
    }
    if (!matched)
        return 0;

    for (int k = 0; k < count; k++) {
        struct span *s = &m.span[list[k]];
        if (choices[k] != 3)
            continue;
        if (s->kind == SPAN_PULSE) {
            /* a pulse seen high fixes its tick, one seen low pins nothing */
            if (agree_new[k] && !agree_old[k]) {
                trace("span %d pinned: pulse on %lld", list[k], t);
                s->pin_lo = t;
                s->pin_hi = t + 1;
            }
            continue;
        }
        if (agree_new[k] && !agree_old[k] && t < s->pin_hi) {
            trace("span %d pinned: new by %lld", list[k], t);
            s->pin_hi = t;
        } else if (agree_old[k] && !agree_new[k] && t + 1 > s->pin_lo) {
            trace("span %d pinned: old on %lld", list[k], t);
            s->pin_lo = t + 1;
        }
    }
    return 1;
}

/*
 * Note the tick on which the model's own trajectory shows each set span,
 * and retire a span once both the bound and the model's own tick are past.
 * A span pinned early by the RTL stays open until the model catches up.
 */
static void spans_follow(long long t)
{
    for (int i = 0; i < m.spans; i++) {
        struct span *s = &m.span[i];
        long long hi = span_hi(i), bound = span_bound_hi(i);
        int lag = s->addr < 4 * LOCAL_WORDS ? 0 : 1;

        if (s->done)
            continue;
        if (s->kind == SPAN_SET && s->nominal < 0 && s->addr < 4 * LOCAL_WORDS &&
            (m.held[s->addr >> 2] & s->mask) == s->new_value) {
            s->nominal = t;
            if (s->close == CLOSE_NOMINAL)
                s->hi = t;
        }
        if (hi >= NEVER || t < hi + lag)
            continue;
        if (s->nominal >= 0 && t >= s->nominal + lag)
            s->done = 1;
        else if (bound < NEVER && t >= bound + lag + 1) {
            model_error("the model's own %s comes after its bound, tick %lld", s->what, bound);
            s->done = 1;
        }
    }
}

/*
 * A switch that waits for a quiet tick after a bounded pending tick: its
 * first possible tick is the first quiet tick from the earliest pending
 * tick, and its last the first quiet tick from the latest.
 */
static void spans_quiet(long long t, int quiet)
{
    for (int i = 0; i < m.spans; i++) {
        struct span *s = &m.span[i];
        if (s->done || s->close != CLOSE_QUIET || !quiet)
            continue;
        if (s->lo >= NEVER && t >= span_lo(s->source))
            s->lo = t + s->offset;
        if (s->hi >= NEVER && span_hi(s->source) < NEVER && t >= span_hi(s->source)) {
            s->hi = t + s->offset;
            s->close = CLOSE_FIXED;
        }
    }
}

/* A request formed while a switch tick is still open cannot be judged */
static void spans_request(long long t)
{
    for (int i = 0; i < m.spans; i++) {
        const struct span *s = &m.span[i];
        if (s->done || s->source < 0 || s->lo >= NEVER || s->lo == s->hi)
            continue;
        if (s->hi >= NEVER || t <= s->hi - s->offset + BLOCK_TICKS - 1) {
            model_error("request formed on tick %lld while the %s is bounded, not fixed", t, s->what);
            return;
        }
    }
}

static int span_quiet(int source, const char *what, unsigned addr, uint32_t mask, uint32_t delta, int kind,
                      int key, int offset)
{
    int i = span_new(what, addr, mask, 0, delta, NEVER, NEVER);

    m.span[i].kind = kind;
    m.span[i].new_value = delta;
    m.span[i].key = key;
    m.span[i].close = CLOSE_QUIET;
    m.span[i].source = source;
    m.span[i].offset = offset;
    return i;
}

/* Close spans that end after a number of idle scrubber ticks */
static void spans_scrub_idle(long long t)
{
    for (int i = 0; i < m.spans; i++) {
        struct span *s = &m.span[i];
        if (!s->done && s->close == CLOSE_IDLE && --s->idle_left <= 0) {
            s->hi = t + s->offset;
            s->close = CLOSE_FIXED;
        }
    }
}

/* Note the model's own tick of the spans that a model event names by key */
static void spans_key(int key, long long t)
{
    for (int i = 0; i < m.spans; i++)
        if (!m.span[i].done && m.span[i].key == key && m.span[i].nominal < 0) {
            m.span[i].nominal = t;
            if (m.span[i].close == CLOSE_NOMINAL)
                m.span[i].hi = t;
        }
}

/* irq_o of tick t from IRQ_STATUS and IRQ_ENABLE of tick t - 1, over the choices of open spans */
static void irq_expect(long long previous)
{
    int count = 0;

    m.irq_must = 1;
    m.irq_may = 0;
    m.irq_tick = previous;
    for (int i = 0; i < m.spans; i++)
        if (!m.span[i].done && m.span[i].addr == VT_REG_IRQ_STATUS && (m.span[i].mask & m.irq_enable)) {
            if (count == IRQ_SPANS) {
                model_error("more than %d bounded interrupt events at once", IRQ_SPANS);
                break;
            }
            m.irq_list[count++] = i;
        }
    m.irq_count = count;
    for (unsigned combo = 0; combo < (1u << count); combo++) {
        uint32_t value = m.irq_status;
        int legal = 1;

        for (int k = 0; k < count; k++) {
            int i = m.irq_list[k], choice = (combo >> k) & 1;
            if ((choice && previous < span_lo(i)) || (!choice && previous >= span_hi(i)))
                legal = 0;
            value = span_apply(i, value, choice, previous);
        }
        if (!legal)
            continue;
        m.irq_must &= (value & m.irq_enable) != 0;
        m.irq_may |= (value & m.irq_enable) != 0;
    }
}

/* Check the level seen on irq_o and pin the spans it decides */
static int irq_check(int level)
{
    int agree_new = 0, agree_old = 0;
    long long previous = m.irq_tick;

    if (level ? !m.irq_may : m.irq_must)
        return 0;
    for (unsigned combo = 0; combo < (1u << m.irq_count); combo++) {
        uint32_t value = m.irq_status_before;
        int legal = 1;

        for (int k = 0; k < m.irq_count; k++) {
            int i = m.irq_list[k], choice = (combo >> k) & 1;
            if ((choice && previous < span_lo(i)) || (!choice && previous >= span_hi(i)))
                legal = 0;
            value = span_apply(i, value, choice, previous);
        }
        if (!legal || ((value & m.irq_enable_before) != 0) != level)
            continue;
        agree_new |= (int)combo;
        agree_old |= (int)~combo;
    }
    for (int k = 0; k < m.irq_count; k++) {
        struct span *s = &m.span[m.irq_list[k]];
        int seen_new = (agree_new >> k) & 1, seen_old = (agree_old >> k) & 1;

        if (seen_new && !seen_old && previous < s->pin_hi) {
            trace("span %d pinned by irq_o: set by %lld", m.irq_list[k], previous);
            s->pin_hi = previous;
        } else if (seen_old && !seen_new && previous + 1 > s->pin_lo) {
            s->pin_lo = previous + 1;
        }
    }
    return 1;
}

/* Detector run timing on an otherwise idle staging bus */
enum {
    DETECT_SETUP_TICKS = 8,
    DETECT_WRITE_TICKS = 6,
    DETECT_SCAN_PER_TICK = 8,
    IMAGE_READ_TICKS = 5
};

/*
 * Noisy-channel detector runs. A run adds its proposed bits to staging in
 * ascending channel order, so a staging read returns the old word with a
 * prefix of the proposals, and the prefix never shrinks. A run from tick s
 * that proposes P channels holds its last bit from s + 9 + 6P + (N - P) / 8,
 * plus one tick for every tick it waits on the lock.
 */
static void detect_start(long long s, long long t, const uint16_t *channels, int count)
{
    struct detect_run *r = &m.run;

    if (r->open && (r->unbounded || r->end > t) && (r->written_lo < r->count || r->proposed_lo < r->count))
        model_error("detector run started on tick %lld while the run of tick %lld may still be writing", t,
                    r->start);
    r->open = 1;
    r->stopped = 0;
    r->unbounded = 0;
    r->start = t;
    r->end = s + DETECT_SETUP_TICKS + 1 + DETECT_WRITE_TICKS * (long long)count +
             (m.b.lines - count) / DETECT_SCAN_PER_TICK;
    r->count = count;
    memcpy(r->channel, channels, sizeof r->channel[0] * (size_t)count);
    for (int j = 0; j < m.b.mask_words; j++)
        r->old_word[j] = m.data[STAGING][VT_IMG_MASK_BASE + j];
    memset(r->flip, 0, sizeof r->flip);
    r->old_proposals = m.mon_proposals;
    r->written_lo = 0;
    r->proposed_lo = 0;
    trace("detector run of %d proposals, complete by %lld", count, r->end);
}

static int detect_open(long long t)
{
    return m.run.open && t >= m.run.start && (m.run.stopped || m.run.unbounded || t < m.run.end);
}

/*
 * The specification gives no figure for the delay of a run by an APB
 * image access, a monitor window read, a rollback or fallback walk or an
 * injection. After any of them the model drops the run's end and checks
 * only the order of its writes.
 */
static void detect_disturbed(long long t, const char *what)
{
    struct detect_run *r = &m.run;

    if (!r->open || r->stopped || r->unbounded || t < r->start || t >= r->end)
        return;
    if (r->written_lo == r->count && r->proposed_lo == r->count)
        return;
    r->unbounded = 1;
    trace("detector run of tick %lld delayed by %s, end not bounded", r->start, what);
}

/*
 * An injection that changes the vote of a staging mask word during a run
 * lands after an unknown number of the run's writes, no fewer than the
 * reads had shown when it lands. A proposal that read the word before the
 * injection and writes it after takes the injected word, so it counts as a
 * write after the injection. Two such injections into one word share the
 * split of the first.
 */
static void detect_injected(int address, uint32_t flip)
{
    struct detect_run *r = &m.run;
    int word = address - (int)VT_IMG_MASK_BASE;

    if (!flip || word < 0 || word >= m.b.mask_words || !detect_open(m.tick))
        return;
    if (!r->flip[word])
        r->flip_lo[word] = r->written_lo;
    r->flip[word] ^= flip;
}

/* Check a staging mask word read during a run, k writes in and any injection after split of them */
static int detect_check_word(int word, uint32_t seen)
{
    struct detect_run *r = &m.run;
    uint32_t proposed[MAX_LINES + 1], flip = r->flip[word];
    size_t used = 0;

    proposed[0] = 0;
    for (int k = 0; k < r->count; k++)
        proposed[k + 1] = proposed[k] | (r->channel[k] / 32 == word ? 1u << (r->channel[k] % 32) : 0);

    m.allowed[0] = 0;
    for (int k = r->written_lo; k <= r->count; k++)
        for (int split = flip ? r->flip_lo[word] : k; split <= k; split++) {
            uint32_t value = ((r->old_word[word] | proposed[split]) ^ flip) | (proposed[k] & ~proposed[split]);
            char item[16];

            snprintf(item, sizeof item, "%08x", value);
            if (used + 12 < sizeof m.allowed && !strstr(m.allowed, item))
                used += (size_t)snprintf(m.allowed + used, sizeof m.allowed - used, "%s%s", used ? " " : "", item);
            if (value == seen) {
                r->written_lo = k;
                return 1;
            }
        }
    return 0;
}

static int detect_check_proposals(uint32_t seen)
{
    struct detect_run *r = &m.run;

    snprintf(m.allowed, sizeof m.allowed, "%u..%u", r->old_proposals + (unsigned)r->proposed_lo,
             r->old_proposals + (unsigned)r->count);
    m.allowed_range = r->proposed_lo < r->count;
    if (seen < r->old_proposals + (unsigned)r->proposed_lo || seen > r->old_proposals + (unsigned)r->count)
        return 0;
    r->proposed_lo = (int)(seen - r->old_proposals);
    return 1;
}

/*
 * Uncorrectable words seen by the scrubber. Each is read once in every
 * 2E scrubber ticks, so after n such ticks it has been counted between
 * (n - SCRUB_LAG) / 2E and n / 2E + 1 times, less one for every switch
 * that may have dropped a read in flight.
 */
static void slot_add(int image, int address, long long start_delay)
{
    for (int i = 0; i < SLOTS; i++)
        if (!m.slot[i].used) {
            memset(&m.slot[i], 0, sizeof m.slot[i]);
            m.slot[i].used = 1;
            m.slot[i].live = 1;
            m.slot[i].image = image;
            m.slot[i].address = address;
            m.slot[i].delay = start_delay;
            return;
        }
    model_error("more than %d uncorrectable words to follow", SLOTS);
}

static void slots_scrub_tick(void)
{
    for (int i = 0; i < SLOTS; i++) {
        struct slot *s = &m.slot[i];
        if (!s->used || !s->live)
            continue;
        s->ticks_max++;
        if (s->delay > 0)
            s->delay--;
        else
            s->ticks_min++;
    }
}

static void slots_nominal_read(int image, int address)
{
    for (int i = 0; i < SLOTS; i++)
        if (m.slot[i].used && m.slot[i].live && m.slot[i].image == image && m.slot[i].address == address)
            m.slot[i].nominal++;
}

/* A switch copies images: follow the bad words into the image they are copied to */
static void slots_switch(int kind)
{
    int moved[SLOTS], count = 0;
    int to = kind == SWITCH_COMMIT ? LASTGOOD : ACTIVE;

    for (int i = 0; i < SLOTS; i++) {
        struct slot *s = &m.slot[i];
        if (!s->used || !s->live)
            continue;
        s->switches++;
        if (s->image == to)
            s->live = 0;
        else if (s->image == (kind == SWITCH_COMMIT ? ACTIVE : LASTGOOD)) {
            moved[count++] = s->address;
            if (kind == SWITCH_COMMIT)
                s->live = 0;
        }
    }
    for (int k = 0; k < count; k++)
        slot_add(to, moved[k], 0);
}

static void slots_range(long long *low, long long *high)
{
    long long period = 2LL * m.b.ecc_words;

    *low = *high = 0;
    for (int i = 0; i < SLOTS; i++) {
        const struct slot *s = &m.slot[i];
        long long least, most;
        if (!s->used)
            continue;
        least = s->ticks_min > SCRUB_LAG ? (s->ticks_min - SCRUB_LAG) / period - s->switches : 0;
        most = s->ticks_max / period + 1;
        *low += (least < 0 ? 0 : least) - s->nominal;
        *high += most - s->nominal;
    }
}

static int injection_open(void)
{
    for (int i = 0; i < m.spans; i++)
        if (!m.span[i].done && m.span[i].addr == VT_REG_INJ_CTRL && m.tick < span_hi(i))
            return 1;
    return 0;
}

/* Let a span end once the scrubber has had every word of both images, plus its result lag */
static int span_scrubbed(int i, int offset)
{
    m.span[i].close = CLOSE_IDLE;
    m.span[i].dhi = NEVER;
    m.span[i].idle_left = 2LL * m.b.ecc_words + SCRUB_START + SCRUB_LAG;
    m.span[i].offset = offset;
    return i;
}

static int irq_free(uint32_t bit)
{
    uint32_t pending = m.irq_pending[0] | m.irq_pending[1] | m.irq_pending[2] | m.irq_pending[3];

    return !((m.irq_status | pending) & bit);
}

/*
 * Spans of a fallback caused by an active word found uncorrectable within
 * flag: the walk over last-good ends E + 4 or E + 5 ticks after the flag
 * shows, and the switch comes on the first quiet tick after that.
 */
static void fallback_spans(int flag)
{
    int walk_end;
    long long e = m.b.ecc_words;

    span_change(flag, "fallback walk start", VT_REG_CFG_STATUS, VT_STATUS_VERIFYING, VT_STATUS_VERIFYING, SPAN_XOR,
                EVENT_ACTIVE_FLAG * 4096, 0, 0);
    walk_end = span_change(flag, "fallback walk end", VT_REG_CFG_STATUS, VT_STATUS_VERIFYING, VT_STATUS_VERIFYING,
                           SPAN_XOR, EVENT_WALK_END * 4096 + 1, e + 4, e + 5);
    span_change(flag, "fallback pending", VT_REG_CFG_STATUS, VT_STATUS_PENDING, VT_STATUS_PENDING, SPAN_XOR,
                EVENT_WALK_END * 4096 + 1, e + 4, e + 5);
    span_quiet(walk_end, "fallback switch", VT_REG_CFG_STATUS, VT_STATUS_PENDING | VT_STATUS_ACTIVE_DERR,
               VT_STATUS_PENDING | VT_STATUS_ACTIVE_DERR, SPAN_XOR, EVENT_SWITCH * 4096, 1);
    span_quiet(walk_end, "fallback epoch", VT_REG_CFG_STATUS, VT_STATUS_EPOCH_MASK, 1u << VT_STATUS_EPOCH_SHIFT,
               SPAN_ADD, EVENT_SWITCH * 4096, 1);
    if (irq_free(VT_IRQ_SWITCH))
        span_quiet(walk_end, "switch interrupt", VT_REG_IRQ_STATUS, VT_IRQ_SWITCH, VT_IRQ_SWITCH, SPAN_SET, -1, 2);
    if (irq_free(VT_IRQ_FALLBACK))
        span_quiet(walk_end, "fallback interrupt", VT_REG_IRQ_STATUS, VT_IRQ_FALLBACK, VT_IRQ_FALLBACK, SPAN_SET, -1, 2);
}

/*
 * Spans of a copy disagreement on the tick the injection lands. The flag
 * is high on one tick, the count adds one on the tick after, and the
 * interrupt is set two ticks after the flag rises. A count that is
 * saturated, or will be by the rises before, gets no span.
 */
static void upset_spans(int done, uint32_t flag)
{
    int open = 0, serial = m.inject_serial & 4095;

    for (int i = 0; i < m.spans; i++)
        if (!m.span[i].done && m.span[i].addr == VT_REG_CFG_UPSETS && m.span[i].nominal < 0)
            open++;
    span_change(done, "copy disagreement flag", VT_REG_CFG_UPSET_FLAGS, flag, flag, SPAN_PULSE,
                EVENT_UPSET_FLAG * 4096 + serial, UPSET_FLAG_LAG, UPSET_FLAG_LAG + 1);
    if (m.upset_count + (uint32_t)open < VT_UPSETS_COUNT_MASK)
        span_change(done, "copy disagreement count", VT_REG_CFG_UPSETS, VT_UPSETS_COUNT_MASK, 1, SPAN_ADD,
                    EVENT_UPSET_COUNT * 4096 + serial, UPSET_COUNT_LAG, UPSET_COUNT_LAG);
    if (irq_free(VT_IRQ_UPSET))
        span_irq(done, "copy disagreement interrupt", VT_IRQ_UPSET, UPSET_FLAG_LAG + IRQ_LAG,
                 UPSET_FLAG_LAG + IRQ_LAG);
}

/*
 * Spans of an injection started on access tick w: the injection is done
 * exactly on w + 7 unless a switch restarts it, an active map word it
 * spoils is found within FALLBACK_BOUND ticks of that, and any other error
 * waits for the scrubber.
 */
static void inject_spans(long long w)
{
    int image = (int)((m.inj_ctrl & VT_INJ_IMAGE_MASK) >> VT_INJ_IMAGE_SHIFT);
    int address = (int)((m.inj_ctrl & VT_INJ_ADDR_MASK) >> VT_INJ_ADDR_SHIFT);
    int key = image * 512 + address, done, flag, before, after;
    int scrubbing = (m.scrub_ctrl & VT_SCRUB_ENABLE) != 0;
    uint32_t mask, data, check, corrected;
    unsigned window;

    done = span_new("injection", VT_REG_INJ_CTRL, VT_INJ_START, VT_INJ_START, 0, w + INJECT_TICKS, w + INJECT_TICKS);
    if (image > LASTGOOD || m.kind[address] == HOLE)
        return;
    mask = m.field_mask[address];
    window = window_base(image) + 4u * (unsigned)address;
    if (injection_vote_flip(address))
        span_change(done, "injected word", window, mask, injection_vote_flip(address), SPAN_XOR,
                    EVENT_LAND * 4096 + key, 0, 0);
    if (injection_splits(address))
        upset_spans(done, VT_UPSET_FLAG((unsigned)upset_unit(address), (unsigned)image));
    if (image == STAGING || m.kind[address] != ECC)
        return;

    /* predict what the scrubber and the datapath will find */
    data = m.data[image][address] ^ (m.inj_data & mask);
    check = (m.check[image][address] ^ m.inj_check) & VT_INJ_CHECK_MASK;
    before = vt_model_secded_decode(m.data[image][address], m.check[image][address], &corrected);
    after = vt_model_secded_decode(data, check, &corrected);
    if (before != 0 || after == 0)
        return;
    if (after == 1) {
        if (!scrubbing)
            return;
        if (irq_free(VT_IRQ_SCRUB_FIX))
            span_scrubbed(span_irq(done, "scrub-fix interrupt", VT_IRQ_SCRUB_FIX, 2, NEVER), 2);
        span_scrubbed(span_change(done, "corrected count", VT_REG_SCRUB_STATUS, VT_SCRUB_FIXED_MASK, 1, SPAN_ADD,
                                  EVENT_SCRUB_FIX * 4096 + key, 1, NEVER), 1);
        if (m.inj_data & mask)
            span_scrubbed(span_change(done, "scrubbed word", window, mask, m.inj_data & mask, SPAN_XOR,
                                      EVENT_SCRUB_FIX * 4096 + key, 1, NEVER), 1);
        return;
    }

    slot_add(image, address, SCRUB_START);
    if (image == LASTGOOD) {
        if (!m.lastgood_valid || !scrubbing)
            return;
        span_scrubbed(span_change(done, "last-good invalid", VT_REG_CFG_STATUS, VT_STATUS_LASTGOOD_VALID,
                                  VT_STATUS_LASTGOOD_VALID, SPAN_XOR, EVENT_LASTGOOD_LOST * 4096, 1, NEVER), 1);
        if (irq_free(VT_IRQ_LASTGOOD_ECC))
            span_scrubbed(span_irq(done, "last-good-ECC interrupt", VT_IRQ_LASTGOOD_ECC, 2, NEVER), 2);
        return;
    }
    if (m.active_flag)
        return;

    /* every map word is decoded on every tick, other words wait for the scrubber */
    if (address >= (int)VT_IMG_MAP_BASE) {
        flag = span_change(done, "active double-error flag", VT_REG_CFG_STATUS, VT_STATUS_ACTIVE_DERR,
                           VT_STATUS_ACTIVE_DERR, SPAN_XOR, EVENT_ACTIVE_FLAG * 4096, 0, FALLBACK_BOUND);
        if (irq_free(VT_IRQ_ACTIVE_ECC))
            span_irq(done, "active-ECC interrupt", VT_IRQ_ACTIVE_ECC, 2, FALLBACK_BOUND + 2);
    } else {
        if (!scrubbing)
            return;
        flag = span_scrubbed(span_change(done, "active double-error flag", VT_REG_CFG_STATUS, VT_STATUS_ACTIVE_DERR,
                                         VT_STATUS_ACTIVE_DERR, SPAN_XOR, EVENT_ACTIVE_FLAG * 4096, 0, NEVER), 1);
        if (irq_free(VT_IRQ_ACTIVE_ECC))
            span_scrubbed(span_irq(done, "active-ECC interrupt", VT_IRQ_ACTIVE_ECC, 2, NEVER), 2);
    }
    if (m.lastgood_valid)
        fallback_spans(flag);
}

/*
 * A rollback over an uncorrectable last-good word: the check may end as
 * soon as it has read the word, or run to the end of the walk as a clean
 * one does.
 */
static void rollback_spans(long long command_tick)
{
    int first = -1, status, error;

    for (int i = 0; i < m.b.ecc_words && first < 0; i++) {
        image_read(LASTGOOD, m.ecc_order[i], &status);
        if (status == 2)
            first = i;
    }
    if (first < 0)
        return;
    error = span_new("rollback check error", VT_REG_CFG_STATUS, VT_STATUS_ERROR_MASK,
                     (uint32_t)m.last_error << VT_STATUS_ERROR_SHIFT, (uint32_t)VT_ERR_LASTGOOD_ECC << VT_STATUS_ERROR_SHIFT,
                     command_tick + 2 + first, NEVER);
    m.span[error].close = CLOSE_NOMINAL;
    span_change(error, "rollback check end", VT_REG_CFG_STATUS, VT_STATUS_VERIFYING, VT_STATUS_VERIFYING, SPAN_XOR,
                EVENT_WALK_END * 4096, 0, 0);
    span_change(error, "last-good invalid", VT_REG_CFG_STATUS, VT_STATUS_LASTGOOD_VALID, VT_STATUS_LASTGOOD_VALID,
                SPAN_XOR, EVENT_LASTGOOD_LOST * 4096, 0, 0);
    if (irq_free(VT_IRQ_LASTGOOD_ECC))
        span_irq(error, "last-good-ECC interrupt", VT_IRQ_LASTGOOD_ECC, 1, 1);
}

/* Configuration control */

/* Set interrupt bits two ticks after their event */
static void raise(uint32_t bits, long long event)
{
    m.irq_pending[(event + IRQ_LAG) & 3] |= bits;
}

static void refuse(int code)
{
    trace("command refused, code %d", code);
    m.last_error = code;
    raise(VT_IRQ_CMD_ERR, m.tick);
}

/* Sample the bound as the register holds it when the switch becomes pending */
static void pending_start(long long t)
{
    m.pending_since = t;
    m.pending_bound = m.cfg_bound & VT_CFG_BOUND_MASK;
}

static void walk_begin(int kind, long long command_tick)
{
    m.walk = kind;
    m.walk_start = command_tick + 1;
    m.walk_remaining = kind == WALK_ARM ? m.b.image_words : m.b.ecc_words;
    m.walk_result = -1;
}

static int window_open_at(long long t)
{
    return m.window_valid && m.window_accept < t && t <= m.window_last;
}

static int quiet_at(long long t)
{
    return m.last_formed < t - DECISION_LAG && !window_open_at(t);
}

static void lastgood_lost(long long event)
{
    if (!m.lastgood_valid)
        return;
    trace("last-good invalid");
    m.lastgood_valid = 0;
    spans_key(EVENT_LASTGOOD_LOST * 4096, m.tick);
    raise(VT_IRQ_LASTGOOD_ECC, event);
    if (m.walk == WALK_ROLLBACK || m.walk == WALK_FALLBACK)
        m.walk = WALK_NONE;
    if (m.pending == SWITCH_ROLLBACK || m.pending == SWITCH_FALLBACK)
        m.pending = SWITCH_NONE;
}

/*
 * Flag the first uncorrectable word read from active and fall back when
 * last-good allows. Cancelling an arm here also unlocks staging, as a
 * disarm would.
 */
static void active_error(long long t)
{
    if (m.active_flag)
        return;
    trace("active double-error flag set");
    m.active_flag = 1;
    spans_key(EVENT_ACTIVE_FLAG * 4096, m.tick);
    raise(VT_IRQ_ACTIVE_ECC, t);
    if (!m.lastgood_valid)
        return;
    m.armed = 0;
    m.locked = 0;
    m.pending = SWITCH_NONE;
    walk_begin(WALK_FALLBACK, t);
}

/*
 * Refusal codes are checked in this order: a bad key before a switch
 * under way before not armed, and no valid last-good before busy. A
 * commit during an arm walk is refused as not armed, and one during a
 * last-good walk as busy. A disarm with nothing to cancel is refused as
 * not armed, and one that meets a rollback or fallback as busy.
 */
static void command_execute(long long t)
{
    int busy = m.walk != WALK_NONE || m.armed || m.pending != SWITCH_NONE;
    int restoring = m.walk == WALK_ROLLBACK || m.walk == WALK_FALLBACK;

    if (m.command == COMMAND_KEY) {
        if (m.command_value != VT_COMMIT_KEY)
            refuse(VT_ERR_BAD_KEY);
        else if (m.pending != SWITCH_NONE || restoring)
            refuse(VT_ERR_BUSY);
        else if (!m.armed)
            refuse(VT_ERR_NOT_ARMED);
        else {
            m.armed = 0;
            m.pending = SWITCH_COMMIT;
            pending_start(t);
        }
        return;
    }

    switch (m.command_value) {
    case VT_CMD_ARM:
        /* an injection still running would write staging after the lock */
        if (busy || m.inject_due >= 0)
            refuse(VT_ERR_BUSY);
        else {
            m.locked = 1;
            walk_begin(WALK_ARM, t);
        }
        break;

    case VT_CMD_DISARM:
        /* The decision tick is known here because quiet_at() reads only earlier ticks */
        if (m.pending == SWITCH_COMMIT && quiet_at(t))
            refuse(VT_ERR_BUSY);
        else if (m.walk == WALK_ARM || m.armed || m.pending == SWITCH_COMMIT) {
            if (m.walk == WALK_ARM)
                m.walk = WALK_NONE;
            m.armed = 0;
            m.pending = SWITCH_NONE;
            m.locked = 0;
            m.disarm_tick = t;
        } else if (busy)
            refuse(VT_ERR_BUSY);
        else
            refuse(VT_ERR_NOT_ARMED);
        break;

    case VT_CMD_ROLLBACK:
        if (!m.lastgood_valid)
            refuse(VT_ERR_NO_LASTGOOD);
        else if (busy)
            refuse(VT_ERR_BUSY);
        else {
            walk_begin(WALK_ROLLBACK, t);
            rollback_spans(t);
        }
        break;

    default:
        refuse(VT_ERR_BAD_COMMAND);
        break;
    }
}

/* An uncorrectable staging word outranks a CRC mismatch, and only a rollback's check reports code 8 */
static void walk_finish(long long t)
{
    trace("walk %d done", m.walk);
    spans_key(EVENT_WALK_END * 4096, m.tick);
    spans_key(EVENT_WALK_END * 4096 + 1, m.tick);
    if (m.walk == WALK_ARM) {
        int bad = image_uncorrectable(STAGING);

        m.last_crc = vt_model_image_crc(STAGING);
        if (bad || m.last_crc != m.cfg_crc) {
            m.last_error = bad ? VT_ERR_STAGING_ECC : VT_ERR_CRC_MISMATCH;
            m.locked = 0;
            raise(VT_IRQ_ARM_FAIL, t - 1);
        } else {
            m.armed = 1;
            raise(VT_IRQ_ARM_DONE, t - 1);
        }
    } else if (image_uncorrectable(LASTGOOD)) {
        if (m.walk == WALK_ROLLBACK)
            m.last_error = VT_ERR_LASTGOOD_ECC;
        m.lastgood_valid = 0;
        spans_key(EVENT_LASTGOOD_LOST * 4096, m.tick);
        raise(VT_IRQ_LASTGOOD_ECC, t - 1);
    } else {
        m.pending = m.walk == WALK_ROLLBACK ? SWITCH_ROLLBACK : SWITCH_FALLBACK;
        pending_start(t);
    }
    m.walk = WALK_NONE;
}

/*
 * The injection holds the configuration bus on its last two ticks (read,
 * then write back) and lands INJECT_TICKS after the access.
 */
static int bus_injecting(long long tick)
{
    return m.inject_due >= 0 && tick >= m.inject_due - 2 && tick < m.inject_due;
}

/* Move the end of a fallback walk by every tick the walk is delayed */
static void walk_delayed(void)
{
    for (int i = 0; i < m.spans; i++)
        if (!m.span[i].done && m.span[i].key == EVENT_WALK_END * 4096 + 1) {
            m.span[i].dlo++;
            m.span[i].dhi++;
        }
}

/* Read one walk word on every tick without an APB image access or injection */
static void walk_advance(long long previous)
{
    if (m.walk == WALK_NONE || m.walk_result >= 0)
        return;
    if (previous >= m.walk_start && (m.image_access == previous || bus_injecting(previous))) {
        walk_delayed();
        return;
    }
    if (previous < m.walk_start)
        return;
    if (--m.walk_remaining == 0)
        m.walk_result = previous + (m.walk == WALK_ARM ? ARM_RESULT_LAG : CHECK_RESULT_LAG);
}

static void switch_apply(long long t)
{
    uint8_t old_delay[MAX_LINES];
    unsigned old_cal_delay = m.cfg.cal_delay;
    int kind = m.pending;

    trace("switch %d applied, epoch %u", kind, (m.epoch + 1) & 0xFFFF);
    memcpy(old_delay, m.cfg.delay, sizeof old_delay);

    if (kind == SWITCH_COMMIT) {
        image_copy(LASTGOOD, ACTIVE);
        m.lastgood_valid = !m.active_flag;
        image_copy(ACTIVE, STAGING);
        m.locked = 0;
    } else {
        image_copy(ACTIVE, LASTGOOD);
        if (kind == SWITCH_FALLBACK)
            raise(VT_IRQ_FALLBACK, t - 1);
    }
    raise(VT_IRQ_SWITCH, t - 1);
    spans_key(EVENT_SWITCH * 4096, m.tick);
    slots_switch(kind);
    m.pending = SWITCH_NONE;
    m.active_flag = 0;
    m.epoch = (m.epoch + 1) & 0xFFFF;
    memset(m.prescale_count, 0, sizeof m.prescale_count);
    m.sample_count = 0;
    config_decode();

    /* Read every sample up to D - 1 of a re-delayed channel as high. The stored
       filter level is set high as well, so the refill gives no leading edge. */
    for (int c = 0; c < m.b.lines; c++)
        if (m.cfg.delay[c] != old_delay[c]) {
            m.force_until[c] = t - 2;
            m.level_prev[c] = 1;
        }

    /* keep every sample captured up to D - 1 out of the aligned ticks read under a changed delay */
    if (m.cfg.cal_delay != old_cal_delay) {
        m.cal_drop_until = t - 2;
        m.cal_drop_from = t - 2;
    }
}

/* Note copies that disagree on this tick, in the unit and image of the word */
static void upset_record(int image, int address)
{
    m.upset_seen[m.tick & (UPSET_HISTORY - 1)] |= VT_UPSET_FLAG((unsigned)upset_unit(address), (unsigned)image);
    m.upset_key[m.tick & (UPSET_HISTORY - 1)] = m.inject_serial & 4095;
}

/*
 * Plain words are held as their vote. Copies that are not written reload
 * the vote on every tick, so they can differ only on the tick an injection
 * writes some of them, and the model builds the three copies just there.
 */
static void inject_copies(int image, int address)
{
    uint32_t flip = m.inj_data & m.field_mask[address], copy[3];
    unsigned copies = injection_copies(address);

    for (int k = 0; k < 3; k++)
        copy[k] = m.data[image][address] ^ ((copies >> k) & 1 ? flip : 0);
    m.data[image][address] = (copy[0] & copy[1]) | (copy[0] & copy[2]) | (copy[1] & copy[2]);
    if (image == STAGING)
        detect_injected(address, injection_vote_flip(address));
    if (copy[0] != copy[1] || copy[1] != copy[2])
        upset_record(image, address);
}

static void inject_apply(void)
{
    int image = (int)((m.inj_ctrl & VT_INJ_IMAGE_MASK) >> VT_INJ_IMAGE_SHIFT);
    int address = (int)((m.inj_ctrl & VT_INJ_ADDR_MASK) >> VT_INJ_ADDR_SHIFT);

    m.inj_ctrl &= ~VT_INJ_START;
    m.inject_due = -1;
    spans_key(EVENT_LAND * 4096 + image * 512 + address, m.tick);
    if (image > LASTGOOD || m.kind[address] == HOLE)
        return;
    if (m.kind[address] == ECC) {
        m.data[image][address] ^= m.inj_data;
        m.check[image][address] ^= (uint8_t)(m.inj_check & VT_INJ_CHECK_MASK);
    } else
        inject_copies(image, address);
    if (image == ACTIVE)
        m.cfg_dirty = 1;
}

/* The open span of the last injection on INJ_CTRL, or -1, found by start tick because slots are reused */
static int injection_span(void)
{
    int last = -1;

    for (int i = 0; i < m.spans; i++)
        if (!m.span[i].done && m.span[i].addr == VT_REG_INJ_CTRL && (last < 0 || m.span[i].lo >= m.span[last].lo))
            last = i;
    return last;
}

/* Check bits above the data bits, so one value carries a whole stored word */
static uint64_t stored_word(int image, int address)
{
    return (uint64_t)m.check[image][address] << 32 | m.data[image][address];
}

/*
 * A switch whose copy is on edge t meets an injection started on access
 * tick w and due on w + 7. A copy on D = w to w + 6 falls between the
 * injection's read and its write, or on the write's own tick, so it
 * restarts the injection on the new image, which then ends by w + 16.
 * Where the restart leaves a word other than a write before the copy
 * would, the injected word's own span is dropped, and for an ECC word of
 * active or last-good the model refuses to judge what follows.
 */
static void inject_switch(long long t, int kind)
{
    int i = injection_span(), differ = 0;
    int image = (int)((m.inj_ctrl & VT_INJ_IMAGE_MASK) >> VT_INJ_IMAGE_SHIFT);
    int address = (int)((m.inj_ctrl & VT_INJ_ADDR_MASK) >> VT_INJ_ADDR_SHIFT);
    uint64_t before[3], after[2][3], flip;
    long long w = m.inject_access;

    if (i < 0 || m.inject_due < 0 || t <= w)
        return;
    trace("injection restarted by the switch");
    m.inject_due = t + RESTART_TICKS;
    m.span[i].lo = t;
    m.span[i].hi = w + RESTART_BOUND;
    if (image > LASTGOOD || m.kind[address] == HOLE)
        return;

    /* final words with the write before the copy and with the restart */
    flip = injection_vote_flip(address);
    if (m.kind[address] == ECC)
        flip |= (uint64_t)(m.inj_check & VT_INJ_CHECK_MASK) << 32;
    for (int k = 0; k < 3; k++)
        before[k] = stored_word(k, address);
    for (int restarted = 0; restarted < 2; restarted++) {
        uint64_t *words = after[restarted];
        memcpy(words, before, sizeof before);
        if (!restarted)
            words[image] ^= flip;
        if (kind == SWITCH_COMMIT) {
            words[LASTGOOD] = words[ACTIVE];
            words[ACTIVE] = words[STAGING];
        } else
            words[ACTIVE] = words[LASTGOOD];
        if (restarted)
            words[image] ^= flip;
    }
    for (int k = 0; k < 3; k++)
        differ |= after[0][k] != after[1][k];
    if (!differ)
        return;

    for (int k = 0; k < m.spans; k++)
        if (m.span[k].key == EVENT_LAND * 4096 + image * 512 + address)
            m.span[k].done = 1;
    if (m.kind[address] == ECC)
        model_error("switch on tick %lld meets an injection into an ECC word, whose effects are then not bounded",
                    t - 1);
}

/*
 * Scrub timing is bounded, not exact. The model reads one ECC word per idle
 * tick, active and last-good in turn, also while last-good is invalid, and
 * counts every uncorrectable read.
 */
static void scrub_advance(long long previous)
{
    int image, address, status;
    uint32_t value;

    if (!(m.scrub_ctrl & VT_SCRUB_ENABLE) || m.walk != WALK_NONE || bus_injecting(previous) || m.image_access == previous)
        return;
    spans_scrub_idle(previous);
    slots_scrub_tick();

    image = m.scrub_lastgood ? LASTGOOD : ACTIVE;
    address = m.ecc_order[m.scrub_position];
    if (m.scrub_lastgood)
        m.scrub_position = (m.scrub_position + 1) % m.b.ecc_words;
    m.scrub_lastgood = !m.scrub_lastgood;

    value = image_read(image, address, &status);
    if (status == 1) {
        m.data[image][address] = value;
        m.check[image][address] = (uint8_t)vt_model_secded_check(value);
        if (m.scrub_corrected < 0xFFFF)
            m.scrub_corrected++;
        raise(VT_IRQ_SCRUB_FIX, previous);
        spans_key(EVENT_SCRUB_FIX * 4096 + image * 512 + address, m.tick);
        if (image == ACTIVE)
            m.cfg_dirty = 1;
    } else if (status == 2) {
        slots_nominal_read(image, address);
        if (m.scrub_uncorrectable < 0xFFFF)
            m.scrub_uncorrectable++;
        if (image == ACTIVE)
            active_error(previous);
        else
            lastgood_lost(previous);
    }
}

/* Decide the switch and the hold of tick t */
static void switch_decide(long long t)
{
    m.hold = 0;
    if (m.pending == SWITCH_NONE || m.decision >= 0)
        return;
    if (quiet_at(t)) {
        trace("decision tick, pending since %lld", m.pending_since);
        m.decision = t;
        m.block_from = t;
        m.block_to = t + BLOCK_TICKS - 1;
    } else if (t >= m.pending_since + m.pending_bound + 1) {
        if (t == m.pending_since + m.pending_bound + 1)
            trace("hold starts");
        m.hold = 1;
    }
}

/* Time and snapshots */

static void strobe_capture(long long s)
{
    uint32_t *snap = m.snap[0];

    memcpy(m.snap[1], m.snap[0], sizeof m.snap[0]);
    snap[VT_SNAP_TIME_LO / 4] = (uint32_t)time_of(s);
    snap[VT_SNAP_TIME_HI / 4] = (uint32_t)(time_of(s) >> 32);
    for (int i = 0; i < COUNTERS; i++)
        snap[VT_SNAP_LIVE / 4 + i] = m.counter[i];
    memset(m.counter, 0, sizeof m.counter);
    m.snap_count++;
    m.time_flywheel = m.strobe_prev == STROBE_FLYWHEEL;
    raise(VT_IRQ_STROBE | (m.time_flywheel ? VT_IRQ_FLYWHEEL : 0), s);
}

/*
 * Count a PPS strobe and a flywheel strobe on the same tick as one PPS
 * strobe. The PPS sample before tick 0 is taken as low, and the flywheel
 * fires once the ticks since the last strobe reach the period, so a
 * shortened period strobes on the next tick.
 */
static void strobe_decide(long long t, int pps)
{
    uint32_t held_period = m.fly_period_before;
    uint32_t period = held_period < 2 ? 2 : held_period;
    int from_pps = m.strobe_due[t & 7];

    m.strobe_due[t & 7] = 0;
    if (pps && !m.pps_prev)
        m.strobe_due[(t + PPS_LAG) & 7] = 1;
    m.pps_prev = (uint8_t)pps;

    m.strobe_prev = STROBE_NONE;
    if (from_pps)
        m.strobe_prev = STROBE_PPS;
    else if (t - m.last_strobe >= (long long)period)
        m.strobe_prev = STROBE_FLYWHEEL;
    if (m.strobe_prev != STROBE_NONE)
        m.last_strobe = t;
}

/* Keep FLY_PERIOD as it reads on this tick for the strobe rules of the next */
static void fly_period_follow(void)
{
    m.fly_period_before = m.held[VT_REG_FLY_PERIOD / 4];
}

/* Rate monitor */

/* Count the raw rises of aligned tick t - 6, found on the step before */
static void monitor_add_rises(void)
{
    for (int i = 0; i < m.mon_rise_count; i++) {
        uint32_t *count = &m.mon_live[m.mon_rises[i]];
        *count = saturate_add32(*count);
    }
    m.mon_rise_count = 0;
}

/* Count the selection of request tick t - 27 and close the interval on a strobe */
static void monitor_step(long long t)
{
    long long request_tick = t - SELECT_COUNT_LAG;

    if (request_tick >= 0 && m.mon_selection[request_tick & 31]) {
        uint32_t *count = &m.mon_live[m.b.lines + m.mon_selection[request_tick & 31] - 1];
        *count = saturate_add32(*count);
    }
    if (m.strobe_prev == STROBE_NONE)
        return;

    memmove(m.mon_bank[1], m.mon_bank[0], sizeof m.mon_bank[0] * (MON_BANKS - 1));
    memmove(&m.mon_strobe[1], &m.mon_strobe[0], sizeof m.mon_strobe[0] * (MON_BANKS - 1));
    memcpy(m.mon_bank[0], m.mon_live, sizeof m.mon_live);
    memset(m.mon_live, 0, sizeof m.mon_live);
    m.mon_strobe[0] = t;
    if (m.mon_ctrl & 1) {
        m.detect_pending = 1;
        m.detect_from = t;
    }
}

/*
 * Run the noisy-channel detector on the first tick after the strobe on
 * which staging is unlocked, all channels at once. MON_PROPOSALS counts
 * every channel found above its threshold, also one whose bit was set.
 * A run that waited on the lock counts from the tick it starts.
 */
static void monitor_detect(void)
{
    uint16_t channels[MAX_LINES];
    int count = 0;
    long long from;

    if (m.run.open && !m.run.stopped && m.tick < m.run.end && m.locked)
        m.run.end++;
    if (m.image_access == m.tick - 1)
        detect_disturbed(m.tick - 1, "an APB image access");
    if (m.walk == WALK_ROLLBACK || m.walk == WALK_FALLBACK)
        detect_disturbed(m.tick, "a last-good walk");
    if (m.inject_due >= 0)
        detect_disturbed(m.tick, "an injection");
    if (m.detect_pending && m.locked)
        m.detect_waited = 1;
    if (!m.detect_pending || m.locked)
        return;
    m.detect_pending = 0;
    from = m.detect_waited ? m.tick : m.detect_from;
    m.detect_waited = 0;
    for (int c = 0; c < m.b.lines; c++) {
        uint32_t threshold = m.mon_threshold[m.channel_class[c]];

        if (threshold == 0 || m.mon_bank[0][c] <= threshold)
            continue;
        channels[count++] = (uint16_t)c;
    }
    detect_start(from, m.tick, channels, count);
    for (int k = 0; k < count; k++) {
        m.data[STAGING][VT_IMG_MASK_BASE + channels[k] / 32] |= 1u << (channels[k] % 32);
        m.mon_proposals = saturate_add32(m.mon_proposals);
    }
}

/* Channel chain, tracker, shield and condition word */

static inline int sample(int c, long long k)
{
    if (k < 0)
        return 0;
    if (k <= m.force_until[c])
        return 1;
    return m.raw[k & (RAW_DEPTH - 1)][c];
}

/*
 * Tower vector, first pairs, stale layers and ROI of aligned tick a on
 * a + 6, from the channel outputs of a that m.line and m.stale still hold.
 */
static void tower_stage(long long a)
{
    const struct build *b = &m.b;
    const struct config *c = &m.cfg;
    struct aligned *out = &m.aligned[a & (ALIGNED_DEPTH - 1)];

    for (int tower = 0; tower < b->towers; tower++) {
        unsigned hits = 0, run = c->run[tower], full = (1u << run) - 1;
        int first = -1;

        for (int p = 0; p < b->pairs; p++) {
            int x = m.line[(tower * b->pairs + p) * 2];
            int y = m.line[(tower * b->pairs + p) * 2 + 1];
            int hit = c->or_mode[tower] ? (x | y) : (x & y);

            if (hit && !((c->layer_mask[tower] >> p) & 1))
                hits |= 1u << p;
        }
        for (int p = 0; p + (int)run <= b->pairs; p++)
            if (((hits >> p) & full) == full) {
                first = p;
                break;
            }
        if (first < 0)
            continue;

        out->towers |= (uint16_t)(1u << tower);
        out->first_pairs |= (uint64_t)first << (4 * tower);
        for (int p = 0; p < b->pairs; p++) {
            int x = (tower * b->pairs + p) * 2;
            if (m.stale[x] | m.stale[x + 1])
                out->stale_layers |= (uint16_t)(1u << p);
        }
    }
    if (out->towers)
        out->word |= VT_COND_TKR;
    if (out->towers & out->shadows)
        out->word |= VT_COND_ROI;
}

/* CNO tag of aligned tick a on a + 8 */
static void cno_stage(long long a)
{
    struct aligned *out = &m.aligned[a & (ALIGNED_DEPTH - 1)];
    unsigned threshold = m.cfg.cno_threshold;

    out->cno = threshold != 0 && out->high_count >= threshold;
    if (out->cno)
        out->word |= VT_COND_CNO;
}

/* EXTERNAL bit of aligned tick a on a + 11, which completes its condition word */
static void spare_stage(long long a)
{
    struct aligned *out = &m.aligned[a & (ALIGNED_DEPTH - 1)];

    if (out->spares & m.cfg.spare_enable)
        out->word |= VT_COND_EXTERNAL;
}

/*
 * Condition aligned tick t - 5 under the image active on tick t, except
 * for the delay: sample u(k) takes the delay active on k + 2. A switch
 * reads every sample up to D - 1 of a re-delayed channel as high, so on
 * either side of it both delays read the same samples. An uncorrectable
 * map word flags every decision, whichever towers trigger.
 */
static void channel_chain(long long t)
{
    const struct build *b = &m.b;
    const struct config *c = &m.cfg;
    long long a = t - CHANNEL_LAG;
    struct aligned *out;
    const uint8_t *delay[3];
    unsigned hit_low[3] = { 0, 0, 0 }, edge_low[3] = { 0, 0, 0 };
    int high_count = 0, low_count = 0;
    unsigned word = 0;

    monitor_add_rises();

    /* finish the later stages of earlier aligned ticks */
    if (t - TOWER_READ >= 0)
        tower_stage(t - TOWER_READ);
    if (t - CNO_READ >= 0)
        cno_stage(t - CNO_READ);
    if (t - SPARE_READ >= 0)
        spare_stage(t - SPARE_READ);
    if (a < 0)
        return;
    out = &m.aligned[a & (ALIGNED_DEPTH - 1)];
    memset(out, 0, sizeof *out);
    for (int k = 0; k < 3; k++)
        delay[k] = config_at(a + k + DELAY_READ)->delay;

    /* condition every channel */
    for (int ch = 0; ch < b->lines; ch++) {
        int k = m.channel_class[ch];
        unsigned filter = c->filter[k];
        int level = sample(ch, a - delay[0][ch]);

        if (filter >= 2)
            level &= sample(ch, a + 1 - delay[1][ch]);
        if (filter >= 3)
            level &= sample(ch, a + 2 - delay[2][ch]);

        int rise = level && !m.level_prev[ch];
        m.level_prev[ch] = (uint8_t)level;
        if (rise) {
            m.age[ch] = 0;
            m.mon_rises[m.mon_rise_count++] = (uint16_t)ch;
        }
        else if (m.age[ch] < 511)
            m.age[ch]++;

        int on = !c->masked[ch];
        m.line[ch] = (uint8_t)(on && m.age[ch] < c->stretch[k]);
        m.edge[ch] = (uint8_t)(on && rise);
        m.stale[ch] = (uint8_t)(m.line[ch] && m.age[ch] >= c->stale[k]);
    }

    /* collect shield tiles */
    for (int i = 0; i < b->tiles; i++) {
        int low = b->tracker_lines + i;
        int high = low + b->tiles;

        if (m.line[low]) {
            hit_low[i / 32] |= 1u << (i % 32);
            low_count++;
        }
        if (m.edge[low])
            edge_low[i / 32] |= 1u << (i % 32);
        high_count += m.line[high];
    }
    out->prompt[0] = hit_low[0] | (uint64_t)hit_low[1] << 32;
    out->prompt[1] = hit_low[2];
    out->tile_edges[0] = edge_low[0] | (uint64_t)edge_low[1] << 32;
    out->tile_edges[1] = edge_low[2];
    out->multiplicity = (uint8_t)low_count;
    out->high_count = (uint8_t)high_count;
    out->map_error = (uint8_t)c->map_error;

    /* find the shadows, which ROI meets with the tower vector a tick later */
    for (int tower = 0; tower < b->towers; tower++)
        for (int j = 0; j < b->map_words_per_tower; j++)
            if (c->map[tower][j] & hit_low[j])
                out->shadows |= (uint16_t)(1u << tower);

    /* assemble the bits of the lines, CAL_LO and CAL_HI wait for their sources */
    int ext = b->tracker_lines + 2 * b->tiles;
    out->cal_lines = (uint8_t)(m.line[ext + 0] | m.line[ext + 1] << 1);
    if (m.line[ext + 2])
        word |= VT_COND_PERIODIC;
    if (m.line[ext + 3])
        word |= VT_COND_SOLICITED;
    for (int j = 0; j < 4; j++)
        if (m.line[ext + 4 + j])
            out->spares |= (uint8_t)(1u << j);
    out->word = (uint8_t)word;

    if (c->map_error)
        active_error(t);
}

/* Calorimeter sum */

static struct cal_tick *cal_at(long long a)
{
    return &m.cal[a & (ALIGNED_DEPTH - 1)];
}

/* Take the sample captured on tick t, if the testbench gave one before this step */
static void cal_capture_take(long long t)
{
    int slot = (int)(t & (RAW_DEPTH - 1));
    uint32_t bits = ((uint32_t)m.cal_pending_sum & 0xFFFFu) | ((uint32_t)m.cal_pending_parity & 1u) << 16;

    m.cal_capture_tick[slot] = t;
    m.cal_captured[slot] = (uint8_t)m.cal_pending;
    m.cal_capture_sum[slot] = (uint16_t)(m.cal_pending_sum & 0xFFFF);
    m.cal_capture_bad[slot] = (uint8_t)(m.cal_pending && __builtin_popcount(bits) % 2 == 0);
    if (m.cal_pending)
        trace("calorimeter sample 0x%04x%s captured", m.cal_capture_sum[slot], m.cal_capture_bad[slot] ? ", bad" : "");
    m.cal_pending = m.cal_later;
    m.cal_pending_sum = m.cal_later_sum;
    m.cal_pending_parity = m.cal_later_parity;
    m.cal_later = 0;
}

/*
 * Delayed stream of aligned tick t - 2 under the delay read now. After a
 * switch on D that changed the delay, the aligned ticks from D - 1 on see
 * no sample captured up to D - 1. Those that had not passed the old delay
 * are dropped, and those that had are never read a second time.
 */
static void cal_stream(long long t)
{
    long long a = t - CAL_DELAY_READ, k = a - (long long)m.cfg.cal_delay;
    struct cal_tick *e;
    int slot = (int)(k & (RAW_DEPTH - 1));

    if (a < 0)
        return;
    e = cal_at(a);
    memset(e, 0, sizeof *e);
    if (k < 0 || m.cal_capture_tick[slot] != k || !m.cal_captured[slot])
        return;
    if (a >= m.cal_drop_from && k <= m.cal_drop_until) {
        trace("calorimeter sample of tick %lld dropped by the delay switch", k);
        return;
    }
    e->sample = 1;
    e->bad = m.cal_capture_bad[slot];
    e->value = m.cal_capture_sum[slot];
}

/* Link state, last good sample and history of aligned tick t - 5, and its error events */
static void cal_link(long long t)
{
    long long a = t - CAL_LINK_READ;
    struct cal_tick *e;
    int up;

    if (a < 0)
        return;
    e = cal_at(a);
    if (e->sample)
        m.cal_arrival = a;
    up = m.cal_arrival >= 0 && a - m.cal_arrival <= (long long)m.cfg.cal_timeout;
    e->link_up = (uint8_t)up;
    e->loss = (uint8_t)(!up && m.cal_link_prev);
    m.cal_link_prev = (uint8_t)up;

    /* clear while down, else push the sample or the last good one in its place */
    if (!up) {
        memset(m.cal_history, 0, sizeof m.cal_history);
        m.cal_last_good = 0;
    } else if (e->sample) {
        memmove(&m.cal_history[1], &m.cal_history[0], sizeof m.cal_history[0] * (CAL_HISTORY - 1));
        m.cal_history[0] = e->bad ? m.cal_last_good : e->value;
        if (!e->bad)
            m.cal_last_good = e->value;
    }
    memcpy(e->history, m.cal_history, sizeof e->history);

    if ((e->sample && e->bad) || e->loss) {
        trace("calorimeter %s on aligned tick %lld", e->loss ? "link loss" : "bad sample", a);
        raise(VT_IRQ_CAL, a + CAL_EVENT_LAG);
    }
}

/* Moving sum of aligned tick t - 6 */
static void cal_sum(long long t)
{
    long long a = t - CAL_SUM_READ;
    struct cal_tick *e;
    uint32_t sum = 0;

    if (a < 0)
        return;
    e = cal_at(a);
    for (unsigned i = 0; e->link_up && i < m.cfg.cal_length; i++)
        sum += e->history[i];
    e->sum = (uint16_t)(sum > CAL_SUM_MAX ? CAL_SUM_MAX : sum);
}

/* Levels, leading edges and ages of aligned tick t - 8 */
static void cal_level(long long t)
{
    long long a = t - CAL_LEVEL_READ;
    struct cal_tick *e;

    if (a < 0)
        return;
    e = cal_at(a);
    for (int p = 0; p < CAL_PRIMS; p++) {
        unsigned threshold = m.cfg.cal_threshold[p];
        int level = threshold != 0 && e->sum >= threshold;

        e->edge[p] = (uint8_t)(level && !m.cal_level[p]);
        m.cal_level[p] = (uint8_t)level;
        if (e->edge[p])
            m.cal_age[p] = 0;
        else if (m.cal_age[p] < CAL_AGE_MAX)
            m.cal_age[p]++;
        e->age[p] = m.cal_age[p];
    }
}

/* Stretch of aligned tick t - 9 */
static void cal_stretch(long long t)
{
    long long a = t - CAL_STRETCH_READ;
    struct cal_tick *e;

    if (a < 0)
        return;
    e = cal_at(a);
    for (int p = 0; p < CAL_PRIMS; p++)
        e->active[p] = (uint8_t)(e->age[p] < m.cfg.cal_stretch);
}

/* Count the leading edges of aligned tick t - 10 in the monitor's live interval */
static void cal_monitor(long long t)
{
    long long a = t - CAL_EDGE_COUNT_LAG;

    if (a < 0)
        return;
    for (int p = 0; p < CAL_PRIMS; p++)
        if (cal_at(a)->edge[p]) {
            uint32_t *count = &m.mon_live[m.b.lines + 2 * ENGINES + p];
            *count = saturate_add32(*count);
        }
}

/* CAL_LO and CAL_HI of the condition word of aligned tick t - 11, from the line, the primitive or both */
static void cal_source(long long t)
{
    static const unsigned bits[CAL_PRIMS] = { VT_COND_CAL_LO, VT_COND_CAL_HI };
    long long a = t - CAL_SOURCE_READ;
    struct aligned *out;

    if (a < 0)
        return;
    out = &m.aligned[a & (ALIGNED_DEPTH - 1)];
    for (int p = 0; p < CAL_PRIMS; p++) {
        int line = (out->cal_lines >> p) & 1, prim = cal_at(a)->active[p], bit;

        switch (m.cfg.cal_source[p]) {
        case VT_CAL_SRC_LINE: bit = line; break;
        case VT_CAL_SRC_SUM: bit = prim; break;
        case VT_CAL_SRC_OR: bit = line | prim; break;
        default: bit = line & prim; break;
        }
        if (bit)
            out->word |= (uint8_t)bits[p];
    }
}

static void cal_chain(long long t)
{
    cal_stream(t);
    cal_link(t);
    cal_sum(t);
    cal_level(t);
    cal_stretch(t);
    cal_monitor(t);
    cal_source(t);
}

/* Add the bad samples and link losses of aligned tick t - 7 to CAL_ERRORS */
static void cal_count(long long t)
{
    long long a = t - CAL_COUNT_LAG;
    const struct cal_tick *e;

    if (a < 0)
        return;
    e = cal_at(a);
    if (e->sample && e->bad && m.cal_bad_count < CAL_COUNT_MAX)
        m.cal_bad_count++;
    if (e->loss && m.cal_loss_count < CAL_COUNT_MAX)
        m.cal_loss_count++;
}

static void cal_capture_one(int sum, int parity)
{
    if (m.cal_pending)
        model_error("two calorimeter samples captured on tick %lld", m.tick + 1);
    m.cal_pending = 1;
    m.cal_pending_sum = sum & 0xFFFF;
    m.cal_pending_parity = parity & 1;
}

/* The same sample captured one tick later */
static void cal_capture_late(int sum, int parity)
{
    m.cal_later = 1;
    m.cal_later_sum = sum & 0xFFFF;
    m.cal_later_parity = parity & 1;
}

/* Requests, table and prescalers */

/*
 * Form the request of request tick t from aligned tick t - 12, with the
 * request mask active on t - 1. Every formed rise is a pile-up request,
 * even one that the table rejects or a prescaler drops. The table is read
 * only for formed requests.
 */
static void request_form(long long t)
{
    long long a = t - REQUEST_LAG;
    struct request *r = &m.request[t & (REQUEST_DEPTH - 1)];
    const struct config *c = &m.cfg;
    unsigned request_mask = config_at(t - 1)->request_mask;
    int blocked = t >= m.block_from && t <= m.block_to;

    memset(r, 0, sizeof *r);
    m.mon_selection[t & 31] = 0;
    r->config = (uint8_t)(blocked || m.hold);
    m.pileup[t & (PILEUP_DEPTH - 1)] = 0;
    if (a < 0 || blocked)
        return;

    const struct aligned *now = &m.aligned[a & (ALIGNED_DEPTH - 1)];
    const struct aligned *before = &m.aligned[(a - 1) & (ALIGNED_DEPTH - 1)];
    unsigned previous_word = a > 0 ? before->word : 0;
    unsigned previous_towers = a > 0 ? before->towers : 0;
    int rise = (request_mask & now->word & ~previous_word) != 0;

    if ((request_mask & VT_COND_TKR) && (now->towers & ~previous_towers))
        rise = 1;
    if (!rise)
        return;

    m.pileup[t & (PILEUP_DEPTH - 1)] = 1;
    if (m.hold)
        return;
    m.last_formed = t;
    spans_request(t);

    /* read the table */
    int table_error = c->table_error[now->word / 2];

    r->formed = 1;
    r->word = now->word;
    r->ecc = (uint8_t)(now->map_error | table_error);
    r->engines = c->table[now->word];
    if (table_error)
        active_error(t);
}

/*
 * Choose the engine of request tick t - 2 and run its prescaler. The
 * count passes only when it equals N, so a count left above a lowered N
 * runs on to the wrap.
 */
static void engine_stage(long long t)
{
    const struct config *c = &m.cfg;
    long long request_tick = t - ENGINE_READ;
    struct request *r;
    unsigned engines;
    int e;

    if (request_tick < 0)
        return;
    r = &m.request[request_tick & (REQUEST_DEPTH - 1)];
    engines = r->engines & ~c->inhibit;
    if (!r->formed || !engines)
        return;
    e = __builtin_ctz(engines);
    m.mon_selection[request_tick & 31] = (uint8_t)(e + 1);
    r->engine = (uint8_t)e;
    r->mode = (uint8_t)c->mode[e];
    r->filter_mask = (uint8_t)c->filter_mask[e];
    r->scope = (uint8_t)c->scope[e];
    if (m.prescale_count[e] == c->prescale[e]) {
        m.prescale_count[e] = 0;
        r->pass = 1;
    } else
        m.prescale_count[e] = (m.prescale_count[e] + 1) & 0xFFFFu;
}

/* Track-direction filter */

/* Class of a tower set from the first pair of each tower and the limits of every distance class */
static int set_class(unsigned towers, const uint8_t *first, const uint8_t *minimum, const uint8_t *maximum)
{
    const struct build *b = &m.b;
    int count = __builtin_popcount(towers);

    if (count == 0)
        return VT_FILTER_NO_TRACK;
    if (count == 1)
        return VT_FILTER_SINGLE;
    for (int i = 0; i < b->towers; i++)
        for (int j = i + 1; j < b->towers; j++) {
            int k, dl;

            if (!((towers >> i) & 1) || !((towers >> j) & 1))
                continue;
            k = b->distance[i][j];
            dl = abs(first[i] - first[j]);
            if (dl < minimum[k] || dl > maximum[k])
                return VT_FILTER_CROSSED;
        }
    return VT_FILTER_ALIGNED;
}

/*
 * Gather the towers of a passing request on T + 15: every tower that
 * triggers on aligned ticks a to a + C, each with the first pair of the
 * first of those ticks on which it triggers.
 */
static void settle_stage(long long t)
{
    long long request_tick = t - SETTLE_READ, a = request_tick - REQUEST_LAG;
    struct request *r;
    unsigned towers = 0;
    uint64_t first = 0;

    if (a < 0)
        return;
    r = &m.request[request_tick & (REQUEST_DEPTH - 1)];
    if (!r->pass)
        return;
    for (long long k = a; k <= a + (long long)m.cfg.settle; k++) {
        const struct aligned *al = &m.aligned[k & (ALIGNED_DEPTH - 1)];
        unsigned fresh = al->towers & ~towers;

        for (int tower = 0; tower < m.b.towers; tower++)
            if ((fresh >> tower) & 1)
                first |= al->first_pairs & (0xFull << (4 * tower));
        towers |= fresh;
    }
    r->set = (uint16_t)towers;
    r->first_pairs = first;
}

/* Judge the set of a passing request on T + 17 */
static void class_stage(long long t)
{
    long long request_tick = t - LIMIT_READ;
    const struct config *c = &m.cfg;
    struct request *r;
    uint8_t first[MAX_TOWERS];

    if (request_tick < 0)
        return;
    r = &m.request[request_tick & (REQUEST_DEPTH - 1)];
    if (!r->pass)
        return;
    for (int tower = 0; tower < m.b.towers; tower++)
        first[tower] = (uint8_t)((r->first_pairs >> (4 * tower)) & 0xF);
    r->filter = (uint8_t)set_class(r->set, first, c->limit_min, c->limit_max);
}

/* Partial readout */

/* Towers read under a scope for a tower set, enable mask applied */
static unsigned readout_towers(unsigned scope, unsigned set)
{
    unsigned towers = 0;

    switch (scope) {
    case VT_SCOPE_ENABLED:
        towers = (1u << m.b.towers) - 1;
        break;
    case VT_SCOPE_SET:
        towers = set;
        break;
    case VT_SCOPE_NEIGHBOURS:
        towers = set;
        for (int t = 0; t < m.b.towers; t++)
            if ((set >> t) & 1)
                towers |= m.b.neighbours[t];
        break;
    default:
        break;
    }
    return towers & m.cfg.tower_enable;
}

/*
 * Gate a request that its prescaler passed, in request order. Returns 1
 * when the filter removes it, and sets *sampled when it samples it. A hit
 * under M = 0 clears the count, and a count left above a lowered M runs
 * on to the wrap.
 */
static int filter_gate(const struct request *r, int *sampled)
{
    unsigned sample_value = m.cfg.sample_value;

    *sampled = 0;
    if (!((r->filter_mask >> r->filter) & 1))
        return 0;
    if (sample_value == 0) {
        m.sample_count = 0;
        return 1;
    }
    if (m.sample_count == (uint16_t)(sample_value - 1)) {
        m.sample_count = 0;
        *sampled = 1;
        return 0;
    }
    m.sample_count++;
    return 1;
}

/* Gate a passing request on T + 20 and fix the towers it reads */
static void gate_stage(long long t)
{
    long long request_tick = t - GATE_READ;
    struct request *r;
    int sampled;

    if (request_tick < 0)
        return;
    r = &m.request[request_tick & (REQUEST_DEPTH - 1)];
    if (!r->pass)
        return;
    r->removed = (uint8_t)filter_gate(r, &sampled);
    r->sampled = (uint8_t)sampled;
    if (!r->removed)
        r->towers = (uint16_t)readout_towers(r->scope, r->set);
}

/* Fix the window length L(A) of a passing request on T + 22, with L already raised to 64 */
static void window_stage(long long t)
{
    long long request_tick = t - WINDOW_READ;
    const struct config *c = &m.cfg;
    struct request *r;
    unsigned length;

    if (request_tick < 0)
        return;
    r = &m.request[request_tick & (REQUEST_DEPTH - 1)];
    if (!r->pass || r->removed)
        return;
    length = c->window + (unsigned)__builtin_popcount(r->towers) * c->tower_step;
    r->length = length > 0xFFFFu ? 0xFFFFu : length;
}

/* Run the stages of the requests in flight, oldest read last as in request order */
static void request_stages(long long t)
{
    engine_stage(t);
    settle_stage(t);
    class_stage(t);
    gate_stage(t);
    window_stage(t);
}

/* SpaceWire port */

static int spw_irq_free(void)
{
    for (int i = 0; i < m.changes; i++)
        if (m.change[i].field == SPW_IRQ_ONLY)
            return 0;
    return irq_free(VT_IRQ_SPW);
}

static void rmap_apply(int field, uint32_t value);
static void rmap_link_down(long long first, long long last);

static void spw_apply(int field, uint32_t value)
{
    if (field >= RMAP_FIELD)
        rmap_apply(field, value);
    else if (field == SPW_IRQ_ONLY)
        m.irq_status |= VT_IRQ_SPW;
    else if (m.spw_count[field] < SPW_COUNT_MAX)
        m.spw_count[field]++;
}

/*
 * Count or interrupt change of an event on a tick from first to last. The
 * register may show it from the tick after first and shows it by last +
 * SPW_SHOW_LAG, where the model takes it. A change whose span has already
 * passed is taken at once.
 */
static void spw_change(int field, const char *what, long long first, long long last)
{
    long long lo = first + 1, hi = last + SPW_SHOW_LAG;
    unsigned shift;
    int open = 0, span, key;

    if (field == SPW_IRQ_ONLY && !spw_irq_free())
        return;
    if (field != SPW_IRQ_ONLY) {
        for (int i = 0; i < m.changes; i++)
            open += m.change[i].field == field;
        if (m.spw_count[field] + (uint32_t)open >= SPW_COUNT_MAX)
            return;
    }
    if (hi <= m.tick) {
        spw_apply(field, 0);
        return;
    }
    if (m.changes == SPW_CHANGES) {
        model_error("more than %d SpaceWire count and interrupt changes waiting", SPW_CHANGES);
        return;
    }

    key = EVENT_SPW * 4096 + (m.spw_serial++ & 4095);
    if (field == SPW_IRQ_ONLY)
        span = span_new(what, VT_REG_IRQ_STATUS, VT_IRQ_SPW, 0, VT_IRQ_SPW, lo, hi);
    else {
        shift = VT_SPW_COUNT_SHIFT((unsigned)field);
        span = span_new(what, VT_SPW_COUNT_REG((unsigned)field), (uint32_t)SPW_COUNT_MAX << shift, 0, 1u << shift, lo,
                        hi);
        m.span[span].kind = SPAN_ADD;
        m.span[span].new_value = 1u << shift;
    }
    m.span[span].key = key;
    m.change[m.changes++] = (struct spw_change){ field, key, hi, 0 };
}

/* Take the changes due on clock edge t */
static void spw_changes_due(long long t)
{
    int kept = 0;

    for (int i = 0; i < m.changes; i++) {
        if (m.change[i].due <= t) {
            spw_apply(m.change[i].field, m.change[i].value);
            if (m.change[i].key >= 0)
                spans_key(m.change[i].key, t);
        } else
            m.change[kept++] = m.change[i];
    }
    m.changes = kept;
}

static struct queued *queue_at(unsigned k)
{
    return &m.queue[k % SPW_QUEUE];
}

static struct queued *queue_find(uint32_t seq)
{
    for (unsigned k = m.queue_head; k != m.queue_tail; k++)
        if (queue_at(k)->seq == seq)
            return queue_at(k);
    return NULL;
}

/* Route of an accept on this tick, 0 acting as the stream port alone */
static unsigned spw_route(void)
{
    unsigned route = (m.spw_ctrl & VT_SPW_ROUTE_MASK) >> VT_SPW_ROUTE_SHIFT;

    return route == 0 ? VT_SPW_ROUTE_STREAM : route;
}

static void queue_accept(long long t, const struct message *msg)
{
    struct queued *q;

    if (m.queue_tail - m.queue_head >= SPW_QUEUE) {
        model_error("message queue overflow at tick %lld", t);
        return;
    }
    q = queue_at(m.queue_tail++);
    memset(q, 0, sizeof *q);
    q->seq = (uint32_t)msg->beat[0];
    q->route = (uint8_t)spw_route();
    q->accept = t;
    q->finish = -1;
    if (q->route & VT_SPW_ROUTE_LINK) {
        m.link_route[m.link_tail % QUEUE_DEPTH] = q->route;
        m.link[m.link_tail++ % QUEUE_DEPTH] = *msg;
    }
}

/* Finish the oldest stream message on a last-beat handshake of tick t */
static void stream_finish(long long t)
{
    for (unsigned k = m.queue_head; k != m.queue_tail; k++) {
        struct queued *q = queue_at(k);
        if ((q->route & VT_SPW_ROUTE_STREAM) && !q->stream_done) {
            q->stream_done = 1;
            return;
        }
    }
    model_error("last-beat handshake on tick %lld with no message routed to the stream", t);
}

/*
 * Link finishes and abandons of tick t, then at most one release. A
 * message waits from the tick after its accept. While the link enable is
 * clear the oldest waiting message is abandoned on every tick, and no
 * guard time ends.
 */
static void spw_tick(long long t)
{
    int enabled = (m.spw_ctrl & VT_SPW_ENABLE) != 0;
    struct queued *q;

    /* clearing the enable takes the link out of Run, so no guard time still running ends */
    if (m.spw_enabled && !enabled)
        for (unsigned k = m.queue_head; k != m.queue_tail; k++)
            if (!queue_at(k)->link_done) {
                queue_at(k)->finish = -1;
                queue_at(k)->sent = 0;
            }
    m.spw_enabled = enabled;

    for (unsigned k = m.queue_head; k != m.queue_tail; k++) {
        q = queue_at(k);
        if (!(q->route & VT_SPW_ROUTE_LINK) || q->link_done || q->accept >= t)
            continue;
        if (!enabled) {
            trace("message %u abandoned", q->seq);
            q->link_done = 1;
            q->abandoned = 1;
            q->finish = -1;
            m.abandon_seq[m.abandon_tail++ % QUEUE_DEPTH] = q->seq;
            spw_change(VT_SPW_ABANDONED, "abandoned count", t, t);
            spw_change(SPW_IRQ_ONLY, "abandon interrupt", t, t);
            break;
        }
        if (q->finish == t) {
            trace("message %u finished by the link", q->seq);
            q->link_done = 1;
        }
    }

    if (m.queue_head == m.queue_tail)
        return;
    q = queue_at(m.queue_head);
    if (q->accept < t && (!(q->route & VT_SPW_ROUTE_STREAM) || q->stream_done) &&
        (!(q->route & VT_SPW_ROUTE_LINK) || q->link_done)) {
        m.queue_head++;
        m.releases++;
    }
}

static void spw_event_one(int kind, long long first, long long last)
{
    static const char *const what[] = { "disconnect count", "parity count", "escape count", "credit count",
                                        "sequence count", "start timeout count", "resent count", "abandoned count",
                                        "received count", "sent count", "credit timeout" };

    if (kind < 0 || kind > (int)VT_SPW_CREDIT_TIMEOUT || kind == (int)VT_SPW_ABANDONED || first > last) {
        model_error("SpaceWire event %d from %lld to %lld cannot be taken", kind, first, last);
        return;
    }
    trace("SpaceWire %s from %lld to %lld", what[kind], first, last);
    if (kind == VT_SPW_START_TIMEOUT || kind == VT_SPW_CREDIT_TIMEOUT)
        spw_change(SPW_IRQ_ONLY, kind == VT_SPW_START_TIMEOUT ? "start timeout interrupt" : "credit timeout interrupt",
                   first, last);
    if (kind != VT_SPW_CREDIT_TIMEOUT)
        spw_change(kind, what[kind], first, last);
}

static void spw_packet_one(unsigned seq, long long eop)
{
    struct queued *q = queue_find(seq);

    if (q == NULL || !(q->route & VT_SPW_ROUTE_LINK) || q->link_done) {
        model_error("whole packet of message %u, which does not wait for the link", seq);
        return;
    }
    if (eop + SPW_GUARD <= m.tick)
        model_error("whole packet of message %u told after its guard time", seq);
    trace("message %u sent whole, EOP on %lld", seq, eop);
    q->sent = 1;
    q->finish = eop + SPW_GUARD;
}

/*
 * The link left Run on a tick from first to last. A message whose guard
 * time ends inside that span cannot be judged, and one whose guard time
 * ends later is sent again.
 */
static void spw_down_one(long long first, long long last)
{
    trace("link left Run between %lld and %lld", first, last);
    for (unsigned k = m.queue_head; k != m.queue_tail; k++) {
        struct queued *q = queue_at(k);
        if (!(q->route & VT_SPW_ROUTE_LINK) || q->abandoned || q->finish < 0)
            continue;
        if (q->finish >= first && (q->finish <= last || q->link_done)) {
            model_error("guard time of message %u ends on %lld, inside the link's exit from Run", q->seq, q->finish);
            continue;
        }
        if (q->finish > last)
            q->finish = -1;
    }
    for (unsigned k = m.queue_head; k != m.queue_tail; k++)
        if (!queue_at(k)->link_done)
            queue_at(k)->sent = 0;
    spw_change(SPW_IRQ_ONLY, "link exit interrupt", first, last);
    rmap_link_down(first, last);
}

long long vt_model_spw_next(void)
{
    for (unsigned k = m.queue_head; k != m.queue_tail; k++) {
        const struct queued *q = queue_at(k);
        if ((q->route & VT_SPW_ROUTE_LINK) && !q->link_done && !q->sent)
            return q->seq;
    }
    return -1;
}

long long vt_model_spw_abandoned(void)
{
    if (m.abandon_head == m.abandon_tail)
        return -1;
    return m.abandon_seq[m.abandon_head++ % QUEUE_DEPTH];
}

/*
 * Link state of tick t while it has run from reset with the enable clear.
 * Each timed state is left on its last tick, so ErrorReset holds on ticks
 * 0 to 3,071 and ErrorWait on 3,072 to 9,215.
 */
static uint32_t spw_state_after_reset(long long t)
{
    if (t < SPW_RESET_TICKS)
        return VT_SPW_STATE_ERROR_RESET;
    return t < SPW_RESET_TICKS + SPW_WAIT_TICKS ? VT_SPW_STATE_ERROR_WAIT : VT_SPW_STATE_READY;
}

/* SpaceWire time codes */

static int tc_may_run(long long t)
{
    return t >= m.tc_run_first && t <= m.tc_exit_last;
}

static int tc_in_run(long long t)
{
    return t > m.tc_run_last && t < m.tc_exit_first;
}

/* Bit period in Run as the port takes SPW_RATE */
static long long tc_period(void)
{
    uint32_t rate = m.spw_rate & VT_SPW_RATE_MASK;

    return rate < SPW_MIN_PERIOD ? SPW_MIN_PERIOD : rate > SPW_MAX_PERIOD ? SPW_MAX_PERIOD : rate;
}

/* Last tick on which the first bit of a code's ESC may show on the pins */
static long long tc_bound(const struct tc_code *c)
{
    long long run = 24 * c->period, start = SPW_START_PERIOD + 11 * c->period;

    return c->strobe + 3 + (run > start ? run : start);
}

/* The same, for a code that a strobe replaced or the link dropped before it could start */
static long long tc_latest(const struct tc_code *c)
{
    long long latest = tc_bound(c);

    if (c->replaced >= 0 && c->replaced + TC_PIN_LAG < latest)
        latest = c->replaced + TC_PIN_LAG;
    if (c->dropped_hi >= 0 && c->dropped_hi + TC_PIN_LAG < latest)
        latest = c->dropped_hi + TC_PIN_LAG;
    return latest;
}

static struct tc_code *tc_at(unsigned serial)
{
    return &m.tc_queue[serial % TC_CODES];
}

static void tc_step_add(int field, int kind, unsigned serial, long long lo, long long hi)
{
    if (m.tc_step_count == TC_STEPS) {
        model_error("more than %d time-code count steps open", TC_STEPS);
        return;
    }
    m.tc_steps[m.tc_step_count++] = (struct tc_step){ field, kind, serial, lo, hi };
}

/* Drop the open steps of a code, and keep the count it did step, if any */
static void tc_step_decide(unsigned serial, int field, long long lo, long long hi)
{
    int kept = 0;

    for (int i = 0; i < m.tc_step_count; i++)
        if (m.tc_steps[i].kind != STEP_OPEN || m.tc_steps[i].serial != serial)
            m.tc_steps[kept++] = m.tc_steps[i];
    m.tc_step_count = kept;
    m.tc_decided = 1;
    if (field >= 0)
        tc_step_add(field, STEP_SURE, serial, lo, hi);
}

/* Settle the pair of a code: the step of the given field is sure and its partner is dropped */
static void tc_pair_settle(unsigned serial, int field)
{
    int kept = 0;

    for (int i = 0; i < m.tc_step_count; i++) {
        struct tc_step s = m.tc_steps[i];
        if (s.kind == STEP_PAIR && s.serial == serial) {
            if (s.field != field)
                continue;
            s.kind = STEP_SURE;
        }
        m.tc_steps[kept++] = s;
    }
    m.tc_step_count = kept;
    m.tc_decided = 1;
    trace("time code %u of the pins' fall counted as %s", serial, field == VT_SPW_TC_SENT ? "sent" : "lost");
}

/*
 * A waiting code that the pins can no longer show: lost on the first of
 * its replacement and its drop. When the pins fell inside an ESC that may
 * have begun it, it was either sent on the pins or lost at the exit, and
 * exactly one of the two counts steps, which a later read can tell.
 */
static void tc_lose(unsigned serial)
{
    struct tc_code *c = tc_at(serial);
    long long lo, hi;

    if (c->cut >= 0) {
        trace("time code %02x of the strobe on %lld cut on the pins", c->value, c->strobe);
        lo = c->dropped_lo >= 0 ? c->dropped_lo : c->cut - TC_PIN_LAG;
        hi = c->dropped_hi >= 0 ? c->dropped_hi : m.tick;
        tc_step_decide(serial, -1, 0, 0);
        tc_step_add(VT_SPW_TC_SENT, STEP_PAIR, serial, c->cut - TC_PIN_LAG, c->cut + TC_SHOW_LAG);
        tc_step_add(VT_SPW_TC_LOST, STEP_PAIR, serial, lo + 1, hi + TC_SHOW_LAG);
        c->state = TC_EITHER;
        m.tc_outcome[TC_EITHER]++;
        return;
    }
    if (c->replaced >= 0 && (c->dropped_lo < 0 || c->replaced < c->dropped_lo))
        lo = hi = c->replaced;
    else if (c->dropped_lo >= 0) {
        lo = c->dropped_lo;
        hi = c->dropped_hi;
    } else if (c->maybe_dropped >= 0)
        lo = hi = c->maybe_dropped;
    else {
        model_error("time code %02x of the strobe on tick %lld not on the pins by tick %lld", c->value, c->strobe,
                    tc_bound(c));
        lo = c->strobe + 1;
        hi = m.tick;
    }
    trace("time code %02x of the strobe on %lld lost on %lld to %lld", c->value, c->strobe, lo, hi);
    tc_step_decide(serial, VT_SPW_TC_LOST, lo + 1, hi + TC_SHOW_LAG);
    c->state = TC_LOST;
    m.tc_outcome[TC_LOST]++;
}

static void tc_send(unsigned serial, long long pins)
{
    struct tc_code *c = tc_at(serial);

    trace("time code %02x of the strobe on %lld on the pins from %lld", c->value, c->strobe, pins);
    tc_step_decide(serial, VT_SPW_TC_SENT, pins - TC_PIN_LAG, pins + TC_SHOW_LAG);
    c->state = TC_SENT;
    m.tc_outcome[TC_SENT]++;
    if (pins - c->strobe > m.tc_wait_longest) {
        m.tc_wait_longest = pins - c->strobe;
        m.tc_wait_bound = tc_bound(c) - c->strobe;
    }
}

/*
 * Transmit counter on a strobe. A PPS strobe that comes less than half a
 * period after a flywheel strobe is late and does nothing here. Otherwise,
 * with the master enabled, the counter steps from the next tick and its
 * code waits from then, replacing a code that still waits.
 */
static void tc_strobe(long long t)
{
    uint32_t period = m.fly_period_before;
    int late = m.strobe_prev == STROBE_PPS && m.tc_strobe_flywheel && 2 * (t - m.tc_strobe_tick) < (long long)period;
    struct tc_code *c;
    unsigned serial;

    if (m.strobe_prev == STROBE_NONE)
        return;
    m.tc_strobe_tick = t;
    m.tc_strobe_flywheel = m.strobe_prev == STROBE_FLYWHEEL;
    if (late)
        trace("late PPS strobe on %lld", t);
    if (late || !(m.tc_ctrl & VT_SPW_TC_MASTER))
        return;
    m.tc_step_value = (m.tc_tx + 1) & VT_SPW_TC_TIME_MASK;
    m.tc_step_due = t + 1;

    for (serial = m.tc_head; serial != m.tc_tail; serial++) {
        c = tc_at(serial);
        if (c->state == TC_WAITING && c->replaced < 0)
            c->replaced = t;
    }
    if (m.tc_tail - m.tc_head == TC_CODES) {
        model_error("more than %d time codes open", TC_CODES);
        return;
    }
    serial = m.tc_tail++;
    c = tc_at(serial);
    memset(c, 0, sizeof *c);
    c->value = (uint8_t)m.tc_step_value;
    c->state = TC_WAITING;
    c->strobe = t;
    c->replaced = c->dropped_lo = c->dropped_hi = c->maybe_dropped = c->cut = -1;
    c->period = tc_period();
    trace("time code %02x waits from %lld", c->value, t + 1);
    tc_step_add(VT_SPW_TC_SENT, STEP_OPEN, serial, t + 2, NEVER);
    tc_step_add(VT_SPW_TC_LOST, STEP_OPEN, serial, t + 2, NEVER);
    if (!tc_may_run(t + 1)) {
        c->dropped_lo = c->dropped_hi = t + 1;
        tc_lose(serial);
    } else if (!tc_in_run(t + 1))
        c->maybe_dropped = t + 1;
}

/* The stepped transmit counter shows from the tick after the strobe */
static void tc_edge(long long t)
{
    if (m.tc_step_due == t) {
        m.tc_tx = m.tc_step_value;
        m.tc_step_due = -1;
    }
}

static void tc_reads_judge(void);

/*
 * Take the node's codes due on tick t, settle the codes whose last tick to
 * show on the pins, and the report of that, have passed, judge the reads
 * that waited for a code decided since, and fold the count steps that
 * every read now sees, and every read still to judge saw, into the counts.
 */
static void tc_tick(long long t)
{
    int kept = 0;
    long long oldest = NEVER;

    for (int i = 0; i < m.tc_node_count; i++) {
        const struct tc_taken *r = &m.tc_node[i];
        uint32_t value = (uint32_t)r->code & VT_SPW_TC_TIME_MASK;
        int field;

        if (r->due != t) {
            m.tc_node[kept++] = *r;
            continue;
        }
        if (!r->taken) {
            trace("time code %02x from the node not taken", r->code);
            continue;
        }
        m.tc_last = (uint32_t)r->code;
        if (r->code & VT_SPW_TC_FLAGS_MASK)
            field = VT_SPW_TC_RESERVED;
        else if (value == ((m.tc_rx + 1) & VT_SPW_TC_TIME_MASK)) {
            field = VT_SPW_TC_TICK;
            m.tc_time = time_of(r->k + 2);
            m.tc_code = (uint32_t)r->code;
            raise(VT_IRQ_TIME_CODE, t);
        } else
            field = VT_SPW_TC_OUT_OF_STEP;
        if (field != VT_SPW_TC_RESERVED)
            m.tc_rx = value;
        trace("time code %02x from the node taken, count %d", r->code, field);
        tc_step_add(field, STEP_SURE, 0, t + 1, t + TC_SHOW_LAG);
    }
    m.tc_node_count = kept;

    while (m.tc_head != m.tc_tail) {
        struct tc_code *c = tc_at(m.tc_head);
        if (c->state == TC_WAITING) {
            if (t <= tc_latest(c) + TC_CODE_BITS * c->period + TC_REPORT_SLACK)
                break;
            tc_lose(m.tc_head);
        }
        m.tc_head++;
    }

    if (m.tc_decided)
        tc_reads_judge();
    m.tc_decided = 0;
    for (int i = 0; i < m.tc_read_count; i++)
        if (m.tc_reads[i].tick < oldest)
            oldest = m.tc_reads[i].tick;
    kept = 0;
    for (int i = 0; i < m.tc_step_count; i++) {
        const struct tc_step *s = &m.tc_steps[i];
        if (s->kind == STEP_SURE && s->hi < t - 1 && s->hi <= oldest) {
            if (m.tc_base[s->field] < TC_COUNT_MAX)
                m.tc_base[s->field]++;
        } else
            m.tc_steps[kept++] = *s;
    }
    m.tc_step_count = kept;
}

/* Lowest and highest value a count may show on tick t; returns 1 while a code that may show is undecided */
static int tc_count_range(int field, long long t, uint32_t *low, uint32_t *high)
{
    uint32_t must = m.tc_base[field], may = 0;
    int open = 0;

    for (int i = 0; i < m.tc_step_count; i++) {
        const struct tc_step *s = &m.tc_steps[i];
        if (s->field != field || s->lo > t)
            continue;
        if (s->kind == STEP_SURE && s->hi <= t)
            must++;
        else
            may++;
        open |= s->kind == STEP_OPEN;
    }
    *low = must > TC_COUNT_MAX ? TC_COUNT_MAX : must;
    *high = must + may > TC_COUNT_MAX ? TC_COUNT_MAX : must + may;
    return open;
}

/*
 * A count read on tick t with every other step of it settled by then
 * tells how many of the pairs that show by t stepped it: all or none
 * settles them.
 */
static void tc_pairs_settle(int field, long long t, uint32_t got)
{
    unsigned pairs[TC_CODES];
    uint32_t must = m.tc_base[field];
    int count = 0;

    for (int i = 0; i < m.tc_step_count; i++) {
        const struct tc_step *s = &m.tc_steps[i];
        if (s->field != field || s->lo > t)
            continue;
        if (s->kind == STEP_OPEN || s->hi > t || (s->kind == STEP_PAIR && count == TC_CODES))
            return;
        if (s->kind == STEP_SURE)
            must++;
        else
            pairs[count++] = s->serial;
    }
    if (count == 0 || must + (uint32_t)count >= TC_COUNT_MAX || (got != must && got != must + (uint32_t)count))
        return;
    for (int k = 0; k < count; k++)
        tc_pair_settle(pairs[k], got == must ? (field == VT_SPW_TC_SENT ? VT_SPW_TC_LOST : VT_SPW_TC_SENT) : field);
}

static int tc_field_of(unsigned addr, int half)
{
    return (int)(addr - VT_REG_SPW_TC_COUNT0) / 2 + half;
}

/* Count register as it holds on tick t, with every open step still to come */
static uint32_t tc_count_word(unsigned addr, long long t)
{
    uint32_t word = 0;

    for (int half = 0; half < 2; half++) {
        int field = tc_field_of(addr, half);
        uint32_t low, high;

        if (field >= TC_FIELDS)
            break;
        (void)tc_count_range(field, t, &low, &high);
        word |= low << (16 * half);
    }
    return word;
}

/*
 * Check both halves of a count register read on tick t. A count never
 * falls. A read on a tick on which a code that may show is not yet
 * decided is kept and judged again once it is.
 */
static int tc_count_check(unsigned addr, long long t, uint32_t seen)
{
    int ok = 1, open = 0;
    size_t used = 0;

    m.allowed[0] = 0;
    for (int half = 0; half < 2; half++) {
        int field = tc_field_of(addr, half);
        uint32_t got = (seen >> (16 * half)) & TC_COUNT_MAX, low = 0, high = 0;

        if (field < TC_FIELDS) {
            tc_pairs_settle(field, t, got);
            open |= tc_count_range(field, t, &low, &high);
            if (m.tc_seen[field] > low)
                low = m.tc_seen[field];
        }
        if (got < low || got > high)
            ok = 0;
        else if (field < TC_FIELDS)
            m.tc_seen[field] = got;
        if (low < high)
            m.allowed_range = 1;
        used += (size_t)snprintf(m.allowed + used, sizeof m.allowed - used, "%s[%d:%d]=%u..%u", half ? "," : "",
                                 16 * half + 15, 16 * half, low, high);
    }
    if (ok && open) {
        if (m.tc_read_count == TC_READS)
            model_error("more than %d reads of the time-code counts wait for their codes", TC_READS);
        else
            m.tc_reads[m.tc_read_count++] = (struct tc_read){ addr, t, seen };
    }
    return ok;
}

/* Judge the reads whose codes are all decided now, against the counts of their own ticks */
static void tc_reads_judge(void)
{
    int kept = 0;

    for (int i = 0; i < m.tc_read_count; i++) {
        const struct tc_read *r = &m.tc_reads[i];
        int open = 0;

        for (int half = 0; half < 2; half++) {
            int field = tc_field_of(r->addr, half);
            uint32_t low, high;
            if (field < TC_FIELDS)
                open |= tc_count_range(field, r->tick, &low, &high);
        }
        if (open) {
            m.tc_reads[kept++] = *r;
            continue;
        }
        for (int half = 0; half < 2; half++) {
            int field = tc_field_of(r->addr, half);
            uint32_t got = (r->seen >> (16 * half)) & TC_COUNT_MAX, low, high;

            if (field >= TC_FIELDS)
                continue;
            tc_pairs_settle(field, r->tick, got);
            (void)tc_count_range(field, r->tick, &low, &high);
            if (got < low || got > high)
                model_error("time-code count register 0x%03x [%d:%d] read on tick %lld: %u, the codes decided since allow %u..%u",
                            r->addr, 16 * half + 15, 16 * half, r->tick, got, low, high);
        }
        trace("read of 0x%03x on tick %lld judged", r->addr, r->tick);
    }
    m.tc_read_count = kept;
}

static void tc_received_one(int code, long long k, long long f, int parity_ok, int in_run)
{
    long long taken = f + TC_TAKE_LAG;

    if (taken <= m.tick || f <= k) {
        model_error("time code %02x with k %lld and f %lld told on tick %lld", code & 0xFF, k, f, m.tick);
        return;
    }
    if (m.tc_node_count == TC_RECEIVED) {
        model_error("more than %d time codes from the node open", TC_RECEIVED);
        return;
    }
    trace("time code %02x from the node, k %lld, f %lld%s", code & 0xFF, k, f, parity_ok && in_run ? "" : ", not taken");
    m.tc_node[m.tc_node_count++] = (struct tc_taken){ code & 0xFF, parity_ok && in_run, k, taken };
}

/* A waiting code that may show on the pins on tick pins */
static int tc_may_show(const struct tc_code *c, long long pins)
{
    return c->state == TC_WAITING && pins > c->strobe + 1 && pins <= tc_latest(c);
}

/*
 * A code on the pins is the oldest waiting code of its value that may show
 * then, or else the oldest that may show. The codes before it are lost.
 */
static void tc_sent_one(int code, long long pins)
{
    for (unsigned serial = m.tc_head; code >= 0 && serial != m.tc_tail; serial++) {
        if (!tc_may_show(tc_at(serial), pins) || tc_at(serial)->value != code)
            continue;
        for (unsigned older = m.tc_head; older != serial; older++)
            if (tc_at(older)->state == TC_WAITING)
                tc_lose(older);
        tc_send(serial, pins);
        return;
    }
    for (unsigned serial = m.tc_head; serial != m.tc_tail; serial++) {
        struct tc_code *c = tc_at(serial);
        int plain = c->replaced < 0 && c->dropped_lo < 0 && c->maybe_dropped < 0;

        if (c->state != TC_WAITING)
            continue;
        if (pins <= c->strobe + 1)
            break;
        if (pins > tc_latest(c) && !(plain && (code < 0 || code == c->value))) {
            tc_lose(serial);
            continue;
        }
        if (pins > tc_bound(c))
            model_error("time code %02x of the strobe on tick %lld first on the pins on %lld, after its bound %lld",
                        c->value, c->strobe, pins, tc_bound(c));
        if (code >= 0 && code != c->value)
            model_error("time code %02x on the pins on tick %lld, the code that waits from the strobe on %lld is %02x",
                        code, pins, c->strobe, c->value);
        tc_send(serial, pins);
        return;
    }
    model_error("time code %02x on the pins on tick %lld with no code that may show then", code & 0xFF, pins);
}

static void tc_cut_one(long long pins)
{
    for (unsigned serial = m.tc_head; serial != m.tc_tail; serial++) {
        struct tc_code *c = tc_at(serial);

        if (c->state == TC_WAITING && pins > c->strobe + 1 && pins <= tc_latest(c)) {
            c->cut = pins;
            return;
        }
    }
}

/* A link exit drops every code that waits, on the later of the exit and its own first tick */
static void tc_run_one(int in_run, long long first, long long last)
{
    trace("link %s Run on %lld to %lld", in_run ? "entered" : "left", first, last);
    if (in_run) {
        m.tc_run_first = first;
        m.tc_run_last = last;
        m.tc_exit_first = m.tc_exit_last = NEVER;
        return;
    }
    m.tc_exit_first = first;
    m.tc_exit_last = last;
    for (unsigned serial = m.tc_head; serial != m.tc_tail; serial++) {
        struct tc_code *c = tc_at(serial);
        long long queued = c->strobe + 1;

        if (c->state != TC_WAITING || c->dropped_lo >= 0)
            continue;
        c->dropped_lo = first > queued ? first : queued;
        c->dropped_hi = last > queued ? last : queued;
    }
}

void vt_model_time_preset(long long tick, unsigned long long value)
{
    for (int i = 0; i < branches; i++) {
        branch_select(i);
        if (tick < m.tick)
            model_error("tick count preset for tick %lld told on tick %lld", tick, m.tick);
        m.time_preset = 1;
        m.time_preset_tick = tick;
        m.time_preset_value = value;
    }
    branch_select(0);
}

void vt_model_spw_tc_received(int code, long long k, long long f, int parity_ok, int in_run)
{
    for (int i = 0; i < branches; i++) {
        branch_select(i);
        tc_received_one(code, k, f, parity_ok, in_run);
    }
    branch_select(0);
}

void vt_model_spw_tc_sent(int code, long long pins)
{
    for (int i = 0; i < branches; i++) {
        branch_select(i);
        tc_sent_one(code, pins);
    }
    branch_select(0);
}

void vt_model_spw_tc_cut(long long pins)
{
    for (int i = 0; i < branches; i++) {
        branch_select(i);
        tc_cut_one(pins);
    }
    branch_select(0);
}

void vt_model_spw_tc_run(int in_run, long long first, long long last)
{
    for (int i = 0; i < branches; i++) {
        branch_select(i);
        tc_run_one(in_run, first, last);
    }
    branch_select(0);
}

long long vt_model_spw_tc_codes(int outcome)
{
    long long waiting = 0;

    if (outcome >= TC_SENT && outcome <= TC_EITHER)
        return m.tc_outcome[outcome];
    if (outcome == TC_READS_OPEN)
        return m.tc_read_count;
    if (outcome == TC_PAIRS_OPEN) {
        for (int i = 0; i < m.tc_step_count; i++)
            waiting += m.tc_steps[i].kind == STEP_PAIR && m.tc_steps[i].field == VT_SPW_TC_SENT;
        return waiting;
    }
    for (unsigned serial = m.tc_head; serial != m.tc_tail; serial++)
        waiting += tc_at(serial)->state == TC_WAITING;
    return waiting;
}

void vt_model_spw_tc_wait(long long *longest, long long *bound)
{
    *longest = m.tc_wait_longest;
    *bound = m.tc_wait_bound;
}

int vt_model_spw_tc_strobe(long long *tick)
{
    *tick = m.tc_strobe_tick;
    return m.tc_strobe_flywheel;
}

/* Accept stage, pile-up and events */

static struct record *record_current(void)
{
    return &m.rec[m.window_record];
}

static void event_accept(long long t, const struct request *r)
{
    const struct aligned *al = &m.aligned[(t - ACCEPT_LAG) & (ALIGNED_DEPTH - 1)];
    const struct config *c = &m.cfg;
    unsigned length = r->length, towers = r->towers;
    struct message *msg;
    struct record *rec;
    int pre = 0;

    if (m.msg_tail - m.msg_head >= QUEUE_DEPTH || m.rec_tail - m.rec_head >= QUEUE_DEPTH) {
        fprintf(stderr, "vt_model: output queue overflow at tick %lld\n", t);
        return;
    }

    for (unsigned i = 1; i <= c->pre_window; i++) {
        long long request_tick = t - (long long)i - DECISION_LAG;
        if (request_tick >= 0 && m.pileup[request_tick & (PILEUP_DEPTH - 1)])
            pre = 1;
    }

    msg = &m.msg[m.msg_tail % QUEUE_DEPTH];
    msg->beat[0] = m.seq_next | (uint64_t)(m.epoch & 0xFFFF) << 32 | (uint64_t)(r->engine & 0xF) << 48 |
                   (uint64_t)(r->mode & 0xF) << 52 | (uint64_t)r->word << 56;
    msg->beat[1] = time_of(t);
    msg->beat[2] = (uint64_t)towers << VT_READOUT_TOWERS_SHIFT | (uint64_t)length << VT_READOUT_WINDOW_SHIFT |
                   (uint64_t)(r->filter & 3) << VT_READOUT_CLASS_SHIFT | (r->sampled ? VT_READOUT_SAMPLE : 0) |
                   (cal_at(t - ACCEPT_LAG)->link_up ? 0 : VT_READOUT_CAL_DOWN);
    msg->due = t;
    queue_accept(t, msg);
    if (spw_route() & VT_SPW_ROUTE_STREAM)
        m.msg_tail++;

    m.window_record = (int)(m.rec_tail % QUEUE_DEPTH);
    rec = &m.rec[m.rec_tail++ % QUEUE_DEPTH];
    memset(rec, 0, sizeof *rec);
    rec->beat[0] = time_of(t);
    rec->beat[1] = msg->beat[0];
    rec->beat[2] = al->towers | (uint64_t)(al->multiplicity & 0x7F) << 16 | (uint64_t)(al->cno & 1) << 24 |
                   (uint64_t)(r->ecc & 1) << 25 | (uint64_t)pre << 26 | (uint64_t)(al->stale_layers & 0xFFF) << 32;
    rec->beat[3] = al->first_pairs;
    rec->beat[4] = al->prompt[0];
    rec->beat[5] = al->prompt[1] & 0xFFFFFFFFu;
    rec->beat[7] = msg->beat[2];
    rec->due = t + length;

    m.mon_live[m.b.lines + ENGINES + r->engine] = saturate_add32(m.mon_live[m.b.lines + ENGINES + r->engine]);
    m.seq_next++;
    m.accepts++;
    m.window_valid = 1;
    m.window_accept = t;
    m.window_last = t + length - 1;

    /* gather the energy over the peak span read now */
    m.energy_open = 1;
    m.energy_record = m.window_record;
    m.energy_last = t + (long long)c->cal_span;
}

/* Peak moving sum of aligned tick t - 40 into the record of the accept whose span holds t */
static void energy_collect(long long t)
{
    struct record *rec = &m.rec[m.energy_record];
    uint64_t energy = (rec->beat[7] & VT_READOUT_ENERGY_MASK) >> VT_READOUT_ENERGY_SHIFT;
    uint16_t sum;

    if (!m.energy_open)
        return;
    sum = cal_at(t - ACCEPT_LAG)->sum;
    if (sum > energy)
        rec->beat[7] = (rec->beat[7] & ~VT_READOUT_ENERGY_MASK) | (uint64_t)sum << VT_READOUT_ENERGY_SHIFT;
    if (t >= m.energy_last)
        m.energy_open = 0;
}

/* Add pile-up and late tiles of accept time t to the open window */
static void window_collect(long long t)
{
    struct record *rec = record_current();
    long long request_tick = t - DECISION_LAG;
    long long a = t - ACCEPT_LAG;

    if (request_tick >= 0 && m.pileup[request_tick & (PILEUP_DEPTH - 1)]) {
        rec->beat[2] |= 1ull << 27;
        rec->beat[2] += 1ull << 48;
    }
    if (a >= 0) {
        const struct aligned *al = &m.aligned[a & (ALIGNED_DEPTH - 1)];
        uint64_t late0 = al->tile_edges[0], late1 = al->tile_edges[1];
        rec->beat[5] |= (late0 & 0xFFFFFFFFu) << 32;
        rec->beat[6] |= (late0 >> 32) | late1 << 32;
    }
}

static int accept_stage(long long t)
{
    const struct config *c = &m.cfg;
    long long request_tick = t - DECISION_LAG;
    const struct request *r = request_tick >= 0 ? &m.request[request_tick & (REQUEST_DEPTH - 1)] : NULL;
    unsigned busy = t >= BUSY_LAG ? m.busy[(t - BUSY_LAG) & 7] : 0;
    int tick_class;

    /* EVT_LEVEL shows the same counts as the Fifo test */
    m.level_msg = (unsigned)(m.accepts - m.releases_prev2);
    m.level_rec = (unsigned)(m.accepts - m.rec_handshakes_prev2);

    if (window_open_at(t))
        tick_class = CLASS_WINDOW;
    else if (busy & c->busy_enable)
        tick_class = CLASS_BUSY;
    else if (m.level_msg >= 8 || m.level_rec >= 4)
        tick_class = CLASS_FIFO;
    else if (r && r->config)
        tick_class = CLASS_CONFIG;
    else
        tick_class = CLASS_LIVE;

    m.class_prev = tick_class;
    m.lost_prev = -1;
    m.filtered_prev = 0;
    m.accept_now = 0;
    m.tower_read = 0;

    if (window_open_at(t))
        window_collect(t);
    energy_collect(t);

    if (r && r->pass) {
        if (r->removed) {
            trace("request of class %d removed by the filter", r->filter);
            m.filtered_prev = 1;
        } else if (tick_class == CLASS_LIVE) {
            m.tower_read = r->towers;
            trace("accept, word 0x%02x engine %d class %d%s, towers 0x%04x, window %u", r->word, r->engine, r->filter,
                  r->sampled ? " sampled" : "", m.tower_read, r->length);
            event_accept(t, r);
            energy_collect(t);
            m.accept_now = 1;
        } else if (tick_class == CLASS_WINDOW)
            m.lost_prev = COUNT_LOST_WINDOW;
        else if (tick_class == CLASS_BUSY)
            m.lost_prev = COUNT_LOST_BUSY;
        else if (tick_class == CLASS_FIFO)
            m.lost_prev = COUNT_LOST_FIFO;
    }
    return m.accept_now;
}

/* RMAP target */

static int apb_read(int address, unsigned *data);
static int apb_write(int address, unsigned data, int strb);
static int image_window(unsigned addr);
static int rmap_pairs_check(long long t, uint32_t seen);

/* Window accesses wait: an image read 4 ticks, a staging write 1, a monitor window read 5 */
enum { IMAGE_READ_WAITS = 4, STAGING_WRITE_WAITS = 1, MONITOR_READ_WAITS = 5 };
enum { RMAP_FIELD_COUNT_MAX = 0xFFFF, RMAP_LAST_WORD = 0x7FFC, RMAP_MAX_LENGTH = 256 };

/* Note SPW_CTRL as it reads from tick from on */
static void ctrl_note(long long from)
{
    struct rmap_target *r = &m.rm;

    if (r->ctrl_count == CTRL_HISTORY) {
        memmove(r->ctrl_value, r->ctrl_value + 1, sizeof r->ctrl_value[0] * (CTRL_HISTORY - 1));
        memmove(r->ctrl_from, r->ctrl_from + 1, sizeof r->ctrl_from[0] * (CTRL_HISTORY - 1));
        r->ctrl_count--;
    }
    r->ctrl_value[r->ctrl_count] = m.spw_ctrl;
    r->ctrl_from[r->ctrl_count++] = from;
}

static void rmap_apply(int field, uint32_t value)
{
    struct rmap_target *r = &m.rm;

    if (field == RMAP_IRQ_FIELD)
        m.irq_status |= VT_IRQ_RMAP;
    else if (field == RMAP_STATUS_FIELD)
        r->status_word = value;
    else if (field == RMAP_CLEAR_FIELD) {
        if (!r->clear_pending)
            return;
        trace("RMAP write clears the link enable");
        r->clear_pending = 0;
        m.spw_ctrl &= ~VT_SPW_ENABLE;
        ctrl_note(m.tick);
    } else if (r->count[field - RMAP_FIELD] < RMAP_FIELD_COUNT_MAX)
        r->count[field - RMAP_FIELD]++;
}

/*
 * A change of the target on an event from tick first to last: a count
 * shows from first + 1 up to last + 4, RMAP_STATUS and the link clear from
 * the tick after, and the interrupt two ticks after. The model takes each
 * on the latest tick of its span.
 */
static void rmap_change(int field, uint32_t value, const char *what, long long first, long long last)
{
    struct rmap_target *r = &m.rm;
    long long lo, hi;
    int span = -1, key = -1;

    if (field == RMAP_IRQ_FIELD) {
        int listed = 0;

        lo = first + RMAP_IRQ_LAG;
        hi = last + RMAP_IRQ_LAG;
        if (lo == hi && hi > m.tick) {
            raise(VT_IRQ_RMAP, first);
            return;
        }

        /* a bounded set of a bit that is already set or due shows nothing */
        for (int i = 0; i < m.changes; i++)
            listed |= m.change[i].field == RMAP_IRQ_FIELD;
        if (listed || !irq_free(VT_IRQ_RMAP))
            return;
    } else if (field == RMAP_STATUS_FIELD || field == RMAP_CLEAR_FIELD) {
        lo = first + RMAP_STATUS_LAG;
        hi = last + RMAP_STATUS_LAG;
    } else {
        int open = 0;
        for (int i = 0; i < m.changes; i++)
            open += m.change[i].field == field;
        if (r->count[field - RMAP_FIELD] + (uint32_t)open >= RMAP_FIELD_COUNT_MAX)
            return;
        lo = first + 1;
        hi = last + SPW_SHOW_LAG;
    }
    if (hi <= m.tick) {
        rmap_apply(field, value);
        return;
    }
    if (m.changes == SPW_CHANGES) {
        model_error("more than %d SpaceWire and RMAP changes waiting", SPW_CHANGES);
        return;
    }
    if (lo < hi) {
        key = EVENT_SPW * 4096 + (m.spw_serial++ & 4095);
        if (field == RMAP_IRQ_FIELD)
            span = span_new(what, VT_REG_IRQ_STATUS, VT_IRQ_RMAP, 0, VT_IRQ_RMAP, lo, hi);
        else if (field == RMAP_STATUS_FIELD)
            span = span_new(what, VT_REG_RMAP_STATUS, 0xFFFF00FFu, r->status_word, value, lo, hi);
        else if (field == RMAP_CLEAR_FIELD)
            span = span_new(what, VT_REG_SPW_CTRL, VT_SPW_ENABLE, VT_SPW_ENABLE, 0, lo, hi);
        else {
            int k = field - RMAP_FIELD;
            unsigned shift = 16u * (unsigned)(k % 2);
            span = span_new(what, VT_REG_RMAP_COUNT0 + 4u * (unsigned)(k / 2), (uint32_t)RMAP_FIELD_COUNT_MAX << shift,
                            0, 1u << shift, lo, hi);
            m.span[span].kind = SPAN_ADD;
            m.span[span].new_value = 1u << shift;
        }
        m.span[span].key = key;
    }
    m.change[m.changes++] = (struct spw_change){ field, key, hi, value };
}

static void rmap_count(int count, const char *what, long long first, long long last)
{
    rmap_change(RMAP_FIELD + count, 0, what, first, last);
}

/* Byte address of word i of the command */
static unsigned rmap_word_address(int i)
{
    const struct rmap_target *r = &m.rm;

    return (unsigned)(r->command & 1 ? r->address + 4u * (unsigned)i : r->address);
}

/* Wait states of an access that starts now, as for the same APB access */
static int rmap_waits(unsigned addr, int write)
{
    int image = image_window(addr);

    if (image >= 0) {
        int word = (int)((addr - window_base(image)) >> 2);
        if (injection_open())
            model_error("RMAP image access at 0x%04x during an injection, whose wait is not fixed", addr);
        if (!write)
            return IMAGE_READ_WAITS;
        return image == STAGING && m.kind[word] != HOLE ? STAGING_WRITE_WAITS : 0;
    }
    if (addr >= VT_MON_LAST && addr < VT_MON_PREV + MON_WINDOW_BYTES)
        return write ? 0 : MONITOR_READ_WAITS;
    return 0;
}

/* Raise the access of the next word, set up on tick setup */
static void rmap_issue(long long setup, int write, unsigned addr, uint32_t data)
{
    struct rmap_target *r = &m.rm;

    r->access = ACCESS_WAITING;
    r->access_setup = setup;
    r->access_write = write;
    r->access_addr = addr;
    r->access_data = data;
}

static void rmap_reply_build(long long ready)
{
    struct rmap_target *r = &m.rm;
    struct rmap_reply *p;
    int offset = 4 + 4 * (r->header[2] & 3), n = 0, first, write = (r->command >> 3) & 1;
    uint8_t *b;

    if (r->reply_tail - r->reply_head >= RMAP_REPLIES) {
        model_error("more than %d RMAP replies not taken by the testbench", RMAP_REPLIES);
        r->reply_head++;
    }
    p = &r->replies[r->reply_tail++ % RMAP_REPLIES];
    b = p->bytes;

    /* reply address without its leading zero bytes */
    for (int i = 4; i < offset; i++)
        if (n || r->header[i])
            b[n++] = r->header[i];
    first = n;
    b[n++] = r->header[offset];
    b[n++] = 0x01;
    b[n++] = r->header[2] & 0x3F;
    b[n++] = (uint8_t)r->status;
    b[n++] = r->header[0];
    b[n++] = (uint8_t)(r->tid >> 8);
    b[n++] = (uint8_t)r->tid;
    if (!write) {
        unsigned length = r->status ? 0 : (unsigned)r->data_length;
        b[n++] = 0;
        b[n++] = (uint8_t)(length >> 16);
        b[n++] = (uint8_t)(length >> 8);
        b[n++] = (uint8_t)length;
    }
    b[n] = vt_model_rmap_crc8(b + first, (unsigned)(n - first));
    n++;
    if (!write) {
        int start = n;
        if (r->status == 0)
            for (int w = 0; w < r->words; w++)
                for (int k = 3; k >= 0; k--)
                    b[n++] = (uint8_t)(r->buffer[w] >> (8 * k));
        b[n] = r->status ? 0 : vt_model_rmap_crc8(b + start, (unsigned)(n - start));
        n++;
    }
    p->length = n;
    p->ready = ready;
    p->earliest = ready + 1 + (10LL * n + 5) * SPW_MIN_PERIOD;
    trace("RMAP reply of %d bytes ready on %lld, status %d", n, ready, r->status);
}

/*
 * The command's last access was answered or its packet's last character
 * read on tick x: the reply is ready on x + 1, and without a reply the
 * command ends there.
 */
static void rmap_command_done(long long x)
{
    struct rmap_target *r = &m.rm;

    if (r->reply) {
        rmap_reply_build(x + 1);
        r->waiting = 1;
        r->ready = x + 1;
    } else
        r->end_due = x + 1;
}

static void rmap_end(long long e, long long slack)
{
    struct rmap_target *r = &m.rm;

    trace("RMAP command ends on %lld with status %d, transaction %d", e, r->status, r->tid);
    rmap_count(r->status ? RM_ERROR : RM_DONE, r->status ? "RMAP error count" : "RMAP done count", e - slack, e);
    if (r->status)
        rmap_change(RMAP_IRQ_FIELD, 0, "RMAP interrupt", e - slack, e);
    rmap_change(RMAP_STATUS_FIELD, (uint32_t)r->status | (uint32_t)r->tid << 16, "RMAP_STATUS", e - slack, e);
    if (r->clear_pending) {
        rmap_change(RMAP_CLEAR_FIELD, 0, "link enable cleared by RMAP", e - slack, e);
        if (r->clear_tail - r->clear_head < RMAP_CLEARS)
            r->clears[r->clear_tail++ % RMAP_CLEARS] = e + RMAP_STATUS_LAG;
    }
    r->end_tick = e;
    r->end_status = r->status;
    r->end_tid = r->tid;
    r->waiting = 0;
    r->reply = 0;
    r->command = -1;
    r->resume = e;
    r->slack = slack;
    r->drop_first = r->drop_last = -1;
}

static void rmap_drop(long long e, long long slack)
{
    trace("RMAP reply dropped on %lld", e);
    rmap_count(RM_DROPPED, "RMAP dropped count", e - slack, e);
    rmap_end(e, slack);
}

/* Judge the header on its CRC byte, read on tick t */
static void rmap_header(long long t)
{
    struct rmap_target *r = &m.rm;
    const uint8_t *h = r->header;
    int offset = 4 + 4 * (h[2] & 3), type = h[2] >> 6, code = (h[2] >> 2) & 0xF, increment = code & 1;
    unsigned long long address, length, last;

    if (vt_model_rmap_crc8(h, (unsigned)(r->header_length - 1)) != h[r->header_length - 1]) {
        trace("RMAP header CRC error");
        rmap_count(RM_HEADER, "RMAP header error count", t - r->slack, t);
        rmap_change(RMAP_IRQ_FIELD, 0, "RMAP header interrupt", t - r->slack, t);
        r->phase = PH_DROP_HEADER;
        return;
    }
    address = (unsigned long long)h[offset + 4] << 24 | (unsigned)h[offset + 5] << 16 | (unsigned)h[offset + 6] << 8 |
              h[offset + 7];
    length = (unsigned)h[offset + 8] << 16 | (unsigned)h[offset + 9] << 8 | h[offset + 10];
    last = increment ? address + length - 4 : address;
    r->command = code;
    r->reply = (code >> 1) & 1;
    r->tid = h[offset + 1] << 8 | h[offset + 2];
    r->address = (uint32_t)address;
    r->data_length = (int)(length > RMAP_MAX_LENGTH ? 0 : length);
    r->words = r->data_length / 4;
    r->status = 0;
    if (type != 1 || code < 2 || (code >= 4 && code <= 6))
        r->status = 2;
    else if (h[3] != ((r->sampled >> 16) & 0xFF))
        r->status = 3;
    else if (code == 7 || h[offset + 3] != 0 || (address & 3) || (length & 3) || length < 4 || length > RMAP_MAX_LENGTH ||
             last > RMAP_LAST_WORD)
        r->status = 10;
    trace("RMAP command 0x%02x, transaction %d, address 0x%08llx, length %llu, status %d", h[2], r->tid, address,
          length, r->status);
    r->next_word = 0;
    r->word_bytes = 0;
    r->data_crc = 0;
    if (r->status)
        r->phase = PH_SKIP;
    else if (code & 8)
        r->phase = PH_DATA;
    else
        r->phase = PH_END;
}

static void rmap_discarded(long long t)
{
    trace("RMAP packet discarded");
    rmap_count(RM_DISCARDED, "RMAP discarded count", t - m.rm.slack, t);
}

/* A command's packet ends on tick t with a status of its own, or none */
static void rmap_packet_end(long long t, int status)
{
    struct rmap_target *r = &m.rm;

    if (r->status == 0)
        r->status = status;
    r->phase = PH_FIRST;
    if (r->status == 0 && (r->command & 0xC) == 0xC) {
        r->executing = 1;
        r->next_word = 1;
        rmap_issue(t + 1, 1, rmap_word_address(0), r->buffer[0]);
        return;
    }
    if (r->status == 0 && !(r->command & 8)) {
        r->executing = 1;
        r->next_word = 1;
        rmap_issue(t + 1, 0, rmap_word_address(0), 0);
        return;
    }
    rmap_command_done(t);
}

/* Take one character on tick t */
static void rmap_take(long long t, const struct rmap_char *c)
{
    struct rmap_target *r = &m.rm;
    int end = c->kind != RMAP_KIND_DATA, status_end = c->kind == RMAP_KIND_EEP ? 7 : 5;
    long long earliest = r->resume - r->slack;

    if (c->lo > earliest)
        earliest = c->lo;
    r->slack = t - earliest;
    r->chars_read++;

    switch (r->phase) {
    case PH_FIRST:
        if (end) {
            rmap_discarded(t);
            return;
        }
        r->sampled = r->ctrl;
        r->status = 0;
        r->command = -1;
        r->reply = 0;
        if ((r->sampled & 1) && c->data == ((r->sampled >> 8) & 0xFF)) {
            r->header[0] = c->data;
            r->count_bytes = 1;
            r->phase = PH_PROTOCOL;
        } else
            r->phase = PH_DISCARD;
        return;
    case PH_PROTOCOL:
        if (end) {
            rmap_discarded(t);
            r->phase = PH_FIRST;
        } else if (c->data != 0x01)
            r->phase = PH_DISCARD;
        else {
            r->header[1] = c->data;
            r->count_bytes = 2;
            r->header_length = RMAP_HEADER_MAX;
            r->phase = PH_HEADER;
        }
        return;
    case PH_DISCARD:
        if (end) {
            rmap_discarded(t);
            r->phase = PH_FIRST;
        }
        return;
    case PH_DROP_HEADER:
        if (end)
            r->phase = PH_FIRST;
        return;
    case PH_HEADER:
        if (end) {
            trace("RMAP header cut after %d bytes", r->count_bytes);
            rmap_count(RM_HEADER, "RMAP header error count", t - r->slack, t);
            rmap_change(RMAP_IRQ_FIELD, 0, "RMAP header interrupt", t - r->slack, t);
            r->phase = PH_FIRST;
            return;
        }
        r->header[r->count_bytes++] = c->data;
        if (r->count_bytes == 3)
            r->header_length = 16 + 4 * (c->data & 3);
        if (r->count_bytes == r->header_length)
            rmap_header(t);
        return;
    case PH_DATA:
        if (end) {
            rmap_packet_end(t, status_end);
            return;
        }
        r->data_crc = (uint8_t)vt_model_rmap_crc8_byte(r->data_crc, c->data);
        r->word_value = r->word_value << 8 | c->data;
        if (++r->word_bytes == 4) {
            r->word_bytes = 0;
            if (r->command & 4)
                r->buffer[r->next_word] = r->word_value;
            else
                rmap_issue(t + 1, 1, rmap_word_address(r->next_word), r->word_value);
            if (++r->next_word == r->words)
                r->phase = PH_DATA_CRC;
        }
        return;
    case PH_DATA_CRC:
        if (end)
            rmap_packet_end(t, status_end);
        else if (c->data != r->data_crc) {
            trace("RMAP data CRC 0x%02x, computed 0x%02x", c->data, r->data_crc);
            r->status = 4;
            r->phase = PH_SKIP;
        } else
            r->phase = PH_END;
        return;
    case PH_END:
        if (!end) {
            r->status = 6;
            r->phase = PH_SKIP;
        } else
            rmap_packet_end(t, c->kind == RMAP_KIND_EEP ? 7 : 0);
        return;
    case PH_SKIP:
        if (end)
            rmap_packet_end(t, c->kind == RMAP_KIND_EEP ? 7 : 0);
        return;
    default: return;
    }
}

/* The target reads one character on tick t when it is reading and one waits */
static void rmap_read_step(long long t)
{
    struct rmap_target *r = &m.rm;
    struct rmap_char c;

    if (r->access != ACCESS_NONE || r->executing || r->waiting || r->end_due > t || t < r->resume)
        return;
    if (r->head == r->tail || r->queue[r->head % RMAP_CHARS].readable > t)
        return;
    c = r->queue[r->head++ % RMAP_CHARS];
    rmap_take(t, &c);
}

/* Make the target's access that is answered on tick t */
static void rmap_answer(long long t)
{
    struct rmap_target *r = &m.rm;
    unsigned value = 0;
    int error;

    r->master = MASTER_RMAP;
    if (r->access_write)
        error = apb_write((int)r->access_addr, r->access_data, 0xF);
    else {
        for (int i = 0; i < m.spans; i++)
            if (m.span[i].addr == r->access_addr && span_open(i, t - 1))
                model_error("RMAP read of 0x%04x while its %s is bounded", r->access_addr, m.span[i].what);
        if (r->access_addr >= VT_REG_SPW_TC_COUNT0 && r->access_addr <= VT_REG_SPW_TC_COUNT2)
            model_error("RMAP read of a time-code count, which the model judges only over APB");
        error = apb_read((int)r->access_addr, &value);
        if (r->access_addr >= VT_MON_LAST && r->access_addr < VT_MON_PREV + MON_WINDOW_BYTES)
            detect_disturbed(t, "a monitor window read over RMAP");
    }
    r->master = MASTER_APB;
    trace("RMAP %s 0x%04x %08x%s", r->access_write ? "write" : "read", r->access_addr,
          r->access_write ? r->access_data : value, error ? " refused" : "");
    r->accesses++;
    r->access = ACCESS_NONE;
    r->resume = t + 1;

    if (!r->access_write)
        r->buffer[r->next_word - 1] = value;
    if (error) {
        r->status = 10;
        r->executing = 0;
        if (r->phase == PH_FIRST)
            rmap_command_done(t);
        else
            r->phase = PH_SKIP;
        return;
    }
    if (r->executing) {
        if (r->next_word < r->words) {
            int i = r->next_word++;
            rmap_issue(t + 1, r->access_write, rmap_word_address(i), r->access_write ? r->buffer[i] : 0);
        } else {
            r->executing = 0;
            rmap_command_done(t);
        }
    }
}

/* One access starts on tick t when the block is free, the master that did not start the last going first */
static void rmap_arbitrate(long long t)
{
    struct rmap_target *r = &m.rm;
    int target = r->access == ACCESS_WAITING && r->access_setup <= t;
    int apb = r->apb_waiting && r->apb_setup <= t;

    if (r->access == ACCESS_STARTED || r->apb_busy || (!target && !apb))
        return;
    if (target && apb)
        target = r->last_starter == MASTER_APB;
    if (target) {
        r->access = ACCESS_STARTED;
        r->access_answer = t + 1 + rmap_waits(r->access_addr, r->access_write);
        r->last_starter = MASTER_RMAP;
        trace("RMAP access 0x%04x starts, answered on %lld", r->access_addr, r->access_answer);
    } else {
        r->apb_waiting = 0;
        r->apb_busy = 1;
        r->apb_start = t;
        r->last_starter = MASTER_APB;
        if (t > r->apb_setup)
            r->apb_waited++;
    }
}

static void rmap_tick(long long t)
{
    struct rmap_target *r = &m.rm;

    /* the block is busy on the answer tick, so the other master can start on the tick after at the earliest */
    rmap_arbitrate(t);
    if (r->access == ACCESS_STARTED && r->access_answer == t)
        rmap_answer(t);
    if (r->end_due == t) {
        r->end_due = -1;
        rmap_end(t, r->slack);
    }

    /* a reply is dropped on the first tick it waits with the enable clear or the link out of Run */
    if (r->waiting && t >= r->ready) {
        if (!(m.spw_ctrl & VT_SPW_ENABLE))
            rmap_drop(t, 0);
        else if (r->down_last >= 0 && t >= r->down_last) {
            long long lo = r->ready > r->down_first ? r->ready : r->down_first;
            rmap_drop(t, t - lo);
        }
    }
    rmap_read_step(t);
}

/*
 * The link left Run on a tick from first to last: the queue ends a packet
 * it holds part of with an EEP, and a reply that waits is dropped
 */
static void rmap_link_down(long long first, long long last)
{
    struct rmap_target *r = &m.rm;

    r->down_first = first;
    r->down_last = last;
    if (r->packet_open) {
        if (r->tail - r->head >= RMAP_CHARS)
            model_error("RMAP receive queue of the model overflows");
        else
            r->queue[r->tail++ % RMAP_CHARS] = (struct rmap_char){ RMAP_KIND_EEP, 0, last + 1, first + 1 };
        r->packet_open = 0;
    }
    if (r->last_sent >= first && r->last_sent <= last) {
        trace("RMAP reply sent on %lld inside the link's exit", r->last_sent);
        r->last_sent = -1;
        r->pairs++;
    }
    if (r->waiting && r->ready <= m.tick && last <= m.tick) {
        long long lo = r->ready > first ? r->ready : first;
        rmap_drop(m.tick, m.tick - lo);
        rmap_read_step(m.tick);
    }
}

/* Tick */

static void registers_hold(void);
static uint32_t status_word(void);

/*
 * Gather the flags of tick t from the disagreements of t - 2, add the
 * rises of t - 1 to the count and raise the interrupt for the rises of t,
 * also when the count is saturated.
 */
static void upsets_update(long long t)
{
    uint32_t before = m.upset_flags, rises;
    int flag_key = m.upset_key[(t - UPSET_FLAG_LAG) & (UPSET_HISTORY - 1)];
    int count_key = m.upset_key[(t - UPSET_COUNT_LAG) & (UPSET_HISTORY - 1)];

    if (m.upset_rises) {
        m.upset_count += (uint32_t)m.upset_rises;
        if (m.upset_count > VT_UPSETS_COUNT_MASK)
            m.upset_count = VT_UPSETS_COUNT_MASK;
        spans_key(EVENT_UPSET_COUNT * 4096 + count_key, t);
    }
    m.upset_seen[t & (UPSET_HISTORY - 1)] = 0;
    m.upset_flags = t >= UPSET_FLAG_LAG ? m.upset_seen[(t - UPSET_FLAG_LAG) & (UPSET_HISTORY - 1)] : 0;
    if (m.upset_flags)
        spans_key(EVENT_UPSET_FLAG * 4096 + flag_key, t);
    rises = m.upset_flags & ~before;
    m.upset_rises = __builtin_popcount(rises);
    if (rises) {
        trace("copy disagreement flags 0x%08x rise", rises);
        raise(VT_IRQ_UPSET, t);
    }
}

/*
 * Apply the register updates of clock edge t. Counters, snapshots,
 * EVT_SEQ and most interrupts show the events of tick t - 1 from tick t.
 * Commands, walk results and the switch change the state on their own tick.
 */
static void edge_update(long long t)
{
    long long previous = t - 1;
    int switching;

    for (int i = 0; i < m.spans; i++)
        if (m.span[i].addr == VT_REG_IRQ_STATUS && (m.span[i].mask & m.irq_clear) && span_open(i, t))
            model_error("IRQ_STATUS cleared while its %s is bounded, not fixed", m.span[i].what);
    m.irq_status &= ~m.irq_clear;
    m.irq_clear = 0;
    m.irq_enable = m.irq_enable_next;
    m.irq_status |= m.irq_pending[t & 3];
    m.irq_pending[t & 3] = 0;
    upsets_update(t);

    if (previous >= 0) {
        static const int count_of_class[] = { COUNT_LIVE, COUNT_DEAD_WINDOW, COUNT_DEAD_BUSY,
                                              COUNT_DEAD_FIFO, COUNT_DEAD_CONFIG };
        int index = count_of_class[m.class_prev];
        m.counter[index] = saturate_add32(m.counter[index]);
        if (m.lost_prev >= 0)
            m.counter[m.lost_prev] = saturate_add32(m.counter[m.lost_prev]);
        if (m.filtered_prev)
            m.counter[COUNT_FILTERED] = saturate_add32(m.counter[COUNT_FILTERED]);
        if (m.strobe_prev != STROBE_NONE)
            strobe_capture(previous);
    }
    m.evt_seq = m.seq_next;
    cal_count(t);

    m.releases_prev2 = m.releases_prev;
    m.releases_prev = m.releases;
    spw_changes_due(t);
    m.rec_handshakes_prev2 = m.rec_handshakes_prev;
    m.rec_handshakes_prev = m.rec_handshakes;

    if (previous >= 0) {
        walk_advance(previous);
        scrub_advance(previous);
    }

    /* restart an injection that the switch meets, and land one that is due */
    switching = m.decision >= 0 && m.decision == previous && m.pending != SWITCH_NONE;
    if (switching)
        inject_switch(t, m.pending);
    if (m.inject_due == t) {
        trace("injection lands");
        inject_apply();
    }

    if (m.decision >= 0 && m.decision == previous) {
        if (switching)
            switch_apply(t);
        m.decision = -1;
    }

    /* keep the status bits that the command changes, which CFG_STATUS shows from the tick after */
    if (m.command != COMMAND_NONE) {
        trace("command %s 0x%08x", m.command == COMMAND_KEY ? "key" : "cmd", m.command_value);
        m.command_before = status_word();
        command_execute(t);
        m.command_changed = m.command_before ^ status_word();
        m.command_tick = t;
        m.command = COMMAND_NONE;
    }

    if (m.walk != WALK_NONE && m.walk_result == t)
        walk_finish(t);

    monitor_detect();

    if (m.cfg_dirty)
        config_decode();
}

static int step_one(const svBitVecVal *lines, int pps, int fe_busy, int acc_last_hs, int rec_last_hs)
{
    registers_hold();
    spans_follow(m.tick);
    m.irq_status_before = m.irq_status;
    m.irq_enable_before = m.irq_enable;
    irq_expect(m.tick);

    long long t = ++m.tick;
    uint8_t *raw = m.raw[t & (RAW_DEPTH - 1)];

    edge_update(t);
    tc_edge(t);

    /* capture inputs */
    for (int c = 0; c < m.b.lines; c++)
        raw[c] = (uint8_t)((lines[c >> 5] >> (c & 31)) & 1);
    m.busy[t & 7] = (uint8_t)(fe_busy & 0xF);
    cal_capture_take(t);

    strobe_decide(t, pps & 1);
    tc_strobe(t);
    fly_period_follow();
    switch_decide(t);
    spans_quiet(t, quiet_at(t));
    channel_chain(t);
    cal_chain(t);
    request_form(t);
    request_stages(t);

    int accept = accept_stage(t);

    monitor_step(t);

    if (acc_last_hs)
        stream_finish(t);
    spw_tick(t);
    tc_tick(t);
    rmap_tick(t);
    if (rec_last_hs)
        m.rec_handshakes++;
    return accept;
}

/* Registers */

static uint32_t status_word(void)
{
    uint32_t value = 0;

    if (m.armed)
        value |= VT_STATUS_ARMED;
    if (m.walk == WALK_ARM)
        value |= VT_STATUS_ARMING;
    if (m.pending != SWITCH_NONE)
        value |= VT_STATUS_PENDING;
    if (m.hold)
        value |= VT_STATUS_HOLD;
    if (m.lastgood_valid)
        value |= VT_STATUS_LASTGOOD_VALID;
    if (m.active_flag)
        value |= VT_STATUS_ACTIVE_DERR;
    if (m.walk == WALK_ROLLBACK || m.walk == WALK_FALLBACK)
        value |= VT_STATUS_VERIFYING;
    if (m.locked)
        value |= VT_STATUS_LOCKED;
    value |= ((uint32_t)m.last_error << VT_STATUS_ERROR_SHIFT) & VT_STATUS_ERROR_MASK;
    value |= (m.epoch << VT_STATUS_EPOCH_SHIFT) & VT_STATUS_EPOCH_MASK;
    return value;
}

static int image_window(unsigned addr)
{
    if (addr >= VT_IMG_STAGING && addr < VT_IMG_STAGING + WINDOW_BYTES)
        return STAGING;
    if (addr >= VT_IMG_ACTIVE && addr < VT_IMG_ACTIVE + WINDOW_BYTES)
        return ACTIVE;
    if (addr >= VT_IMG_LASTGOOD && addr < VT_IMG_LASTGOOD + WINDOW_BYTES)
        return LASTGOOD;
    return -1;
}

static unsigned window_base(int image)
{
    return image == STAGING ? VT_IMG_STAGING : image == ACTIVE ? VT_IMG_ACTIVE : VT_IMG_LASTGOOD;
}

/* Link state and moving sum of aligned tick t - 10 on tick t */
static uint32_t cal_status(void)
{
    const struct cal_tick *e = cal_at(m.tick - CAL_STATUS_LAG);

    if (m.tick < CAL_STATUS_LAG)
        return 0;
    return (e->link_up ? VT_CAL_STATUS_LINK_UP : 0) | (uint32_t)e->sum << VT_CAL_STATUS_SUM_SHIFT;
}

/* Local register value as the register holds it now, without side effects */
static int local_value(unsigned addr, uint32_t *data)
{
    *data = 0;
    if (addr >= VT_REG_SNAP_LAST && addr < VT_REG_SNAP_LAST + 4 * REG_SNAP_WORDS) {
        *data = m.snap[0][(addr - VT_REG_SNAP_LAST) >> 2];
        return 0;
    }
    if (addr >= VT_REG_SNAP_PREV && addr < VT_REG_SNAP_PREV + 4 * REG_SNAP_WORDS) {
        *data = m.snap[1][(addr - VT_REG_SNAP_PREV) >> 2];
        return 0;
    }
    if (addr >= VT_REG_MON_THRESHOLD && addr < VT_REG_MON_THRESHOLD + 16) {
        *data = m.mon_threshold[(addr - VT_REG_MON_THRESHOLD) >> 2];
        return 0;
    }

    switch (addr) {
    case VT_REG_ID: *data = VT_ID_VALUE; break;
    case VT_REG_BUILD: *data = m.b.build_register; break;
    case VT_REG_VERSION: *data = VT_VERSION_VALUE; break;
    case VT_REG_CFG_UPSET_FLAGS: *data = m.upset_flags; break;
    case VT_REG_CFG_UPSETS: *data = m.upset_count; break;
    case VT_REG_CFG_CMD: break;
    case VT_REG_CFG_KEY: break;
    case VT_REG_CFG_CRC: *data = m.cfg_crc; break;
    case VT_REG_CFG_BOUND: *data = m.cfg_bound; break;
    case VT_REG_CFG_STATUS:
        *data = status_word();
        if (m.tick == m.command_tick)
            *data = (*data & ~m.command_changed) | (m.command_before & m.command_changed);
        break;
    case VT_REG_CFG_LAST_CRC: *data = m.last_crc; break;
    case VT_REG_SCRUB_CTRL: *data = m.scrub_ctrl; break;
    case VT_REG_SCRUB_STATUS: *data = m.scrub_corrected << VT_SCRUB_FIXED_SHIFT | m.scrub_uncorrectable << VT_SCRUB_FAILED_SHIFT; break;
    case VT_REG_INJ_DATA: *data = m.inj_data; break;
    case VT_REG_INJ_CHECK: *data = m.inj_check; break;
    case VT_REG_INJ_CTRL: *data = m.inj_ctrl; break;
    case VT_REG_TIME_LO: *data = (uint32_t)time_of(m.tick); break;
    case VT_REG_TIME_HI: *data = m.time_hi; break;
    case VT_REG_FLY_PERIOD: *data = m.fly_period; break;
    case VT_REG_TIME_STATUS: *data = (uint32_t)m.time_flywheel; break;
    case VT_REG_SNAP_COUNT: *data = m.snap_count; break;
    case VT_REG_CAL_STATUS: *data = cal_status(); break;
    case VT_REG_CAL_ERRORS: *data = m.cal_bad_count << VT_CAL_ERRORS_BAD_SHIFT | m.cal_loss_count << VT_CAL_ERRORS_LOSS_SHIFT; break;
    case VT_REG_EVT_SEQ: *data = m.evt_seq; break;
    case VT_REG_EVT_LEVEL: *data = ((m.level_msg << VT_EVT_MSG_LEVEL_SHIFT) & VT_EVT_MSG_LEVEL_MASK) |
                                    ((m.level_rec << VT_EVT_REC_LEVEL_SHIFT) & VT_EVT_REC_LEVEL_MASK); break;
    case VT_REG_IRQ_STATUS: *data = m.irq_status; break;
    case VT_REG_IRQ_ENABLE: *data = m.irq_enable; break;
    case VT_REG_MON_CTRL: *data = m.mon_ctrl; break;
    case VT_REG_MON_PROPOSALS: *data = m.mon_proposals; break;
    case VT_REG_SPW_CTRL: *data = m.spw_ctrl; break;
    case VT_REG_SPW_RATE: *data = m.spw_rate; break;
    case VT_REG_SPW_CREDIT_TO: *data = m.spw_credit_timeout; break;
    case VT_REG_SPW_STATUS: *data = spw_state_after_reset(m.tick); break;
    case VT_REG_SPW_ERRORS0:
    case VT_REG_SPW_ERRORS1:
    case VT_REG_SPW_ERRORS2:
    case VT_REG_SPW_RESENT:
    case VT_REG_SPW_PACKETS: {
        int field = (int)(addr - VT_REG_SPW_ERRORS0) / 2;
        *data = m.spw_count[field] | m.spw_count[field + 1] << 16;
        break;
    }
    case VT_REG_SPW_TC_CTRL: *data = m.tc_ctrl; break;
    case VT_REG_SPW_TC_TX: *data = m.tc_tx; break;
    case VT_REG_SPW_TC_RX: *data = m.tc_rx | m.tc_last << VT_SPW_TC_LAST_SHIFT; break;
    case VT_REG_SPW_TC_TIME_LO: *data = (uint32_t)m.tc_time; break;
    case VT_REG_SPW_TC_TIME_HI: *data = m.tc_latched_hi; break;
    case VT_REG_SPW_TC_CODE: *data = m.tc_latched_code; break;
    case VT_REG_SPW_TC_COUNT0:
    case VT_REG_SPW_TC_COUNT1:
    case VT_REG_SPW_TC_COUNT2: *data = tc_count_word(addr, m.tick); break;
    case VT_REG_RMAP_CTRL: *data = m.rm.ctrl; break;
    case VT_REG_RMAP_STATUS: *data = m.rm.status_word; break;
    case VT_REG_RMAP_COUNT0:
    case VT_REG_RMAP_COUNT1:
    case VT_REG_RMAP_COUNT2: {
        int field = (int)(addr - VT_REG_RMAP_COUNT0) / 2;
        *data = m.rm.count[field] | m.rm.count[field + 1] << 16;
        break;
    }
    default: return 1;
    }
    return 0;
}

/* Keep every local register as it holds on the tick before, the setup tick of a read */
static void registers_hold(void)
{
    for (unsigned i = 0; i < LOCAL_WORDS; i++)
        local_value(4 * i, &m.held[i]);
    m.held_tick = m.tick;
    m.held_locked = m.locked || m.disarm_tick == m.tick;
    m.held_injecting = m.inject_due >= 0;
    m.tc_held_time = m.tc_time;
    m.tc_held_code = m.tc_code;
}

/* Monitor window word, seen from a read whose setup tick is MON_READ_SETUP before the access */
static uint32_t monitor_value(int previous_set, unsigned word)
{
    long long setup = m.tick - MON_READ_SETUP;
    int newer = 0;

    if (word >= (unsigned)m.b.lines + 2 * ENGINES + CAL_PRIMS)
        return 0;
    for (int k = 0; k < MON_BANKS; k++)
        if (m.mon_strobe[k] >= 0 && m.mon_strobe[k] >= setup)
            newer++;
    if (newer + previous_set >= MON_BANKS)
        return 0;
    return m.mon_bank[newer + previous_set][word];
}

/*
 * Read with paddr[1:0] ignored. The write-only command registers read as
 * zero without an error. Every image window read is a bus access that
 * delays a walk.
 */
static int apb_read(int address, unsigned *data)
{
    unsigned addr = (unsigned)address & 0xFFFC;
    int image = image_window(addr);
    uint32_t now;

    *data = 0;
    if (image >= 0) {
        int word = (int)((addr - window_base(image)) >> 2);
        if (injection_open())
            model_error("image read during an injection, whose end is then not bounded");
        m.image_access = m.tick;
        *data = m.kind[word] == HOLE ? 0 : m.data[image][word];
        return 0;
    }
    if (addr >= VT_MON_LAST && addr < VT_MON_LAST + MON_WINDOW_BYTES) {
        *data = monitor_value(0, (addr - VT_MON_LAST) >> 2);
        return 0;
    }
    if (addr >= VT_MON_PREV && addr < VT_MON_PREV + MON_WINDOW_BYTES) {
        *data = monitor_value(1, (addr - VT_MON_PREV) >> 2);
        return 0;
    }

    if (addr >= 4 * LOCAL_WORDS || local_value(addr, &now))
        return 1;
    *data = m.held[addr >> 2];

    /* each master reads and loads its own latches */
    if (m.rm.master == MASTER_RMAP) {
        if (addr == VT_REG_TIME_HI)
            *data = m.rm.time_hi;
        if (addr == VT_REG_SPW_TC_TIME_HI)
            *data = m.rm.tc_hi;
        if (addr == VT_REG_SPW_TC_CODE)
            *data = m.rm.tc_code;
        if (addr == VT_REG_TIME_LO)
            m.rm.time_hi = (uint32_t)(time_of(m.held_tick) >> 32);
        if (addr == VT_REG_SPW_TC_TIME_LO) {
            m.rm.tc_hi = (uint32_t)(m.tc_held_time >> 32);
            m.rm.tc_code = m.tc_held_code;
        }
        return 0;
    }
    if (addr == VT_REG_TIME_LO)
        m.time_hi = (uint32_t)(time_of(m.held_tick) >> 32);
    if (addr == VT_REG_SPW_TC_TIME_LO) {
        m.tc_latched_hi = (uint32_t)(m.tc_held_time >> 32);
        m.tc_latched_code = m.tc_held_code;
    }
    return 0;
}

/*
 * A write refused for the lock takes the bus like any staging write, so it
 * delays a walk by one tick. A write to a hole never reaches the bus.
 */
static int staging_write(int word, uint32_t value)
{
    if (m.kind[word] == HOLE)
        return 1;
    if (injection_open())
        model_error("staging write during an injection, whose end is then not bounded");
    m.image_access = m.tick;
    if (m.locked)
        return 1;
    m.data[STAGING][word] = value & m.field_mask[word];
    m.check[STAGING][word] = m.kind[word] == ECC ? (uint8_t)vt_model_secded_check(value) : 0;
    return 0;
}

static int apb_write(int address, unsigned data, int strb)
{
    unsigned addr = (unsigned)address & 0xFFFC;
    int image = image_window(addr);

    if ((strb & 0xF) != 0xF)
        return 1;

    if (image >= 0) {
        if (image != STAGING)
            return 1;
        return staging_write((int)((addr - VT_IMG_STAGING) >> 2), data);
    }

    switch (addr) {
    case VT_REG_CFG_CMD:
    case VT_REG_CFG_KEY:
        m.command = addr == VT_REG_CFG_CMD ? COMMAND_CMD : COMMAND_KEY;
        m.command_value = data;
        break;
    case VT_REG_CFG_CRC: m.cfg_crc = data; break;
    case VT_REG_CFG_BOUND: m.cfg_bound = data & VT_CFG_BOUND_MASK; break;
    case VT_REG_SCRUB_CTRL: m.scrub_ctrl = data & VT_SCRUB_ENABLE; break;
    case VT_REG_INJ_DATA: m.inj_data = data; break;
    case VT_REG_INJ_CHECK: m.inj_check = data & VT_INJ_CHECK_MASK; break;
    case VT_REG_INJ_CTRL:
        /*
         * Judge a start by the state on its setup tick, one tick before the
         * call. Staging is still locked on the command tick of a disarm.
         */
        if (data & VT_INJ_START) {
            unsigned target = (data & VT_INJ_IMAGE_MASK) >> VT_INJ_IMAGE_SHIFT;
            int word = (int)((data & VT_INJ_ADDR_MASK) >> VT_INJ_ADDR_SHIFT);
            if (m.held_injecting || target > LASTGOOD || (target == STAGING && m.held_locked))
                return 1;
            if ((data & VT_INJ_COPIES_MASK) && m.kind[word] == ECC)
                return 1;
        }
        m.inj_ctrl = (data & (VT_INJ_ADDR_MASK | VT_INJ_IMAGE_MASK | VT_INJ_COPIES_MASK)) | (m.inj_ctrl & VT_INJ_START);
        if (data & VT_INJ_START) {
            m.inject_serial++;
            m.inj_ctrl |= VT_INJ_START;
            m.inject_due = m.tick + INJECT_TICKS;
            m.inject_access = m.tick;
            inject_spans(m.tick);
        }
        break;
    case VT_REG_FLY_PERIOD: m.fly_period = data; break;
    case VT_REG_IRQ_STATUS: m.irq_clear |= data & IRQ_BITS; break;
    case VT_REG_IRQ_ENABLE: m.irq_enable_next = data & IRQ_BITS; break;
    case VT_REG_MON_CTRL:
        /* switching the detector on runs it once on the last completed interval */
        if ((data & 1) && !(m.mon_ctrl & 1)) {
            m.detect_pending = 1;
            m.detect_from = m.tick + 1;
        }
        if (!(data & 1)) {
            m.detect_pending = 0;
            if (detect_open(m.tick + 1))
                m.run.stopped = 1;
        }
        m.mon_ctrl = data & 1;
        break;
    case VT_REG_MON_THRESHOLD:
    case VT_REG_MON_THRESHOLD + 4:
    case VT_REG_MON_THRESHOLD + 8:
    case VT_REG_MON_THRESHOLD + 12: m.mon_threshold[(addr - VT_REG_MON_THRESHOLD) >> 2] = data; break;
    case VT_REG_SPW_CTRL: {
        uint32_t pid = (data & VT_SPW_PID_MASK) >> VT_SPW_PID_SHIFT;
        uint32_t value = data & (VT_SPW_ENABLE | VT_SPW_ADDR_ENABLE | VT_SPW_ADDR_MASK | VT_SPW_ROUTE_MASK |
                                 VT_SPW_PID_ENABLE | VT_SPW_PID_MASK);

        if ((data & VT_SPW_PID_ENABLE) && (pid < 0xF0 || pid > 0xFE))
            return 1;

        /* an RMAP write that clears the enable keeps it until its command ends, and any later write cancels that */
        m.rm.clear_pending = 0;
        if (m.rm.master == MASTER_RMAP && !(value & VT_SPW_ENABLE) && (m.spw_ctrl & VT_SPW_ENABLE)) {
            value |= VT_SPW_ENABLE;
            m.rm.clear_pending = 1;
        }
        m.spw_ctrl = value;
        ctrl_note(m.tick + 1);
        if (data & VT_SPW_ENABLE)
            m.spw_state_unknown = 1;
        break;
    }
    case VT_REG_RMAP_CTRL: m.rm.ctrl = data & RMAP_CTRL_MASK; break;
    case VT_REG_SPW_RATE: m.spw_rate = data & VT_SPW_RATE_MASK; break;
    case VT_REG_SPW_CREDIT_TO: m.spw_credit_timeout = data & VT_SPW_CREDIT_TO_MASK; break;
    case VT_REG_SPW_TC_CTRL: m.tc_ctrl = data & VT_SPW_TC_MASTER; break;
    case VT_REG_SPW_TC_TX:
        /* a write whose access tick is a strobe tick wins over the strobe's step */
        m.tc_tx = data & VT_SPW_TC_TIME_MASK;
        m.tc_step_due = -1;
        break;
    default: return 1;
    }
    return 0;
}

/* An APB access answered now frees the register block from the next tick */
static void apb_answered(void)
{
    struct rmap_target *r = &m.rm;

    if (!r->apb_told) {
        if (r->access == ACCESS_STARTED)
            model_error("APB access answered on tick %lld, with no setup told, during an RMAP access", m.tick);
        r->last_starter = MASTER_APB;
        return;
    }
    if (!r->apb_busy)
        model_error("APB access answered on tick %lld before the register block started it", m.tick);
    r->apb_told = 0;
    r->apb_busy = 0;
    r->apb_waiting = 0;
}

static int apb_read_one(int address, unsigned *data)
{
    unsigned addr = (unsigned)address & 0xFFFC;
    int error;

    apb_answered();
    error = apb_read(address, data);

    if (addr >= VT_MON_LAST && addr < VT_MON_PREV + MON_WINDOW_BYTES)
        detect_disturbed(m.tick, "a monitor window read");

    m.last_read = *data;
    trace("read 0x%04x -> 0x%08x%s", (unsigned)address & 0xFFFF, *data, error ? " error" : "");
    return error;
}

/* A full-strobe write to a defined staging word refused only for the lock */
int vt_model_lock_refusal(int address, int strb)
{
    unsigned addr = (unsigned)address & 0xFFFC;

    if ((strb & 0xF) != 0xF || image_window(addr) != STAGING)
        return 0;
    return m.kind[(addr - VT_IMG_STAGING) >> 2] != HOLE && m.locked;
}

static int apb_write_one(int address, unsigned data, int strb)
{
    int error;

    apb_answered();
    error = apb_write(address, data, strb);

    trace("write 0x%04x <- 0x%08x strobe %x%s", (unsigned)address & 0xFFFF, data, (unsigned)strb, error ? " error" : "");
    return error;
}

/* Streams and introspection */

static void put64(svBitVecVal *out, int index, uint64_t value)
{
    out[2 * index] = (svBitVecVal)(uint32_t)value;
    out[2 * index + 1] = (svBitVecVal)(uint32_t)(value >> 32);
}

static int pop_msg_one(svBitVecVal *beat0, svBitVecVal *beat1, svBitVecVal *beat2)
{
    struct message *msg;

    if (m.msg_head == m.msg_tail)
        return 0;
    msg = &m.msg[m.msg_head % QUEUE_DEPTH];
    if (msg->due > m.tick)
        return 0;
    put64(beat0, 0, msg->beat[0]);
    put64(beat1, 0, msg->beat[1]);
    put64(beat2, 0, msg->beat[2]);
    m.msg_head++;
    return 1;
}

static int pop_rec_one(svBitVecVal *record)
{
    struct record *rec;

    if (m.rec_head == m.rec_tail)
        return 0;
    rec = &m.rec[m.rec_head % QUEUE_DEPTH];
    if (rec->due > m.tick)
        return 0;
    for (int b = 0; b < 8; b++)
        put64(record, b, rec->beat[b]);
    m.rec_head++;
    return 1;
}

static int pop_link_one(svBitVecVal *beat0, svBitVecVal *beat1, svBitVecVal *beat2)
{
    const struct message *msg;

    if (m.link_head == m.link_tail)
        return 0;
    msg = &m.link[m.link_head % QUEUE_DEPTH];
    put64(beat0, 0, msg->beat[0]);
    put64(beat1, 0, msg->beat[1]);
    put64(beat2, 0, msg->beat[2]);
    return m.link_route[m.link_head++ % QUEUE_DEPTH];
}

unsigned vt_model_tower_read(void) { return m.tower_read; }

/* Checks of values whose tick is bounded */

int vt_model_irq(void) { return m.irq_must | m.irq_may << 1; }


/*
 * Check the data of the last read against every value the specification
 * allows on its tick. Local registers are read on the setup tick, windows
 * on the access tick.
 */
static int read_check(int address, unsigned seen);

/* Count the reads that had more than one allowed value */
static int read_check_counted(int address, unsigned seen)
{
    int ok = read_check(address, seen);

    if (m.allowed_range || strchr(m.allowed, ' '))
        m.bounded_reads++;
    m.allowed_range = 0;
    return ok;
}

int vt_model_bounded_reads(void) { return m.bounded_reads; }

static int read_check(int address, unsigned seen)
{
    unsigned addr = (unsigned)address & 0xFFFC;
    int image = image_window(addr);
    long long t = image >= 0 ? m.tick : m.held_tick;
    uint32_t ignore = 0;
    int ok = 1;

    snprintf(m.allowed, sizeof m.allowed, "%08x", m.last_read);
    if (image == STAGING && (detect_open(t) || detect_open(t - IMAGE_READ_TICKS))) {
        int word = (int)((addr - VT_IMG_STAGING) >> 2) - VT_IMG_MASK_BASE;
        if (word >= 0 && word < m.b.mask_words)
            return detect_check_word(word, seen);
    }
    if (addr == VT_REG_MON_PROPOSALS && detect_open(t))
        return detect_check_proposals(seen);
    if (addr >= VT_REG_SPW_TC_COUNT0 && addr <= VT_REG_SPW_TC_COUNT2)
        return tc_count_check(addr, t, seen);
    if (addr == VT_REG_RMAP_COUNT2 && m.rm.pairs)
        return rmap_pairs_check(t, seen);
    if (addr == VT_REG_SPW_STATUS && m.spw_state_unknown)
        ignore = 0xFFFFFFFFu;
    if (addr == VT_REG_SCRUB_STATUS && m.slot[0].used) {
        long long low, high, failed = (m.last_read & VT_SCRUB_FAILED_MASK) >> VT_SCRUB_FAILED_SHIFT;
        long long got = (seen & VT_SCRUB_FAILED_MASK) >> VT_SCRUB_FAILED_SHIFT;
        slots_range(&low, &high);
        ignore = VT_SCRUB_FAILED_MASK;
        ok = got >= failed + low && got <= failed + high;
        m.allowed_range = low < high;
        if (!spans_check(addr, t, m.last_read, seen, ignore))
            ok = 0;
        snprintf(m.allowed + strlen(m.allowed), sizeof m.allowed - strlen(m.allowed),
                 ",[31:16]=%lld..%lld", failed + low, failed + high);
        return ok;
    }
    return spans_check(addr, t, m.last_read, seen, ignore);
}

const char *vt_model_allowed(void) { return m.allowed; }

/* Oldest check message of the model, or an empty string */
static const char *error_one(void)
{
    static char text[sizeof m.error[0]];

    if (m.error_count == 0)
        return "";
    snprintf(text, sizeof text, "%s", m.error[m.error_head]);
    m.error_head = (m.error_head + 1) % ERROR_QUEUE;
    m.error_count--;
    return text;
}

unsigned long long vt_model_tick(void) { return (unsigned long long)m.tick; }
int vt_model_epoch(void) { return (int)m.epoch; }
int vt_model_window_open(void) { return window_open_at(m.tick); }

int vt_model_distance_class(int tower_a, int tower_b)
{
    if (tower_a < 0 || tower_b < 0 || tower_a >= m.b.towers || tower_b >= m.b.towers || tower_a == tower_b)
        return -1;
    return m.b.distance[tower_a][tower_b];
}

int vt_model_filter_class(unsigned towers, uint64_t first_pairs, const uint32_t *limits)
{
    uint8_t first[MAX_TOWERS], minimum[MAX_DISTANCE_CLASSES], maximum[MAX_DISTANCE_CLASSES];

    for (int t = 0; t < m.b.towers; t++)
        first[t] = (uint8_t)((first_pairs >> (4 * t)) & 0xF);
    for (int k = 0; k < m.b.distance_classes; k++) {
        minimum[k] = (uint8_t)((limits[k] & VT_L2_MIN_DIFF_MASK) >> VT_L2_MIN_DIFF_SHIFT);
        maximum[k] = (uint8_t)((limits[k] & VT_L2_MAX_DIFF_MASK) >> VT_L2_MAX_DIFF_SHIFT);
    }
    return set_class(towers & ((1u << m.b.towers) - 1), first, minimum, maximum);
}

unsigned vt_model_counter(int set, int index)
{
    if (set < 0 || set > 1 || index < 0 || index >= (int)REG_SNAP_WORDS)
        return 0;
    return m.snap[set][index];
}

/* Build and reset */

static void reset_one(void)
{
    int small = m.small;
    struct build b = m.b;

    memset(&m, 0, sizeof m);
    trace_on = getenv("VT_MODEL_TRACE") != NULL;
    m.small = small;
    m.b = b;
    hsiao_init();
    layout_init();
    for (int image = 0; image < 3; image++)
        image_load_default(image);

    for (int c = 0; c < m.b.lines; c++) {
        int k = c < m.b.tracker_lines ? 0 : c < m.b.tracker_lines + m.b.tiles ? 1
                : c < m.b.tracker_lines + 2 * m.b.tiles ? 2 : 3;
        m.channel_class[c] = (uint8_t)k;
        m.age[c] = 511;
        m.force_until[c] = -1;
    }

    m.tick = -1;
    m.last_formed = -1000;
    m.window_valid = 0;
    m.class_prev = CLASS_LIVE;
    m.lost_prev = -1;
    m.last_strobe = 0;
    m.pending_since = -1;
    m.decision = -1;
    m.block_from = -1;
    m.block_to = -2;
    m.lastgood_valid = 1;
    m.walk_result = -1;
    m.image_access = -1;
    m.inject_due = -1;
    m.disarm_tick = -1;
    for (int k = 0; k < MON_BANKS; k++)
        m.mon_strobe[k] = -1;
    m.cfg_bound = VT_CFG_BOUND_RESET;
    m.scrub_ctrl = VT_SCRUB_CTRL_RESET;
    m.fly_period = VT_FLY_PERIOD_RESET;
    m.fly_period_before = VT_FLY_PERIOD_RESET;
    m.inject_access = -1;
    m.cal_arrival = -1;
    m.cal_drop_until = -1;
    m.cal_drop_from = NEVER;
    for (int p = 0; p < CAL_PRIMS; p++)
        m.cal_age[p] = CAL_AGE_MAX;
    m.spw_rate = VT_SPW_RATE_RESET;
    m.spw_credit_timeout = VT_SPW_CREDIT_TO_RESET;
    m.tc_step_due = -1;
    m.tc_run_first = m.tc_run_last = m.tc_exit_first = m.tc_exit_last = NEVER;
    m.rm.ctrl = VT_RMAP_CTRL_RESET;
    m.rm.last_starter = MASTER_RMAP;
    m.rm.phase = PH_FIRST;
    m.rm.command = -1;
    m.rm.down_first = m.rm.down_last = -1;
    m.rm.drop_first = m.rm.drop_last = -1;
    m.rm.end_tick = m.rm.end_due = m.rm.last_sent = -1;
    m.rm.apb_start = m.rm.apb_setup = -1;
    config_decode();

    /* fill the history, so every earlier tick reads the reset image */
    for (int k = 0; k < CONFIG_HISTORY; k++) {
        m.cfg_history[k] = m.cfg;
        memcpy(m.cfg_words[k], m.data[ACTIVE], sizeof m.cfg_words[0]);
        m.cfg_from[k] = m.tick;
    }
}

void vt_model_init(int small_build)
{
    struct build *b;

    branches = 1;
    branch[0] = (struct branch){ model_store, 0, 0 };
    model_now = model_store;
    b = &m.b;

    m.small = small_build != 0;
    b->towers = m.small ? 4 : 16;
    b->pairs = m.small ? 8 : 12;
    b->tiles = m.small ? 32 : 96;
    b->tracker_lines = b->towers * b->pairs * 2;
    b->lines = b->tracker_lines + 2 * b->tiles + EXT_LINES;
    b->mask_words = ceil_div(b->lines, 32);
    b->delay_words = ceil_div(b->lines, 8);
    b->map_words_per_tower = ceil_div(b->tiles, 32);

    /* grade every tower pair on the grid and find each tower's neighbours */
    b->grid_columns = m.small ? 2 : 4;
    b->distance_classes = 0;
    memset(b->neighbours, 0, sizeof b->neighbours);
    for (int i = 0; i < b->towers; i++)
        for (int j = 0; j < b->towers; j++) {
            int dc = abs(i % b->grid_columns - j % b->grid_columns);
            int dr = abs(i / b->grid_columns - j / b->grid_columns);
            int far = dc > dr ? dc : dr, near = dc > dr ? dr : dc;

            if (i == j)
                continue;
            if (far == 1)
                b->neighbours[i] |= (uint16_t)(1u << j);
            b->distance[i][j] = (uint8_t)(far * (far + 1) / 2 - 1 + near);
            if (b->distance[i][j] >= b->distance_classes)
                b->distance_classes = b->distance[i][j] + 1;
        }
    b->build_register = (uint32_t)b->towers << VT_BUILD_TOWERS_SHIFT | (uint32_t)b->pairs << VT_BUILD_PAIRS_SHIFT |
                        (uint32_t)b->tiles << VT_BUILD_TILES_SHIFT | (uint32_t)EXT_LINES << VT_BUILD_EXT_SHIFT;
    vt_model_reset();
}

/* Branches */

/* Samples whose outcome a reset came on before any check told it */
static long long cal_unresolved;

static void branch_select(int i)
{
    model_now = branch[i].state;
}

/* Copy branch i into a free state as a new branch, and return its index */
static int branch_fork(int i)
{
    for (int s = 0; s < BRANCHES; s++) {
        int used = 0;

        for (int k = 0; k < branches; k++)
            used |= branch[k].state == &model_store[s];
        if (used)
            continue;
        memcpy(&model_store[s], branch[i].state, sizeof model_store[s]);
        branch[branches] = branch[i];
        branch[branches].state = &model_store[s];
        return branches++;
    }
    return -1;
}

/* Keep the branches whose flag is set, in order, and go back to the first */
static void branch_keep(const int *keep)
{
    int kept = 0;

    for (int i = 0; i < branches; i++)
        if (keep[i])
            branch[kept++] = branch[i];
    branches = kept;
    branch_select(0);
}

/* An output that differs between branches cannot be judged, so the first branch reports it */
static void branch_differ(int differ, const char *what)
{
    branch_select(0);
    if (differ)
        model_error("%s depends on a calorimeter sample whose capture is still open", what);
}

/*
 * Calorimeter sample captured on the next tick. With late set it may also
 * be captured on the tick after, and with lossy set it may be lost.
 */
void vt_model_cal_capture_open(int sum, int parity, int late, int lossy)
{
    int count = branches;

    for (int i = 0; i < count; i++) {
        int later = late ? branch_fork(i) : i, lost = lossy ? branch_fork(i) : i;

        if (later < 0 || lost < 0) {
            branch_select(0);
            model_error("more than %d outcomes of calorimeter captures open at once", BRANCHES);
            return;
        }
        branch_select(i);
        cal_capture_one(sum, parity);
        if (later != i) {
            branch_select(later);
            cal_capture_late(sum, parity);
            branch[later].late++;
        }
        if (lost != i)
            branch[lost].lost++;
    }
    branch_select(0);
}

void vt_model_cal_capture(int sum, int parity)
{
    vt_model_cal_capture_open(sum, parity, 0, 0);
}

int vt_model_cal_branches(void) { return branches; }
long long vt_model_cal_late(void) { return branch[0].late; }
long long vt_model_cal_lost(void) { return branch[0].lost; }
long long vt_model_cal_unresolved(void) { return cal_unresolved; }

int vt_model_step(const svBitVecVal *lines, int pps, int fe_busy, int acc_last_hs, int rec_last_hs)
{
    int accept = 0, differ = 0;
    unsigned towers = 0;

    for (int i = 0; i < branches; i++) {
        int a;

        branch_select(i);
        a = step_one(lines, pps, fe_busy, acc_last_hs, rec_last_hs);
        if (i == 0) {
            accept = a;
            towers = m.tower_read;
        }
        differ |= a != accept || m.tower_read != towers;
    }
    branch_differ(differ, "trig_accept_o or tower_read_o");
    return accept;
}

int vt_model_apb_read(int address, unsigned *data)
{
    int error = 0, differ = 0;
    unsigned first = 0;

    for (int i = 0; i < branches; i++) {
        int e;

        branch_select(i);
        e = apb_read_one(address, data);
        if (i == 0) {
            error = e;
            first = *data;
        }
        differ |= e != error;
    }
    *data = first;
    branch_differ(differ, "the response of a read");
    return error;
}

int vt_model_apb_write(int address, unsigned data, int strb)
{
    int error = 0, differ = 0;

    for (int i = 0; i < branches; i++) {
        int e;

        branch_select(i);
        e = apb_write_one(address, data, strb);
        if (i == 0)
            error = e;
        differ |= e != error;
    }
    branch_differ(differ, "the response of a write");
    return error;
}

/* Pop from every branch, which must give the same words */
static int pop_all(int (*pop)(svBitVecVal *, svBitVecVal *, svBitVecVal *), svBitVecVal *a, svBitVecVal *b,
                   svBitVecVal *c, int words, const char *what)
{
    svBitVecVal first[3][16], next[3][16];
    int found = 0, differ = 0;

    for (int i = 0; i < branches; i++) {
        int f;

        branch_select(i);
        memset(next, 0, sizeof next);
        f = pop(next[0], next[1], next[2]);
        if (i == 0) {
            found = f;
            memcpy(first, next, sizeof first);
        }
        differ |= f != found || memcmp(first, next, sizeof first) != 0;
    }
    if (found) {
        memcpy(a, first[0], sizeof a[0] * (size_t)words);
        if (b)
            memcpy(b, first[1], sizeof b[0] * (size_t)words);
        if (c)
            memcpy(c, first[2], sizeof c[0] * (size_t)words);
    }
    branch_differ(differ, what);
    return found;
}

static int pop_rec_words(svBitVecVal *record, svBitVecVal *unused_b, svBitVecVal *unused_c)
{
    (void)unused_b;
    (void)unused_c;
    return pop_rec_one(record);
}

int vt_model_pop_msg(svBitVecVal *beat0, svBitVecVal *beat1, svBitVecVal *beat2)
{
    return pop_all(pop_msg_one, beat0, beat1, beat2, 2, "an accept message");
}

int vt_model_pop_rec(svBitVecVal *record)
{
    return pop_all(pop_rec_words, record, NULL, NULL, 16, "a record");
}

int vt_model_pop_link(svBitVecVal *beat0, svBitVecVal *beat1, svBitVecVal *beat2)
{
    return pop_all(pop_link_one, beat0, beat1, beat2, 2, "a message on the link");
}

void vt_model_spw_event(int kind, long long first, long long last)
{
    for (int i = 0; i < branches; i++) {
        branch_select(i);
        spw_event_one(kind, first, last);
    }
    branch_select(0);
}

void vt_model_spw_packet(unsigned seq, long long eop)
{
    for (int i = 0; i < branches; i++) {
        branch_select(i);
        spw_packet_one(seq, eop);
    }
    branch_select(0);
}

void vt_model_spw_down(long long first, long long last)
{
    for (int i = 0; i < branches; i++) {
        branch_select(i);
        spw_down_one(first, last);
    }
    branch_select(0);
}

/* Keep the branches that allow what was seen. When none does, keep them all and fail. */
int vt_model_irq_check(int level)
{
    int keep[BRANCHES], kept = 0;

    for (int i = 0; i < branches; i++) {
        branch_select(i);
        keep[i] = irq_check(level != 0);
        kept += keep[i];
    }
    if (kept)
        branch_keep(keep);
    branch_select(0);
    return kept != 0;
}

int vt_model_read_check(int address, unsigned seen)
{
    int keep[BRANCHES], kept = 0;

    for (int i = 0; i < branches; i++) {
        branch_select(i);
        keep[i] = read_check_counted(address, seen);
        kept += keep[i];
    }
    if (kept)
        branch_keep(keep);
    branch_select(0);
    return kept != 0;
}

/* Oldest check message of any branch, one taken from each */
const char *vt_model_error(void)
{
    const char *text = "";

    for (int i = branches - 1; i >= 0; i--) {
        const char *own;

        branch_select(i);
        own = error_one();
        if (*own)
            text = own;
    }
    return text;
}

/* A reset gives every branch the same state, so only the first is kept */
void vt_model_reset(void)
{
    if (branches > 1)
        cal_unresolved++;
    branches = 1;
    branch_select(0);
    reset_one();
}

/* RMAP target */

/*
 * A read of RMAP_COUNT2 while some replies counted as sent may have been
 * dropped instead: the read shows how many were, which settles them all
 */
static int rmap_pairs_check(long long t, uint32_t seen)
{
    struct rmap_target *r = &m.rm;
    long long sent = seen & 0xFFFF, dropped = seen >> 16, moved = (long long)r->count[RM_SENT] - sent;
    int open = 0;

    for (int i = 0; i < m.changes; i++)
        open |= m.change[i].field == RMAP_FIELD + RM_SENT || m.change[i].field == RMAP_FIELD + RM_DROPPED;
    snprintf(m.allowed, sizeof m.allowed, "sent %u less 0..%d, dropped %u more by as many", r->count[RM_SENT],
             r->pairs, r->count[RM_DROPPED]);
    m.allowed_range = 1;
    if (open) {
        /* a count still showing: judge the sum only */
        long long total = (long long)r->count[RM_SENT] + r->count[RM_DROPPED];
        (void)t;
        return sent + dropped >= total - SPW_SHOW_LAG && sent + dropped <= total;
    }
    if (moved < 0 || moved > r->pairs || dropped != (long long)r->count[RM_DROPPED] + moved)
        return 0;
    r->count[RM_SENT] -= (uint32_t)moved;
    r->count[RM_DROPPED] += (uint32_t)moved;
    r->pairs = 0;
    return 1;
}

static void apb_setup_one(long long setup, int write, int addr)
{
    struct rmap_target *r = &m.rm;

    (void)write;
    (void)addr;
    if (setup >= 0 && setup <= m.tick)
        model_error("APB setup on tick %lld told after that tick's step", setup);
    if (r->apb_told)
        model_error("APB setup on tick %lld while the access before it is not answered", setup);
    r->apb_told = 1;
    r->apb_waiting = 1;
    r->apb_busy = 0;
    r->apb_setup = setup < 0 ? 0 : setup;
    r->apb_start = -1;
}

void vt_model_apb_setup(long long setup, int write, int addr)
{
    for (int i = 0; i < branches; i++) {
        branch_select(i);
        apb_setup_one(setup, write, addr);
    }
    branch_select(0);
}

long long vt_model_apb_start(void) { return m.rm.apb_start; }

int vt_model_spw_head(long long start, int *head)
{
    const struct rmap_target *r = &m.rm;
    uint32_t ctrl = 0;
    int count = 0;

    for (unsigned i = 0; i < r->ctrl_count; i++)
        if (r->ctrl_from[i] <= start)
            ctrl = r->ctrl_value[i];
    if (r->ctrl_count == CTRL_HISTORY && start < r->ctrl_from[0])
        model_error("SPW_CTRL of tick %lld is no longer kept", start);
    *head = 0;
    if (ctrl & VT_SPW_ADDR_ENABLE)
        *head |= (int)((ctrl & VT_SPW_ADDR_MASK) >> VT_SPW_ADDR_SHIFT) << (8 * count++);
    if (ctrl & VT_SPW_PID_ENABLE)
        *head |= (int)((ctrl & VT_SPW_PID_MASK) >> VT_SPW_PID_SHIFT) << (8 * count++);
    return count;
}

static void rmap_char_one(int kind, int data, long long k)
{
    struct rmap_target *r = &m.rm;
    long long readable = k + 3;

    if (kind < RMAP_KIND_DATA || kind > RMAP_KIND_EEP || data < 0 || data > 0xFF) {
        model_error("RMAP character of kind %d, data %d cannot be taken", kind, data);
        return;
    }
    if (readable <= m.tick)
        model_error("character of the node with k = %lld told after tick %lld, the first it can be read on", k,
                    readable);
    if (r->tail != r->head && r->queue[(r->tail - 1) % RMAP_CHARS].readable > readable)
        model_error("character of the node with k = %lld told out of order", k);
    if (r->tail - r->head >= RMAP_CHARS) {
        model_error("RMAP receive queue of the model overflows");
        return;
    }
    if (r->down_last >= 0 && k > r->down_last)
        r->down_first = r->down_last = -1;
    r->queue[r->tail++ % RMAP_CHARS] = (struct rmap_char){ (uint8_t)kind, (uint8_t)data, readable, readable };
    r->packet_open = kind == RMAP_KIND_DATA;
}

void vt_model_rmap_char(int kind, int data, long long k)
{
    for (int i = 0; i < branches; i++) {
        branch_select(i);
        rmap_char_one(kind, data, k);
    }
    branch_select(0);
}

static int rmap_reply_one(long long *ready, long long *earliest)
{
    struct rmap_target *r = &m.rm;
    const struct rmap_reply *p;

    *ready = *earliest = -1;
    if (r->reply_head == r->reply_tail || r->replies[r->reply_head % RMAP_REPLIES].ready > m.tick)
        return -1;
    r->reply_built = r->reply_head++ % RMAP_REPLIES;
    p = &r->replies[r->reply_built];
    *ready = p->ready;
    *earliest = p->earliest;
    return p->length;
}

int vt_model_rmap_reply(long long *ready, long long *earliest)
{
    int length = -1, differ = 0;
    long long first_ready = -1, first_earliest = -1;

    for (int i = 0; i < branches; i++) {
        int n;

        branch_select(i);
        n = rmap_reply_one(ready, earliest);
        if (i == 0) {
            length = n;
            first_ready = *ready;
            first_earliest = *earliest;
        }
        differ |= n != length || *ready != first_ready;
    }
    *ready = first_ready;
    *earliest = first_earliest;
    branch_differ(differ, "an RMAP reply");
    return length;
}

int vt_model_rmap_reply_byte(int index)
{
    const struct rmap_reply *p = &m.rm.replies[m.rm.reply_built];

    return index >= 0 && index < p->length ? p->bytes[index] : -1;
}

static void rmap_sent_one(long long pins)
{
    struct rmap_target *r = &m.rm;

    if (!r->waiting || pins < r->ready) {
        model_error("reply counted as sent on tick %lld, when none waits", pins);
        return;
    }
    if (pins > m.tick || pins < m.tick - 1)
        model_error("reply counted as sent on tick %lld told on tick %lld", pins, m.tick);
    if (pins < r->replies[(r->reply_tail - 1) % RMAP_REPLIES].earliest)
        model_error("reply counted as sent on tick %lld, before its first bit could leave", pins);
    trace("RMAP reply sent on %lld", pins);
    rmap_count(RM_SENT, "RMAP sent count", pins, pins);
    if (r->drop_last >= 0 || (r->down_last >= 0 && pins >= r->down_first))
        r->pairs++;
    else
        r->last_sent = pins;
    rmap_end(pins, 0);
    if (pins == m.tick)
        rmap_read_step(m.tick);
}

void vt_model_rmap_reply_sent(long long pins)
{
    for (int i = 0; i < branches; i++) {
        branch_select(i);
        rmap_sent_one(pins);
    }
    branch_select(0);
}

long long vt_model_rmap_link_clear(void)
{
    long long tick = -1;

    for (int i = 0; i < branches; i++) {
        struct rmap_target *r;

        branch_select(i);
        r = &m.rm;
        if (r->clear_head != r->clear_tail && i == 0)
            tick = r->clears[r->clear_head % RMAP_CLEARS];
        if (r->clear_head != r->clear_tail)
            r->clear_head++;
    }
    branch_select(0);
    return tick;
}

long long vt_model_rmap_state(int what)
{
    const struct rmap_target *r = &m.rm;
    long long level = 0;

    switch (what) {
    case 0: return r->count[RM_DONE] + r->count[RM_ERROR];
    case 1: return r->count[RM_DONE];
    case 2: return r->count[RM_HEADER];
    case 3: return r->count[RM_DISCARDED];
    case 4: return r->count[RM_SENT];
    case 5: return r->count[RM_DROPPED];
    case 6: return r->accesses;
    case 7: return r->chars_read;
    case 8:
        for (unsigned k = r->head; k != r->tail; k++)
            level += r->queue[k % RMAP_CHARS].readable - 1 <= m.tick;
        return level;
    case 9: return r->end_status;
    case 10: return r->end_tid;
    case 11: return r->end_tick;
    case 12: return r->apb_waited;
    case 13: return r->pairs;
    default: return -1;
    }
}

int vt_model_rmap_crc8_byte(int crc, int data)
{
    unsigned value = (unsigned)(crc ^ data) & 0xFF;

    /* the register shifts towards bit 0, which holds the term of x^7, so x^8 = x^2 + x + 1 enters as 0xE0 */
    for (int bit = 0; bit < 8; bit++)
        value = value & 1 ? (value >> 1) ^ 0xE0 : value >> 1;
    return (int)value;
}

uint8_t vt_model_rmap_crc8(const uint8_t *bytes, unsigned length)
{
    int crc = 0;

    for (unsigned i = 0; i < length; i++)
        crc = vt_model_rmap_crc8_byte(crc, bytes[i]);
    return (uint8_t)crc;
}
