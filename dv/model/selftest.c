/* Reference model self-test */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "vt_model.h"

enum { LARGE_LINES = 584, LINE_WORDS = 19, TICKS = 1 << 17 };

/* Calorimeter link down (bit 35) in the upper word of message beat 2 and record beat 7 */
#define LINK_DOWN_HIGH (1u << 3)
#define LINK_DOWN (1ull << 35)

static int failures;

static void check(int condition, const char *what)
{
    printf("  %-60s %s\n", what, condition ? "ok" : "FAIL");
    if (!condition)
        failures++;
}

/* ---------------------------------------------------------------- CRC-32 */

static uint32_t crc_table[256];

static void crc_table_init(void)
{
    for (uint32_t n = 0; n < 256; n++) {
        uint32_t c = n;
        for (int k = 0; k < 8; k++)
            c = c & 1 ? 0xEDB88320u ^ (c >> 1) : c >> 1;
        crc_table[n] = c;
    }
}

static uint32_t crc_by_table(const uint8_t *bytes, unsigned length)
{
    uint32_t c = 0xFFFFFFFFu;

    for (unsigned i = 0; i < length; i++)
        c = crc_table[(c ^ bytes[i]) & 0xFF] ^ (c >> 8);
    return c ^ 0xFFFFFFFFu;
}

/* Build the default image as a byte string, straight from the word table */
static unsigned default_image_bytes(int small, uint8_t *out, uint32_t class0)
{
    int towers = small ? 4 : 16, lines = small ? 136 : 584, tiles = small ? 32 : 96;
    int distance_classes = small ? 2 : 9;
    unsigned n = 0;
    uint32_t words[512];
    int count = 0;

    words[count++] = 0x000F03C0u;
    words[count++] = 0;
    words[count++] = 1;
    words[count++] = 0x00000F01u;
    words[count++] = 0;
    words[count++] = (1u << towers) - 1;
    for (int k = 0; k < distance_classes; k++)
        words[count++] = 0x00000F00u;
    words[count++] = class0;
    for (int i = 1; i < 4; i++)
        words[count++] = 0x001FF210u;
    words[count++] = 0;
    words[count++] = 0x01001000u;
    for (int t = 0; t < towers; t++)
        words[count++] = 0x00060000u;
    for (int e = 0; e < 16; e++)
        words[count++] = 0;
    for (int i = 0; i < (lines + 31) / 32; i++)
        words[count++] = 0;
    for (int i = 0; i < (lines + 7) / 8; i++)
        words[count++] = 0;
    for (int i = 0; i < 128; i++)
        words[count++] = 0x00010001u;
    for (int i = 0; i < towers * ((tiles + 31) / 32); i++)
        words[count++] = 0;

    for (int i = 0; i < count; i++)
        for (int b = 0; b < 4; b++)
            out[n++] = (uint8_t)(words[i] >> (8 * b));
    return n;
}

static void test_crc(void)
{
    uint8_t image[4 * 512];

    printf("CRC-32\n");
    crc_table_init();
    check(vt_model_crc32(0, (const uint8_t *)"123456789", 9) == 0xCBF43926u, "check value of \"123456789\"");
    check(crc_by_table((const uint8_t *)"123456789", 9) == 0xCBF43926u, "table CRC of \"123456789\"");

    for (int small = 0; small < 2; small++) {
        char label[96];
        unsigned n;

        vt_model_init(small);
        n = default_image_bytes(small, image, 0x001FF210u);
        snprintf(label, sizeof label, "%s build: %d image words, %d ECC words", small ? "small" : "large",
                 vt_model_image_words(), vt_model_ecc_words());
        check(vt_model_image_words() == (small ? 188 : 321) && vt_model_ecc_words() == (small ? 132 : 176) &&
                  n == 4u * (unsigned)vt_model_image_words(),
              label);
        uint32_t ours = vt_model_image_crc(0), theirs = crc_by_table(image, n);
        snprintf(label, sizeof label, "%s default image CRC 0x%08X both ways", small ? "small" : "large", ours);
        check(ours == theirs, label);

        /* zlib's crc32 of the default image's bytes */
        snprintf(label, sizeof label, "%s default image CRC is the zlib value 0x%08X", small ? "small" : "large",
                 small ? 0x0B0B2183u : 0x9B6C79ACu);
        check(ours == (small ? 0x0B0B2183u : 0x9B6C79ACu), label);
    }
}

/* ---------------------------------------------------------------- SEC-DED */

static void test_secded(void)
{
    static const uint8_t columns[32] = { 0x07, 0x0b, 0x0d, 0x0e, 0x13, 0x15, 0x16, 0x19, 0x1a, 0x1c, 0x23,
                                         0x25, 0x26, 0x29, 0x2a, 0x2c, 0x31, 0x32, 0x34, 0x38, 0x43, 0x45,
                                         0x46, 0x49, 0x4a, 0x4c, 0x51, 0x52, 0x54, 0x58, 0x61, 0x62 };
    int columns_ok = 1, singles_ok = 1, doubles_ok = 1, clean_ok = 1;
    uint32_t seed = 12345;

    printf("SEC-DED\n");
    for (int i = 0; i < 32; i++)
        columns_ok &= vt_model_secded_check(1u << i) == columns[i];
    check(columns_ok, "columns match the code table");

    for (int trial = 0; trial < 64; trial++) {
        uint32_t data, check_bits, out;

        seed = seed * 1103515245u + 12345u;
        data = trial == 0 ? 0 : trial == 1 ? 0xFFFFFFFFu : seed ^ (seed << 7);
        check_bits = vt_model_secded_check(data);
        clean_ok &= vt_model_secded_decode(data, check_bits, &out) == 0 && out == data;

        for (int i = 0; i < 39; i++) {
            uint64_t word = data | (uint64_t)check_bits << 32;
            uint64_t bad = word ^ (1ull << i);
            int status = vt_model_secded_decode((uint32_t)bad, (uint32_t)(bad >> 32), &out);
            singles_ok &= status == 1 && out == data;

            for (int j = i + 1; j < 39; j++) {
                uint64_t worse = bad ^ (1ull << j);
                doubles_ok &= vt_model_secded_decode((uint32_t)worse, (uint32_t)(worse >> 32), &out) == 2;
            }
        }
    }
    check(clean_ok, "clean words decode unchanged");
    check(singles_ok, "every single error of 39 bits corrected");
    check(doubles_ok, "every double error flagged uncorrectable");
}

/* ---------------------------------------------------------------- datapath cases */

static svBitVecVal lines[LINE_WORDS];
static unsigned char accepted[TICKS];

/* tower_read_o of every tick, and reads seen on a tick without an accept */
static uint16_t read_at[TICKS];
static int stray_reads;

/*
 * With collect set, every message and record is popped on the tick it is
 * due, and its last beat is handshaken on the next step, so the queues
 * never fill. Beat 2 and beat 7 are kept by accept tick.
 */
static int collect, msg_owed, rec_owed;

/* Last-beat handshakes of the message stream on chosen ticks only, while collect takes the records */
static unsigned char stream_handshake[TICKS];
static int hold_stream;
static uint64_t beat2_at[TICKS], beat7_at[TICKS];
static long long record_at[TICKS];
static svBitVecVal last_record[16];

/* Scenario: pulses on channels, one PPS edge, APB accesses between steps */
struct pulse {
    int channel;
    long long first, last;
};

static struct pulse pulses[128];
static int pulse_count, pairs_per_tower = 12;
static long long pps_tick = -1, now = -1;

/* Calorimeter sample captured on each tick: the sum, bit 16 for a flipped parity, bit 17 when present */
enum { CAPTURED = 1 << 17, FLIPPED = 1 << 16 };
static uint32_t captures[TICKS];

static void scenario(int small)
{
    vt_model_init(small);
    pairs_per_tower = small ? 8 : 12;
    pulse_count = 0;
    pps_tick = -1;
    now = -1;
    memset(accepted, 0, sizeof accepted);
    memset(read_at, 0, sizeof read_at);
    collect = 0;
    msg_owed = rec_owed = 0;
    memset(beat2_at, 0, sizeof beat2_at);
    memset(beat7_at, 0, sizeof beat7_at);
    memset(record_at, 0, sizeof record_at);
    memset(captures, 0, sizeof captures);
    memset(stream_handshake, 0, sizeof stream_handshake);
    hold_stream = 0;
}

/* A sample captured on tick k, with odd parity when good and even parity when bad */
static void capture(long long k, unsigned sum, int bad)
{
    captures[k] = CAPTURED | (bad ? FLIPPED : 0) | (sum & 0xFFFF);
}

static void pulse(int channel, long long first, long long last)
{
    if (pulse_count == (int)(sizeof pulses / sizeof pulses[0])) {
        printf("  too many pulses in one scenario\n");
        failures++;
        return;
    }
    pulses[pulse_count++] = (struct pulse){ channel, first, last };
}

/* Pairs 0 to 2 of a tower, both planes */
static void tower_pulse(int tower, long long first, long long last)
{
    for (int p = 0; p < 3; p++)
        for (int q = 0; q < 2; q++)
            pulse((tower * pairs_per_tower + p) * 2 + q, first, last);
}

static uint64_t join64(const svBitVecVal *words)
{
    return words[0] | (uint64_t)words[1] << 32;
}

/* Pop what is due now and keep beat 2, beat 7 and the record's tick by accept tick */
static void collect_streams(void)
{
    svBitVecVal beat0[2], beat1[2], beat2[2];

    while (vt_model_pop_msg(beat0, beat1, beat2)) {
        long long accept = (long long)join64(beat1);

        if (accept >= 0 && accept < TICKS)
            beat2_at[accept] = join64(beat2);
        msg_owed++;
    }
    while (vt_model_pop_rec(last_record)) {
        long long accept = (long long)join64(last_record);

        if (accept >= 0 && accept < TICKS) {
            beat7_at[accept] = join64(last_record + 14);
            record_at[accept] = now;
        }
        rec_owed++;
    }
}

/* Step until the model is on tick t */
static void advance(long long t)
{
    if (t >= TICKS) {
        printf("  scenario runs past tick %d\n", TICKS - 1);
        failures++;
        t = TICKS - 1;
    }
    while (now < t) {
        int msg_last = collect && msg_owed > 0, rec_last = collect && rec_owed > 0;

        now++;
        if (hold_stream)
            msg_last = stream_handshake[now];
        if (captures[now]) {
            unsigned sum = captures[now] & 0xFFFF;
            int parity = !(__builtin_popcount(sum) & 1) ^ !!(captures[now] & FLIPPED);
            vt_model_cal_capture((int)sum, parity);
        }
        memset(lines, 0, sizeof lines);
        for (int i = 0; i < pulse_count; i++)
            if (now >= pulses[i].first && now <= pulses[i].last)
                lines[pulses[i].channel / 32] |= 1u << (pulses[i].channel % 32);
        accepted[now] = (unsigned char)vt_model_step(lines, now == pps_tick, 0, msg_last, rec_last);
        msg_owed -= msg_last;
        rec_owed -= rec_last;
        read_at[now] = (uint16_t)vt_model_tower_read();
        if (!accepted[now] && read_at[now])
            stray_reads++;
        if (collect)
            collect_streams();
    }
}

static long long first_accept(long long from, long long to)
{
    advance(to);
    for (long long t = from; t < to; t++)
        if (accepted[t])
            return t;
    return -1;
}

static unsigned reg(unsigned address)
{
    unsigned value;

    vt_model_apb_read((int)address, &value);
    return value;
}

/* Image words as an array, straight from the word table, with changes */
struct change {
    int address;
    uint32_t value;
};

static unsigned image_bytes(int small, const struct change *changes, int count, uint8_t *out)
{
    int towers = small ? 4 : 16, lines_all = small ? 136 : 584, tiles = small ? 32 : 96;
    int distance_classes = small ? 2 : 9;
    uint32_t words[512];
    unsigned char present[512];
    unsigned n = 0;

    memset(present, 0, sizeof present);
    memset(words, 0, sizeof words);
    for (int i = 0; i < 6; i++)
        present[i] = 1;
    words[0] = 0x000F03C0u;
    words[2] = 1;
    words[3] = 0x00000F01u;
    words[5] = (1u << towers) - 1;
    for (int k = 0; k < distance_classes; k++) {
        present[6 + k] = 1;
        words[6 + k] = 0x00000F00u;
    }
    for (int i = 0; i < 4; i++) {
        present[0x10 + i] = 1;
        words[0x10 + i] = 0x001FF210u;
    }
    present[0x14] = present[0x15] = 1;
    words[0x15] = 0x01001000u;
    for (int t = 0; t < towers; t++) {
        present[0x20 + t] = 1;
        words[0x20 + t] = 0x00060000u;
    }
    for (int e = 0; e < 16; e++)
        present[0x30 + e] = 1;
    for (int i = 0; i < (lines_all + 31) / 32; i++)
        present[0x40 + i] = 1;
    for (int i = 0; i < (lines_all + 7) / 8; i++)
        present[0x80 + i] = 1;
    for (int i = 0; i < 128; i++) {
        present[0x100 + i] = 1;
        words[0x100 + i] = 0x00010001u;
    }
    for (int i = 0; i < towers * ((tiles + 31) / 32); i++)
        present[0x180 + i] = 1;

    for (int i = 0; i < count; i++)
        words[changes[i].address] = changes[i].value;
    for (int a = 0; a < 512; a++)
        if (present[a])
            for (int b = 0; b < 4; b++)
                out[n++] = (uint8_t)(words[a] >> (8 * b));
    return n;
}

/*
 * Write staging, arm on tick base + 84 and commit on base + 414, so the
 * decision tick is base + 415. Register reads show the value held on the
 * tick before.
 */
static long long commit_from(long long base, int small, const struct change *changes, int count, int check_timing)
{
    uint8_t image[4 * 512];
    unsigned n = image_bytes(small, changes, count, image);
    long long arm_access = base + 84, words = small ? 188 : 321;

    advance(base + 78 - 2 * count);
    for (int i = 0; i < count; i++) {
        vt_model_apb_write(0x1000 + 4 * changes[i].address, changes[i].value, 0xF);
        advance(now + 2);
    }
    advance(base + 82);
    vt_model_apb_write(0x018, crc_by_table(image, n), 0xF);
    advance(arm_access);
    vt_model_apb_write(0x010, 1, 0xF);

    advance(arm_access + words + 8);
    if (check_timing)
        check((reg(0x020) & 0x83) == 0x82, "arming and locked on w + N + 7");
    advance(arm_access + words + 9);
    if (check_timing)
        check((reg(0x020) & 0x83) == 0x81, "armed on w + N + 8");

    advance(base + 414);
    vt_model_apb_write(0x014, 0x5654434B, 0xF);
    advance(base + 416);
    if (check_timing)
        check((reg(0x020) & 0x85) == 0x81 && (reg(0x020) >> 16) == 0,
              "still armed with epoch 0 on the command tick, the decision tick");
    advance(base + 417);
    if (check_timing)
        check((reg(0x020) & 0x85) == 0 && (reg(0x020) >> 16) == 1, "epoch 1, unlocked, nothing pending on D + 1");
    return base + 415;
}

static long long commit(int small, const struct change *changes, int count, int check_timing)
{
    return commit_from(0, small, changes, count, check_timing);
}

static void test_latency(void)
{
    svBitVecVal beat0[2], beat1[2], beat2[2], record[16];

    printf("Latency and events\n");
    scenario(0);
    tower_pulse(0, 20, 20);
    check(first_accept(0, 1100) == 60 && first_accept(61, 1100) < 0, "pulse captured on tick 20 accepted on tick 60 only");

    scenario(1);
    tower_pulse(3, 20, 20);
    check(first_accept(0, 200) == 60 && first_accept(61, 200) < 0, "small build: tower 3 accepted on tick 60");

    scenario(0);
    tower_pulse(0, 20, 20);
    pulse(384 + 5, 20, 20);
    pulse(384 + 70, 20, 20);
    pulse(480 + 1, 20, 20);
    advance(60);
    check(vt_model_pop_msg(beat0, beat1, beat2) == 1, "message due on its accept tick");
    check(beat0[0] == 0 && beat0[1] == 0x11000000u && beat1[0] == 60 && beat1[1] == 0,
          "message: sequence 0, epoch 0, engine 0, word TKR and CNO, tick 60");
    check(beat2[0] == (0xFFFFu | 960u << 16) && beat2[1] == (1 | LINK_DOWN_HIGH),
          "beat 2: every tower, L(A) 960, single tower class, link down");
    check(read_at[59] == 0 && read_at[60] == 0xFFFF && read_at[61] == 0,
          "tower_read_o reads every tower on tick 60 only");
    advance(1019);
    check(vt_model_pop_rec(record) == 0, "record not due before A + L (1020)");
    advance(1020);
    check(vt_model_pop_rec(record) == 1, "record due on A + L");
    check(record[0] == 60 && record[2] == beat0[0] && record[3] == beat0[1], "record beats 0 and 1");
    check(record[4] == (1u | 2u << 16 | 1u << 24) && record[5] == 0 && record[6] == 0,
          "record: tower 0, multiplicity 2, CNO, first pair 0");
    check(record[8] == 1u << 5 && record[9] == 0 && record[10] == 1u << 6, "prompt tiles 5 and 70");
    check(record[14] == (0xFFFFu | 960u << 16) && record[15] == (1 | LINK_DOWN_HIGH),
          "beat 7: every tower, L(A) 960, single tower class, no sample flag, link down, no energy");
    check(reg(0x0E0) == 1, "EVT_SEQ is 1 after one accept");
    check(reg(0x040) == 1019, "TIME_LO reads the setup tick");
}

static void test_stretch(void)
{
    printf("Stretch and coincidence\n");
    scenario(0);
    for (int q = 0; q < 2; q++) {
        pulse(0 + q, 20, 20);
        pulse(2 + q, 20, 20);
        pulse(4 + q, 35, 35);
    }
    check(first_accept(0, 200) == 75, "third pair 15 ticks later still meets a stretch of 16");

    scenario(0);
    for (int q = 0; q < 2; q++) {
        pulse(0 + q, 20, 20);
        pulse(2 + q, 20, 20);
        pulse(4 + q, 36, 36);
    }
    check(first_accept(0, 200) < 0, "third pair 16 ticks later misses it");

    scenario(0);
    pulse(0, 20, 20);
    pulse(2, 20, 20);
    pulse(4, 20, 20);
    check(first_accept(0, 200) < 0, "x planes alone do not trigger in AND mode");
}

static void test_window_and_pileup(void)
{
    svBitVecVal beat0[2], beat1[2], beat2[2], record[16];

    printf("Window, pile-up and counters\n");
    scenario(0);
    tower_pulse(0, 20, 20);
    tower_pulse(0, 100, 100);
    pulse(384 + 40, 300, 300);
    pps_tick = 150;
    check(first_accept(0, 260) == 60 && first_accept(61, 260) < 0, "second request inside the window is lost");

    check(reg(0x050) == 1, "one strobe from the PPS edge on tick 150");
    check(reg(0x060) == 153, "strobe tick 153");
    unsigned live = vt_model_counter(0, 2), window = vt_model_counter(0, 3), lost = vt_model_counter(0, 7);
    check(live + window + vt_model_counter(0, 4) + vt_model_counter(0, 5) + vt_model_counter(0, 6) == 154,
          "live plus dead equals 154 ticks");
    check(window == 153 - 60 && lost == 1, "dead window 93, lost window 1");

    advance(1020);
    vt_model_pop_msg(beat0, beat1, beat2);
    check(vt_model_pop_rec(record) == 1, "record of the first accept");
    check(((record[5] >> 16) & 0xFFFF) == 1 && ((record[4] >> 27) & 1) && !((record[4] >> 26) & 1),
          "pile-up in flag and count 1, no pre flag");
    check(record[11] == 0 && record[12] == 1u << 8, "late tile 40");
}

static void test_commit(void)
{
    struct change filter3 = { 0x010, 0x001FF010u | (3u << 9) };
    svBitVecVal beat0[2], beat1[2], beat2[2], record[16];

    printf("Commit, block and filter\n");
    scenario(0);
    check(commit(0, &filter3, 1, 1) == 415, "decision tick 415 is the commit's command tick");
    check(reg(0x1800 + 4 * 0x010) == filter3.value, "active holds the committed class word");
    check(reg(0x2000 + 4 * 0x010) == 0x001FF210u, "last-good holds the old class word");

    scenario(0);
    tower_pulse(0, 411, 413);
    pps_tick = 500;
    commit(0, &filter3, 1, 0);
    check(first_accept(416, 600) < 0, "rise on request tick D + 8 forms nothing");
    check(vt_model_counter(0, 6) == 9, "nine Config ticks from D + 28 to D + 36");

    scenario(0);
    tower_pulse(0, 412, 414);
    commit(0, &filter3, 1, 0);
    check(first_accept(416, 600) == 415 + 37, "rise on request tick D + 9 accepted on D + 37");
    vt_model_pop_msg(beat0, beat1, beat2);
    check(beat0[1] == 0x01000001u, "its message carries epoch 1");

    scenario(0);
    tower_pulse(0, 435, 436);
    commit(0, &filter3, 1, 0);
    check(first_accept(416, 600) < 0, "two-sample pulse removed by F = 3");

    scenario(0);
    tower_pulse(0, 435, 437);
    commit(0, &filter3, 1, 0);
    check(first_accept(416, 600) == 475, "three-sample pulse accepted 40 ticks after its first sample");

    /* stale threshold 4 */
    struct change stale4 = { 0x010, 0x00004210u };
    scenario(0);
    for (int q = 0; q < 2; q++) {
        pulse(0 + q, 430, 430);
        pulse(2 + q, 430, 430);
        pulse(4 + q, 435, 435);
    }
    commit(0, &stale4, 1, 0);
    check(first_accept(416, 600) == 475, "coincidence on aligned tick 435");
    advance(475 + 960);
    vt_model_pop_msg(beat0, beat1, beat2);
    vt_model_pop_rec(record);
    check(record[5] == 3, "pairs 0 and 1 stale at age 5 with H = 4");
}

static void test_delay(void)
{
    struct change delay4 = { 0x080, 4 };

    printf("Alignment delay and the switch\n");
    scenario(0);
    pulse(0, 436, 436);
    pulse(1, 440, 440);
    pulse(2, 440, 440);
    pulse(3, 440, 440);
    pulse(4, 440, 440);
    pulse(5, 440, 440);
    commit(0, &delay4, 1, 0);
    check(first_accept(416, 600) == 480, "x line delayed by 4 meets the others on aligned tick 440");

    scenario(0);
    pulse(0, 413, 413);
    for (int c = 1; c < 6; c++)
        pulse(c, 417, 417);
    commit(0, &delay4, 1, 0);
    check(first_accept(416, 600) < 0, "samples up to D - 1 read high: no edge on the delayed line");

    scenario(0);
    pulse(0, 418, 418);
    for (int c = 1; c < 6; c++)
        pulse(c, 422, 422);
    commit(0, &delay4, 1, 0);
    check(first_accept(416, 600) == 462, "first edge after the switch is seen after its new delay");
}

static void test_hold(void)
{
    struct change filter1 = { 0x011, 0x001FF211u };
    svBitVecVal beat0[2], beat1[2], beat2[2], record[16];

    printf("Hold behind a window\n");
    scenario(0);
    tower_pulse(0, 20, 20);
    tower_pulse(0, 500, 500);
    pps_tick = 1200;
    advance(50);
    vt_model_apb_write(0x01C, 10, 0xF);
    commit(0, &filter1, 1, 0);
    advance(426);
    check(!(reg(0x020) & 0x8), "no hold on p + B");
    advance(427);
    check((reg(0x020) & 0xC) == 0xC, "hold from p + B + 1");
    advance(1021);
    check((reg(0x020) & 0xC) == 0x4 && (reg(0x020) >> 16) == 0, "decision tick 1020 after the window, hold ended");
    advance(1022);
    check((reg(0x020) >> 16) == 1, "epoch 1 from 1021");
    vt_model_pop_msg(beat0, beat1, beat2);
    vt_model_pop_rec(record);
    check(((record[5] >> 16) & 0xFFFF) == 1 && ((record[4] >> 27) & 1), "held rise still counted as pile-up");
    advance(1210);
    check(vt_model_counter(0, 6) == 37, "held commit costs 28 + 9 = 37 Config ticks");
    check(first_accept(61, 1210) < 0, "held rise formed no request");
}

static void test_rollback(void)
{
    struct change filter3 = { 0x010, 0x001FF010u | (3u << 9) };
    long long access = 500;

    printf("Rollback\n");
    scenario(0);
    commit(0, &filter3, 1, 0);
    advance(access - 10);
    vt_model_apb_write(0x0F0, 0x3FF, 0xF);
    advance(access - 8);
    check(reg(0x0F0) == 0, "interrupts cleared");
    advance(access);
    vt_model_apb_write(0x010, 3, 0xF);
    advance(access + 176 + 6);
    check((reg(0x020) & 0x44) == 0x40, "verifying on w + E + 5");
    advance(access + 176 + 7);
    check((reg(0x020) & 0x44) == 0x04, "restore pending on w + E + 6, the decision tick");
    advance(access + 176 + 8);
    check((reg(0x020) >> 16) == 2 && reg(0x1800 + 4 * 0x010) == 0x001FF210u, "epoch 2 with the old class word");
    check(!(reg(0x0F0) & 0x04), "switch interrupt not yet set on D + 1");
    advance(access + 176 + 9);
    check(reg(0x0F0) == 0x04, "switch interrupt set on D + 2");

    advance(access + 200);
    vt_model_apb_write(0x014, 0x12345678, 0xF);
    advance(access + 202);
    check(((reg(0x020) >> 8) & 0xF) == 0, "bad key: no code yet on its command tick");
    advance(access + 203);
    check(((reg(0x020) >> 8) & 0xF) == 4 && !(reg(0x0F0) & 0x08), "code 4 on the tick after");
    advance(access + 204);
    check((reg(0x0F0) & 0x08) != 0, "command-error interrupt two ticks after the command tick");
}

static void test_monitor(void)
{
    printf("Rate monitor\n");
    scenario(0);
    pulse(5, 20, 20);
    pps_tick = 23;
    advance(40);
    check(reg(0x4000 + 4 * 5) == 1, "edge on aligned 20 counts in the strobe on 26");

    scenario(0);
    pulse(5, 20, 20);
    pps_tick = 22;
    advance(40);
    check(reg(0x4000 + 4 * 5) == 0, "but not in the strobe on 25");

    scenario(0);
    tower_pulse(0, 20, 20);
    pps_tick = 56;
    advance(65);
    check(reg(0x4000 + 4 * 584) == 0, "a read whose setup tick is the strobe tick sees the old interval");
    advance(66);
    check(reg(0x4000 + 4 * 584) == 1 && reg(0x4000 + 4 * 600) == 0,
          "selection on request tick 32 counts on strobe 59, the accept on 60 does not");
}

static void test_interrupts(void)
{
    unsigned value;
    long long w = 50;

    printf("Interrupts\n");
    scenario(0);
    advance(10);
    vt_model_apb_write(0x0F4, 0x3FF, 0xF);
    advance(20);
    vt_model_apb_write(0x010, 7, 0xF);
    advance(23);
    check(vt_model_irq() == 0 && !(reg(0x0F0) & 0x08), "bad command on tick 21: status clear on 22, irq_o low on 23");
    advance(24);
    check(vt_model_irq() == 3 && (reg(0x0F0) & 0x08), "status set on 23, irq_o high on 24");
    vt_model_apb_write(0x0F0, 0x08, 0xF);
    advance(25);
    check(vt_model_irq() == 3, "W1C on access tick 24: irq_o still high on 25");
    advance(26);
    check(vt_model_irq() == 0, "irq_o low on 26");

    advance(40);
    vt_model_apb_write(0x010, 7, 0xF);
    advance(42);
    vt_model_apb_write(0x0F0, 0x08, 0xF);
    advance(46);
    check(vt_model_irq() == 3 && (reg(0x0F0) & 0x08), "a set on the tick of the clear wins");

    /* injection into an active table word, written on w + 6 */
    scenario(0);
    advance(w);
    vt_model_apb_write(0x038, 0x80000000u | 1u << 12 | 0x101, 0xF);
    advance(w + 7);
    vt_model_apb_read(0x038, &value);
    check(vt_model_read_check(0x038, 0x80001101) == 1 && vt_model_read_check(0x038, 0x00001101) == 0,
          "INJ_CTRL[31] reads 1 on w + 6, the write tick");
    advance(w + 8);
    vt_model_apb_read(0x038, &value);
    check(vt_model_read_check(0x038, 0x80001101) == 0 && vt_model_read_check(0x038, 0x00001101) == 1,
          "and reads 0 from w + 7");

    /* single-bit error in an active table word, found by the scrubber */
    scenario(0);
    advance(10);
    vt_model_apb_write(0x0F4, 0x3FF, 0xF);
    vt_model_apb_write(0x030, 1u << 16, 0xF);
    advance(w);
    vt_model_apb_write(0x038, 0x80000000u | 1u << 12 | 0x101, 0xF);
    advance(w + 9);
    check(vt_model_irq() == 0, "scrub-fix interrupt not before two ticks after the write");
    advance(w + 10);
    check(vt_model_irq() == 2, "then irq_o may rise");
    advance(w + 2 * 176 + 40);
    check(vt_model_irq() == 3, "and must have risen once the scrubber passed both images");
}

/*
 * Rollback access on tick 500, so its decision tick is 682, and an
 * injection into the active engine 3 word on 681: the copy on 683 falls
 * between the model's read and write, so the flip is lost if the write
 * landed first and kept if the injection restarted on the restored word.
 */
/* CFG_STATUS shows a command from the tick after its command tick */
static void test_command_status(void)
{
    unsigned status;

    printf("Command status\n");
    scenario(0);
    advance(20);
    vt_model_apb_write(0x010, 7, 0xF);
    advance(22);
    status = reg(0x020);
    check(((status >> 8) & 0xF) == 0, "bad command on 20: setup tick 21 reads no error");
    advance(23);
    status = reg(0x020);
    check(((status >> 8) & 0xF) == 3, "setup tick 22 reads code 3");

    advance(40);
    vt_model_apb_write(0x010, 1, 0xF);
    advance(42);
    status = reg(0x020);
    check((status & 0x82) == 0 && ((status >> 8) & 0xF) == 3, "arm on 40: setup tick 41 reads neither arming nor locked");
    advance(43);
    status = reg(0x020);
    check((status & 0x82) == 0x82, "setup tick 42 reads arming and locked");
}

static long long restart_scenario(void)
{
    struct change engine3 = { 0x033, 0x00070002u };
    long long w = 681;

    scenario(0);
    commit(0, &engine3, 1, 0);
    advance(440);
    vt_model_apb_write(0x030, 0x300, 0xF);
    advance(500);
    vt_model_apb_write(0x010, 3, 0xF);
    advance(w);
    vt_model_apb_write(0x038, 0x80000000u | 1u << 12 | 0x033, 0xF);
    return w;
}

static void test_restart(void)
{
    unsigned value;
    long long w;

    printf("Injection restarted by a switch\n");
    w = restart_scenario();
    advance(w + 2);
    vt_model_apb_read(0x038, &value);
    check(vt_model_read_check(0x038, 0x80001033) == 1, "INJ_CTRL[31] still 1 on the tick before the copy");
    advance(w + 16);
    vt_model_apb_read(0x038, &value);
    check(vt_model_read_check(0x038, 0x80001033) == 1, "so it may read 1 up to w + 15");
    advance(w + 17);
    vt_model_apb_read(0x038, &value);
    check(vt_model_read_check(0x038, 0x80001033) == 0, "but not on w + 16");
    advance(w + 20);
    vt_model_apb_read(0x1800 + 4 * 0x033, &value);
    check(vt_model_read_check(0x1800 + 4 * 0x033, 0x300) == 1 && value == 0x300,
          "the restarted write lands on the restored word");
    vt_model_apb_read(0x2000 + 4 * 0x033, &value);
    check(vt_model_read_check(0x2000 + 4 * 0x033, 0) == 1, "last-good keeps its word");

    w = restart_scenario();
    advance(w + 2);
    vt_model_apb_read(0x038, &value);
    check(vt_model_read_check(0x038, 0x00001033) == 0, "INJ_CTRL[31] never reads 0 on w + 1, the write being due on w + 6");

    w = restart_scenario();
    advance(w + 20);
    vt_model_apb_read(0x1800 + 4 * 0x033, &value);
    check(vt_model_read_check(0x1800 + 4 * 0x033, 0x00070302) == 0, "a write into the old word after the copy fails");
    check(vt_model_read_check(0x1800 + 4 * 0x033, 0) == 0 && vt_model_read_check(0x1800 + 4 * 0x033, 0x300) == 1,
          "unpolled, the active word reads the restored word with the flip only");
    check(vt_model_error()[0] == 0, "no refusal from the model");
}

/* ---------------------------------------------------------------- copies of plain words */

/* Start an injection on this tick into one image word, flipping data in the named copies */
static int inject(unsigned image, unsigned address, unsigned copies, uint32_t data)
{
    vt_model_apb_write(0x030, (unsigned)data, 0xF);
    return vt_model_apb_write(0x038, 0x80000000u | copies << 16 | image << 12 | address, 0xF);
}

/* Whether a read on this tick may return seen, which pins what it shows */
static int may_read(unsigned address, unsigned seen)
{
    unsigned value;

    vt_model_apb_read((int)address, &value);
    return vt_model_read_check((int)address, seen);
}

static void test_copy_vote(void)
{
    long long w = 50, d = w + 7;
    unsigned flag = 1u << (4 * 3 + 0);
    int exact = 1;

    printf("Copies: vote, flag, count and interrupt\n");
    scenario(0);
    advance(10);
    vt_model_apb_write(0x0F4, 0x7FF, 0xF);
    advance(w);
    check(inject(0, 0x001, 1, 0x3) == 0, "one-copy start into staging word 0x001 accepted");
    advance(w + 1);
    check(reg(0x038) == 0x80010001u, "INJ_CTRL reads back the copy mask in [18:16]");
    advance(d);
    check(reg(0x038) == 0x80010001u, "INJ_CTRL[31] still 1 on w + 6, the write tick");
    advance(d + 1);
    check(reg(0x1000 + 4 * 0x001) == 0 && vt_model_image_word(0, 0x001) == 0, "one copy outvoted: the word keeps 0");
    check(reg(0x038) == 0x00010001u, "INJ_CTRL[31] clear from d = w + 7");
    advance(d + 2);
    check(reg(0x00C) == 0, "flag low on d + 1");
    advance(d + 3);
    check(reg(0x00C) == flag && reg(0x03C) == 0, "pile-up unit flag of staging high on d + 2, count still 0");
    advance(d + 4);
    check(reg(0x00C) == 0 && reg(0x03C) == 1, "flag low again on d + 3, count 1 from d + 3");
    check((reg(0x0F0) & 0x400) == 0 && vt_model_irq() == 0, "IRQ_STATUS[10] clear on d + 3, irq_o low on d + 4");
    advance(d + 5);
    check((reg(0x0F0) & 0x400) != 0 && vt_model_irq() == 3, "IRQ_STATUS[10] set on d + 4, irq_o high on d + 5");
    advance(w + 20);
    check(reg(0x03C) == 1 && reg(0x00C) == 0, "one rise counts once");

    /* read both values on every tick, so a span left open would allow both */
    scenario(0);
    advance(w);
    inject(0, 0x001, 1, 0x3);
    for (long long t = w + 2; t <= w + 14; t++) {
        advance(t + 1);
        exact &= may_read(0x00C, flag) == (t == d + 2) && may_read(0x00C, 0) == (t != d + 2);
        exact &= may_read(0x03C, 1) == (t >= d + 3) && may_read(0x03C, 0) == (t < d + 3);
    }
    check(exact, "from w + 2 to w + 14 the flag reads high on d + 2 only, and the count 1 from d + 3");
    check(vt_model_error()[0] == 0, "no model message");
}

/* The rollback and injection of restart_scenario, with one copy named */
static void test_copy_restart(void)
{
    struct change engine3 = { 0x033, 0x00070002u };
    long long w = 681;

    printf("Copies: one-copy injection restarted by a switch\n");
    scenario(0);
    commit(0, &engine3, 1, 0);
    advance(500);
    vt_model_apb_write(0x010, 3, 0xF);
    advance(w);
    check(inject(1, 0x033, 1, 0x300) == 0, "one-copy start into active engine 3 on the tick before D");
    advance(w + 19);
    check(may_read(0x03C, 0) == 1, "count may still read 0 on w + 18, the restart being done by w + 16");
    advance(w + 20);
    check(may_read(0x03C, 0) == 0 && may_read(0x03C, 1) == 1, "and reads 1 from w + 19");
    check(may_read(0x1800 + 4 * 0x033, 0) == 1 && may_read(0x1800 + 4 * 0x033, 0x300) == 0,
          "the restored word keeps its vote under either outcome");
    check(vt_model_error()[0] == 0, "no model message");
}

/* Tower 0 on tick 100 under an active menu word whose TKR bit an injection on tick 50 may clear */
static long long menu_scenario(int small, unsigned copies)
{
    scenario(small);
    tower_pulse(0, 100, 100);
    advance(50);
    inject(1, 0x003, copies, 0x1);
    return first_accept(0, 300);
}

static void test_copy_masks(void)
{
    unsigned flag = 1u << (4 * 5 + 1);
    long long accept;

    printf("Copies: one, two or every copy of an active word\n");
    accept = menu_scenario(0, 0);
    check(accept < 0 && reg(0x1800 + 4 * 0x003) == 0xF00, "mask 0: TKR cleared, no accept");
    check(reg(0x03C) == 0 && (reg(0x0F0) & 0x400) == 0, "mask 0: nothing counted, no interrupt");
    accept = menu_scenario(0, 7);
    check(accept < 0 && reg(0x1800 + 4 * 0x003) == 0xF00 && reg(0x03C) == 0, "mask 7 acts as mask 0");
    for (unsigned copies = 1; copies < 7; copies++) {
        int two = copies == 3 || copies == 5 || copies == 6;
        char label[96];

        accept = menu_scenario(copies == 6, copies);
        snprintf(label, sizeof label, "%s build, mask %u: %s", copies == 6 ? "small" : "large", copies,
                 two ? "word flipped, no accept, as mask 0" : "word kept, accepted on tick 140");
        check(two ? accept < 0 && reg(0x1800 + 4 * 0x003) == 0xF00 : accept == 140 && reg(0x1800 + 4 * 0x003) == 0xF01,
              label);
        snprintf(label, sizeof label, "mask %u: one rise of the menu unit's active flag, counted once", copies);
        check(reg(0x03C) == 1 && (reg(0x0F0) & 0x400) != 0, label);
    }

    scenario(0);
    advance(10);
    vt_model_apb_write(0x0F4, 0x400, 0xF);
    advance(50);
    inject(1, 0x003, 3, 0x1);
    advance(56);
    check(reg(0x1800 + 4 * 0x003) == 0xF01, "mask 3: old value up to w = x + 6");
    advance(57);
    check(reg(0x1800 + 4 * 0x003) == 0xF00, "mask 3: flipped value from d = x + 7");
    advance(59);
    check(reg(0x00C) == 0, "mask 3: flag low on d + 1");
    advance(60);
    check(reg(0x00C) == flag && reg(0x03C) == 0, "mask 3: flag of the menu unit, active image, on d + 2");
    advance(61);
    check(reg(0x00C) == 0 && reg(0x03C) == 1, "copies agree again on d + 3, count 1 from d + 3");
    check((reg(0x0F0) & 0x400) == 0 && vt_model_irq() == 0, "IRQ_STATUS[10] clear on d + 3, irq_o low on d + 4");
    advance(62);
    check((reg(0x0F0) & 0x400) != 0 && vt_model_irq() == 3, "IRQ_STATUS[10] set on d + 4, irq_o high on d + 5");
}

static void test_copy_refusals(void)
{
    printf("Copies: refusals and injections without effect\n");
    scenario(0);
    advance(10);
    check(inject(1, 0x100, 1, 0x1) == 1, "copy mask into a table word refused");
    check(inject(2, 0x180, 6, 0x1) == 1, "copy mask into a map word refused");
    advance(11);
    check(reg(0x038) == 0, "refused starts leave INJ_CTRL as it was");
    check(vt_model_apb_write(0x038, 7u << 16 | 1u << 12 | 0x100, 0xF) == 0, "but a write without start is taken");
    advance(12);
    check(reg(0x038) == 0x00071100u, "and reads back");
    check(inject(1, 0x100, 0, 0x1) == 0, "mask 0 into a table word starts as in release 1.2");
    advance(20);
    check(reg(0x1800 + 4 * 0x100) == 0x00010000u, "and flips the stored word");

    check(inject(0, 0x0F0, 1, 0xFFFFFFFFu) == 0, "copy mask into a hole starts");
    advance(30);
    check(inject(0, 0x001, 2, 0xFFFFFC00u) == 0, "an injection of undefined bits only starts");
    advance(40);
    check(reg(0x03C) == 0 && reg(0x00C) == 0 && reg(0x1000 + 4 * 0x001) == 0,
          "neither changes a word nor counts");
    check(vt_model_apb_write(0x00C, 1, 0xF) == 1 && vt_model_apb_write(0x03C, 1, 0xF) == 1,
          "writes to CFG_UPSET_FLAGS and CFG_UPSETS get pslverr");
}

/*
 * Stage shield word 0x002 as 5 with its CRC and arm on tick w, so the walk
 * starts on w + 2. Returns w.
 */
static long long walk_scenario(int small)
{
    struct change shield = { 0x002, 5 };
    uint8_t image[4 * 512];
    unsigned n = image_bytes(small, &shield, 1, image);
    long long w = 40;

    scenario(small);
    advance(10);
    vt_model_apb_write(0x0F4, 0x3, 0xF);
    vt_model_apb_write(0x1000 + 4 * 0x002, 5, 0xF);
    advance(12);
    vt_model_apb_write(0x018, crc_by_table(image, n), 0xF);
    advance(w);
    vt_model_apb_write(0x010, 1, 0xF);
    return w;
}

/* Status on w + N + 8 and on the tick after, the CRC, and the arm-done bit */
static void walk_result(const char *what, long long w, int small, int delay)
{
    long long words = small ? 188 : 321;
    uint8_t image[4 * 512];
    struct change shield = { 0x002, 5 };
    unsigned n = image_bytes(small, &shield, 1, image);
    char label[160];

    advance(w + words + 8 + delay);
    snprintf(label, sizeof label, "%s: still arming on w + N + %lld", what, 7 + (long long)delay);
    check((reg(0x020) & 0x83) == 0x82, label);
    advance(w + words + 9 + delay);
    snprintf(label, sizeof label, "%s: armed on w + N + %lld, last CRC that of the image", what, 8 + (long long)delay);
    check((reg(0x020) & 0xF83) == 0x81 && reg(0x024) == crc_by_table(image, n), label);
    advance(w + words + 12 + delay);
    snprintf(label, sizeof label, "%s: arm-done bit only, irq_o high, staging word 0x002 still 5", what);
    check((reg(0x0F0) & 0x3) == 0x1 && vt_model_irq() == 3 && vt_model_image_word(0, 0x002) == 5, label);
    check(vt_model_error()[0] == 0, "no model message");
}

static void test_walk_accesses(void)
{
    long long w, walk_ticks[4] = { 1, 2, 40, 321 - 5 };
    char label[96];

    printf("Image accesses during an arm walk\n");

    /* a staging write with its access phase on walk tick k is answered on w + k + 2 */
    for (int i = 0; i < 4; i++) {
        w = walk_scenario(0);
        advance(w + walk_ticks[i] + 2);
        snprintf(label, sizeof label, "write refused for the lock on walk tick %lld gets pslverr", walk_ticks[i]);
        check(vt_model_apb_write(0x1000 + 4 * 0x001, 0x3FF, 0xF) == 1 && vt_model_lock_refusal(0x1000 + 4 * 0x001, 0xF),
              label);
        snprintf(label, sizeof label, "refused write on walk tick %lld", walk_ticks[i]);
        walk_result(label, w, 0, 1);
    }

    w = walk_scenario(1);
    advance(w + 188 - 5 + 2);
    check(vt_model_apb_write(0x1000, 0, 0xF) == 1, "small build: write refused for the lock on walk tick N - 5");
    walk_result("small build, refused write on walk tick N - 5", w, 1, 1);

    /* refused without a wait state, so nothing reaches the bus */
    w = walk_scenario(0);
    advance(w + 3);
    check(vt_model_apb_write(0x1800 + 4 * 0x001, 1, 0xF) == 1, "write to the active window refused");
    advance(w + 6);
    check(vt_model_apb_write(0x2000 + 4 * 0x001, 1, 0xF) == 1, "write to the last-good window refused");
    advance(w + 9);
    check(vt_model_apb_write(0x1000 + 4 * 0x00F, 1, 0xF) == 1, "write to a staging hole refused");
    advance(w + 12);
    check(vt_model_apb_write(0x1000 + 4 * 0x001, 1, 0x7) == 1, "staging write with a partial strobe refused");
    walk_result("refusals without a wait state", w, 0, 0);

    /* an image read takes the bus */
    w = walk_scenario(0);
    advance(w + 42);
    check(reg(0x1000 + 4 * 0x002) == 5, "staging read during the walk");
    walk_result("image read on walk tick 40", w, 0, 1);
}

/* Injection starts around the arm's command tick w + 1, the access of each on the tick after its setup */
static void test_inject_arm_tick(void)
{
    long long w;

    printf("Injection starts around an arm's command tick\n");
    w = walk_scenario(0);
    advance(w + 2);
    vt_model_apb_write(0x030, 0x3, 0xF);
    check(vt_model_apb_write(0x038, 0x80000000u | 0x001, 0xF) == 1, "start set up on the command tick refused");
    advance(w + 3);
    check(reg(0x038) == 0, "and leaves INJ_CTRL as it was");
    walk_result("start set up on the command tick", w, 0, 0);
    check(vt_model_image_word(0, 0x001) == 0, "staging word 0x001 unchanged");

    w = walk_scenario(1);
    advance(w + 2);
    check(vt_model_apb_write(0x038, 0x80000000u | 0x180, 0xF) == 1, "small build: start into a map word refused");
    walk_result("small build, start set up on the command tick", w, 1, 0);

    w = walk_scenario(0);
    advance(w + 3);
    check(vt_model_apb_write(0x038, 0x80000000u | 0x001, 0xF) == 1, "start set up on the tick after refused");
    walk_result("start set up on the tick after the command tick", w, 0, 0);

    /* the latest start before the arm that the register block allows makes the arm busy */
    scenario(0);
    w = 40;
    advance(w - 2);
    vt_model_apb_write(0x030, 0x3, 0xF);
    check(vt_model_apb_write(0x038, 0x80000000u | 0x001, 0xF) == 0, "start with its access on w - 2 taken");
    advance(w);
    vt_model_apb_write(0x010, 1, 0xF);
    advance(w + 3);
    check(((reg(0x020) >> 8) & 0xF) == 6 && (reg(0x020) & 0x82) == 0, "so the arm on w is refused as busy");
    advance(w + 4);
    check(vt_model_image_word(0, 0x001) == 0, "the injection's word is still 0 on w + 4");
    advance(w + 5);
    check(vt_model_image_word(0, 0x001) == 3 && vt_model_error()[0] == 0, "and flipped from w + 5");

    /* a start set up on the write tick x + 6 of a running injection, and on x + 7 */
    scenario(0);
    advance(20);
    check(inject(0, 0x001, 0, 0x3) == 0, "start with its access on x = 20 taken");
    advance(27);
    check(inject(0, 0x002, 0, 0x3) == 1, "a second start set up on x + 6 refused");
    advance(28);
    check(inject(0, 0x002, 0, 0x3) == 0, "one set up on x + 7 taken");

    /* staging still locked on a disarm's command tick */
    w = walk_scenario(0);
    advance(w + 20);
    vt_model_apb_write(0x010, 2, 0xF);
    advance(w + 22);
    check(inject(0, 0x001, 0, 0x3) == 1, "start set up on the command tick of a disarm on w + 20 refused");
    advance(w + 23);
    check(inject(0, 0x001, 0, 0x3) == 0 && vt_model_error()[0] == 0, "one set up on the tick after taken");
}

/* Step an idle model, past the scenario's tick limit */
static void idle(int ticks)
{
    static svBitVecVal quiet[LINE_WORDS];

    for (int i = 0; i < ticks; i++)
        vt_model_step(quiet, 0, 0, 0, 0);
}

static void test_copy_saturation(void)
{
    int counted = 1;

    printf("Copies: saturating count\n");
    scenario(1);
    idle(10);
    vt_model_apb_write(0x030, 0x1, 0xF);
    for (unsigned i = 0; i < 65534; i++) {
        idle(8);
        vt_model_apb_write(0x038, 0x80000000u | 1u << 16 | 0x002, 0xF);
        if (i == 1000) {
            idle(12);
            counted = reg(0x03C) == 1001;
        }
    }
    idle(12);
    check(counted && reg(0x03C) == 65534, "one count for each of 65,534 one-copy injections");
    vt_model_apb_write(0x038, 0x80000000u | 1u << 16 | 0x002, 0xF);
    idle(8);
    vt_model_apb_write(0x038, 0x80000000u | 2u << 16 | 0x002, 0xF);
    idle(12);
    check(reg(0x03C) == 65535, "count saturates at 65,535");
    vt_model_apb_write(0x0F0, 0x400, 0xF);
    idle(2);
    check((reg(0x0F0) & 0x400) == 0, "interrupt cleared");
    vt_model_apb_write(0x038, 0x80000000u | 4u << 16 | 0x002, 0xF);
    idle(11);
    check((reg(0x0F0) & 0x400) == 0, "not set before d + 4");
    idle(1);
    check((reg(0x0F0) & 0x400) != 0 && reg(0x03C) == 65535, "a rise while saturated still interrupts on d + 4");
    check(vt_model_error()[0] == 0, "no model message over 65,537 injections");
}

/*
 * Channel 5 has two edges in the interval of the strobe on 63, above a
 * threshold of 1, so the run enabled on 70 proposes it in staging mask
 * word 0x040. An injection into that word on 75 lands inside the run.
 */
static void detect_scenario(unsigned copies)
{
    scenario(0);
    pulse(5, 20, 20);
    pulse(5, 30, 30);
    pps_tick = 60;
    advance(40);
    vt_model_apb_write(0x110, 1, 0xF);
    advance(70);
    vt_model_apb_write(0x100, 1, 0xF);
    advance(75);
    inject(0, 0x040, copies, 0xA0);
    advance(400);
}

static void test_copy_detector(void)
{
    unsigned word = 0x1000 + 4 * 0x040;

    printf("Copies: a noisy-channel proposal around an injection\n");
    detect_scenario(1);
    check(reg(0x104) == 1, "the run proposes channel 5");
    check(may_read(word, 0xA0) == 0 && may_read(word, 0x80) == 0, "one copy: the proposal never takes the flip");
    check(may_read(word, 0x20) == 1, "and writes the word it read with its bit");
    check(reg(0x03C) == 1, "the disagreement is counted");

    for (unsigned copies = 3; copies <= 7; copies += 4) {
        char label[96];

        detect_scenario(copies);
        snprintf(label, sizeof label, "mask %u: the proposal takes the injected word, or the flip comes after it",
                 copies);
        check(may_read(word, 0xA0) == 1 && may_read(word, 0x80) == 1, label);
        check(may_read(word, 0x20) == 0 && may_read(word, 0x00) == 0, "never the word without the injection");
    }
    check(vt_model_error()[0] == 0, "no model message");
}

/* ---------------------------------------------------------------- injections into active words in flight */

/*
 * Tower 0 captured on tick 100 (a = 100, T = 112, A = 140) and one
 * injection with copy mask 0 into an active word, started on access
 * tick x, so it writes on x + 6. Returns the first accept.
 */
static long long inflight_run(long long x, unsigned address, uint32_t data)
{
    scenario(0);
    collect = 1;
    tower_pulse(0, 100, 100);
    advance(x);
    inject(1, address, 0, data);
    return first_accept(0, 300);
}

/* Prescaler of engine 0 at N = 3 with two selections counted, then N changed by flip on tick 650 */
static long long prescale_run(uint32_t flip)
{
    struct change engine0 = { 0x030, 0x3 };

    scenario(0);
    for (int k = 0; k < 5; k++)
        tower_pulse(0, 500 + 100 * k, 500 + 100 * k);
    commit(0, &engine0, 1, 0);
    advance(650);
    inject(1, 0x030, 0, flip);
    return first_accept(415, 1100);
}

static void test_inflight(void)
{
    long long accept;

    printf("Injections into active words with a request in flight\n");
    check(inflight_run(104, 0x003, 0x1) < 0, "request mask cleared on w = a + 10: no request");
    check(inflight_run(105, 0x003, 0x1) == 140, "cleared on w = a + 11: the request is formed on T");

    check(inflight_run(107, 0x030, 1u << 20) < 0, "engine 0 inhibited on w = T + 1: rejected");
    check(inflight_run(108, 0x030, 1u << 20) == 140, "inhibited on w = T + 2: accepted");
    accept = inflight_run(107, 0x030, 5u << 16);
    check(accept == 140 && ((beat2_at[140] >> 16) & 0xFFFF) == 960, "readout mode changed on w = T + 1: accepted");
    check(inflight_run(108, 0x030, 5u << 16) == 140, "and on w = T + 2");

    accept = inflight_run(125, 0x005, 1u << 5);
    check(accept == 140 && read_at[140] == 0xFFDF, "tower 5 disabled on w = T + 19: not read");
    accept = inflight_run(126, 0x005, 1u << 5);
    check(accept == 140 && read_at[140] == 0xFFFF && ((beat2_at[140] >> 16) & 0xFFFF) == 960,
          "disabled on w = T + 20: still read on A");

    accept = inflight_run(127, 0x000, 0x100);
    check(accept == 140 && ((beat2_at[140] >> 16) & 0xFFFF) == 704, "L from 960 to 704 on w = T + 21: L(A) 704");
    accept = inflight_run(128, 0x000, 0x100);
    check(accept == 140 && ((beat2_at[140] >> 16) & 0xFFFF) == 960, "on w = T + 22: L(A) 960");
    accept = inflight_run(127, 0x000, 0x00100000u);
    check(accept == 140 && ((beat2_at[140] >> 16) & 0xFFFF) == 976, "Lt from 0 to 1 on w = T + 21: L(A) 976");
    accept = inflight_run(128, 0x000, 0x00100000u);
    check(accept == 140 && ((beat2_at[140] >> 16) & 0xFFFF) == 960, "on w = T + 22: L(A) 960");

    /* delays of tower 0's first six channels from 0 to 4: u(100) takes the new delay when w <= 101 */
    check(inflight_run(95, 0x080, 0x00444444u) == 144, "delay 0 to 4 on w = a + 1: the pulse is read on a + 4");
    check(inflight_run(96, 0x080, 0x00444444u) == 140, "on w = a + 2: u(a) keeps the old delay");

    accept = prescale_run(0x2);
    check(accept < 0, "N from 3 to 1 with the count at 2: the next three selections do not pass");
    accept = prescale_run(0x1);
    check(accept == 740, "N from 3 to 2 with the count at 2: the third selection passes");
    check(vt_model_error()[0] == 0, "no model message");
}

/* Word 0x001 injected on access tick 100 (written on 106), then changed 32 times more, once every 10 ticks */
static void test_word_history(void)
{
    uint32_t word = 0;
    int errors = 0;

    printf("Active word history\n");
    scenario(0);
    advance(100);
    inject(1, 0x001, 0, 0x1);
    advance(120);
    check(vt_model_active_word_at(0x001, 106) == 0 && vt_model_active_word_at(0x001, 107) == 1,
          "pre-window written on 106: the old word on 106, the new one from 107");
    check(vt_model_active_word_at(0x000, 50) == 0x000F03C0u, "readout word of an earlier tick");
    check(vt_model_error()[0] == 0, "no model message for ticks the history keeps");

    for (int k = 0; k < 32; k++) {
        inject(1, 0x001, 0, 0x2);
        advance(now + 10);
    }
    word = vt_model_image_word(1, 0x001);
    check(word == 1, "32 flips of bit 1 leave the word as it was");
    check(vt_model_active_word_at(0x001, now - 31) == (word ^ 0x2) && vt_model_active_word_at(0x001, now) == word,
          "the last 32 ticks are kept");
    check(vt_model_error()[0] == 0, "no model message for the last 32 ticks");

    /* ask for what the history cannot give */
    check(vt_model_active_word_at(0x001, 106) == 0, "a tick older than the history reads 0");
    while (vt_model_error()[0])
        errors++;
    check(errors == 1, "and is a model error");
    vt_model_active_word_at(0x100, now);
    vt_model_active_word_at(0x0F0, now);
    vt_model_active_word_at(0x001, now + 1);
    errors = 0;
    while (vt_model_error()[0])
        errors++;
    check(errors == 3, "a table word, a hole and a later tick are model errors");
}

/* ---------------------------------------------------------------- track-direction filter */

static void test_filter_image(void)
{
    unsigned value;

    printf("Filter image words\n");
    for (int small = 0; small < 2; small++) {
        int classes = small ? 2 : 9, defaults_ok = 1;
        char label[96];

        scenario(small);
        advance(2);
        check(reg(0x008) == 0x00000107u, small ? "small build: VERSION reads release 1.7" : "VERSION reads release 1.7");
        for (unsigned window = 0x1000; window <= 0x2000; window += 0x800) {
            defaults_ok &= reg(window + 4 * 0x004) == 0;
            for (int k = 0; k < classes; k++)
                defaults_ok &= reg(window + 4 * (0x006 + (unsigned)k)) == 0x00000F00u;
            defaults_ok &= reg(window + 4 * (0x006 + (unsigned)classes)) == 0;
        }
        snprintf(label, sizeof label, "%s build: filter word 0, limits 0x00000F00 at 0x006 to 0x%03X in every image",
                 small ? "small" : "large", 0x005 + classes);
        check(defaults_ok, label);

        check(vt_model_apb_write(0x1000 + 4 * 0x004, 0xFFFFFFFFu, 0xF) == 0 && reg(0x1000 + 4 * 0x004) == 0x000FFFFFu,
              "filter word keeps [19:0]");
        check(vt_model_apb_write(0x1000 + 4 * (0x005 + (unsigned)classes), 0xFFFFFFFFu, 0xF) == 0 &&
                  reg(0x1000 + 4 * (0x005 + (unsigned)classes)) == 0x00000F0Fu,
              "last limit word keeps [11:8] and [3:0]");
        check(vt_model_apb_write(0x1000 + 4 * 0x03F, 0x01FFFFFFu, 0xF) == 0 && reg(0x1000 + 4 * 0x03F) == 0x01FFFFFFu,
              "engine word keeps the filter mask in [24:21]");
        check(vt_model_apb_write(0x1000 + 4 * (0x006 + (unsigned)classes), 1, 0xF) == 1,
              "the word after the limits is a hole");
        vt_model_apb_read(0x1800 + 4 * 0x004, &value);
        check(value == 0, "active filter word unchanged by the staging write");
    }
}

static void test_distance(void)
{
    static const int large[][3] = { { 0, 1, 0 },  { 0, 4, 0 },  { 0, 5, 1 },   { 4, 1, 1 },  { 0, 2, 2 },
                                    { 0, 6, 3 },  { 0, 10, 4 }, { 0, 3, 5 },   { 0, 7, 6 },  { 13, 2, 6 },
                                    { 0, 11, 7 }, { 0, 15, 8 }, { 3, 12, 8 },  { 5, 15, 4 }, { 9, 14, 1 } };
    static const int small[][3] = { { 0, 1, 0 }, { 0, 2, 0 }, { 2, 3, 0 }, { 0, 3, 1 }, { 1, 2, 1 } };
    int ok = 1, symmetric = 1, top = 0;

    printf("Distance classes\n");
    vt_model_init(0);
    for (unsigned i = 0; i < sizeof large / sizeof large[0]; i++)
        ok &= vt_model_distance_class(large[i][0], large[i][1]) == large[i][2];
    for (int i = 0; i < 16; i++)
        for (int j = 0; j < 16; j++)
            if (i != j) {
                symmetric &= vt_model_distance_class(i, j) == vt_model_distance_class(j, i);
                if (vt_model_distance_class(i, j) > top)
                    top = vt_model_distance_class(i, j);
            }
    check(ok, "large build: 15 tower pairs on the 4-column grid");
    check(symmetric && top == 8 && vt_model_distance_class(6, 6) < 0, "large build: symmetric, classes 0 to 8");

    vt_model_init(1);
    ok = 1;
    top = 0;
    for (unsigned i = 0; i < sizeof small / sizeof small[0]; i++)
        ok &= vt_model_distance_class(small[i][0], small[i][1]) == small[i][2];
    for (int i = 0; i < 4; i++)
        for (int j = 0; j < 4; j++)
            if (i != j && vt_model_distance_class(i, j) > top)
                top = vt_model_distance_class(i, j);
    check(ok && top == 1, "small build: 5 tower pairs on the 2-column grid, classes 0 and 1");
}

/* First pair p of tower t as a first-pair vector */
static uint64_t fp(int tower, unsigned pair)
{
    return (uint64_t)pair << (4 * tower);
}

static void test_set_class(void)
{
    uint32_t limits[9];

    printf("Filter class of tower sets\n");
    vt_model_init(0);
    for (int k = 0; k < 9; k++)
        limits[k] = 0x00000F00u;
    check(vt_model_filter_class(0, 0, limits) == 0, "empty set: no track");
    check(vt_model_filter_class(1u << 7, fp(7, 9), limits) == 1, "tower 7 alone: single tower");
    check(vt_model_filter_class(1u << 0 | 1u << 15, fp(15, 11), limits) == 2,
          "towers 0 and 15, pairs 0 and 11, default limits: aligned");

    limits[0] = 0x00000303u;
    check(vt_model_filter_class(0x3, fp(0, 2) | fp(1, 5), limits) == 2, "class 0 limits 3 to 3, dl 3: aligned");
    limits[0] = 0x00000604u;
    check(vt_model_filter_class(0x3, fp(0, 2) | fp(1, 5), limits) == 3, "limits 4 to 6, dl 3: crossed");
    limits[0] = 0x00000200u;
    check(vt_model_filter_class(0x3, fp(0, 5) | fp(1, 2), limits) == 3, "limits 0 to 2, dl 3 either way: crossed");
    limits[0] = 0x00000F00u;

    limits[1] = 0x00000203u;
    check(vt_model_filter_class(1u << 0 | 1u << 5, fp(0, 4) | fp(5, 4), limits) == 3 &&
              vt_model_filter_class(1u << 0 | 1u << 5, fp(0, 4) | fp(5, 6), limits) == 3 &&
              vt_model_filter_class(1u << 0 | 1u << 5, fp(0, 4) | fp(5, 7), limits) == 3,
          "class 1 min 3 > max 2: crossed for dl 0, 2 and 3");
    check(vt_model_filter_class(1u << 0 | 1u << 4, fp(0, 4) | fp(4, 4), limits) == 2,
          "towers 0 and 4 are class 0, still aligned");
    limits[1] = 0x00000F00u;

    limits[0] = 0x00000100u;
    limits[2] = 0x00000100u;
    check(vt_model_filter_class(0x7, fp(1, 1) | fp(2, 2), limits) == 3,
          "towers 0, 1, 2 on pairs 0, 1, 2: class 2 pair with dl 2 crossed");
    limits[2] = 0x00000202u;
    check(vt_model_filter_class(0x7, fp(1, 1) | fp(2, 2), limits) == 2, "with class 2 limits 2 to 2: aligned");

    vt_model_init(1);
    limits[0] = 0x00000F00u;
    limits[1] = 0x00000203u;
    check(vt_model_filter_class(0x9, 0, limits) == 3, "small build: towers 0 and 3 in class 1 with min > max");
    check(vt_model_filter_class(0x3, fp(1, 5), limits) == 2 && vt_model_filter_class(0x5, 0, limits) == 2,
          "small build: towers 0 and 1, 0 and 2 in class 0, aligned");
    check(vt_model_filter_class(0x10, 0, limits) == 0, "small build: tower bits past tower 3 ignored");
}

/* Pairs p to p + 2 of a tower, both planes */
static void tower_pairs(int tower, int pair, long long first, long long last)
{
    for (int p = pair; p < pair + 3; p++)
        for (int q = 0; q < 2; q++)
            pulse((tower * pairs_per_tower + p) * 2 + q, first, last);
}

/* Record of the next accept, popped once its window has closed */
static int next_record(long long due, svBitVecVal *record)
{
    svBitVecVal beat0[2], beat1[2], beat2[2];

    advance(due);
    vt_model_pop_msg(beat0, beat1, beat2);
    return vt_model_pop_rec(record);
}

/* Accept ticks from..to - 1 into list */
static int accepts_in(long long from, long long to, long long *list, int size)
{
    int count = 0;

    advance(to);
    for (long long t = from; t < to; t++)
        if (accepted[t] && count < size)
            list[count++] = t;
    return count;
}

static void test_span(void)
{
    struct change span4[] = { { 0x004, 4u << 16 }, { 0x007, 0x00000100u } };
    svBitVecVal record[16];

    printf("Tower set over the settle span\n");

    /* tower 5 rising inside the span, on its last tick and after it */
    for (int late = 3; late <= 5; late++) {
        char label[96];

        scenario(0);
        tower_pairs(0, 0, 500, 500);
        tower_pairs(5, 2, 500 + late, 500 + late);
        commit(0, span4, 2, 0);
        check(first_accept(416, 600) == 540, "request on aligned tick 500 accepted on 540");
        snprintf(label, sizeof label, "C = 4, tower 5 rising on a + %d: class %d", late, late <= 4 ? 3 : 1);
        check(next_record(1500, record) == 1 && record[14] == (0xFFFFu | 960u << 16) &&
                  record[15] == ((late <= 4 ? 3u : 1u) | LINK_DOWN_HIGH),
              label);
    }

    /* first pair of the first triggering tick, not of a later one */
    scenario(0);
    tower_pairs(0, 0, 500, 500);
    tower_pairs(5, 2, 502, 502);
    tower_pairs(5, 0, 503, 503);
    commit(0, span4, 2, 0);
    check(next_record(1500, record) == 1 && record[15] == (3 | LINK_DOWN_HIGH), "tower 5 on pair 2 from a + 2, pair 0 from a + 3: crossed");

    scenario(0);
    tower_pairs(0, 0, 500, 500);
    tower_pairs(5, 0, 502, 502);
    commit(0, span4, 2, 0);
    check(next_record(1500, record) == 1 && record[15] == (2 | LINK_DOWN_HIGH), "tower 5 on pair 0 from a + 2: aligned");

    /* a removed request opens no window, and the late tower's own set keeps the first tower while it triggers */
    struct change removal[] = { { 0x004, 4u << 16 }, { 0x007, 0x00000100u }, { 0x010, 0x001FF204u },
                                { 0x030, 0x8u << 21 } };
    long long list[8];

    scenario(0);
    tower_pairs(0, 0, 500, 500);
    tower_pairs(5, 2, 504, 504);
    pps_tick = 600;
    commit(0, removal, 4, 0);
    check(accepts_in(416, 700, list, 8) == 1 && list[0] == 544,
          "S = 4: crossed request of 500 removed, tower 5 alone on 504 accepted on 544");
    check(vt_model_counter(0, 10) == 1 && vt_model_counter(0, 7) == 0, "filtered 1, lost window 0");
    check(next_record(544 + 960, record) == 1 && record[15] == (1 | LINK_DOWN_HIGH), "its record carries class 1");

    scenario(0);
    tower_pairs(0, 0, 500, 500);
    tower_pairs(5, 2, 503, 503);
    pps_tick = 600;
    commit(0, removal, 4, 0);
    check(accepts_in(416, 700, list, 8) == 0 && vt_model_counter(0, 10) == 2,
          "tower 5 on 503 still meets tower 0: both removed, filtered 2");

    /* empty set from a CAL_LO request, sampled to show its class */
    struct change cal[] = { { 0x003, 0x00000F05u }, { 0x004, 1 }, { 0x030, 0x1u << 21 } };
    scenario(0);
    pulse(576, 500, 500);
    commit(0, cal, 3, 0);
    check(first_accept(416, 600) == 540, "CAL_LO request accepted on 540");
    check(next_record(1500, record) == 1 && record[14] == (0xFFFFu | 960u << 16) && record[15] == (4 | LINK_DOWN_HIGH),
          "class 0 with the sample flag");

    /* small build, limits in word 0x007 */
    struct change small_limit = { 0x007, 0x00000203u };
    scenario(1);
    tower_pulse(0, 500, 500);
    tower_pulse(3, 500, 500);
    commit(1, &small_limit, 1, 0);
    check(next_record(1500, record) == 1 && record[15] == (3 | LINK_DOWN_HIGH), "small build: towers 0 and 3 crossed by min > max");
    scenario(1);
    tower_pulse(0, 500, 500);
    tower_pulse(1, 500, 500);
    commit(1, &small_limit, 1, 0);
    check(next_record(1500, record) == 1 && record[15] == (2 | LINK_DOWN_HIGH), "small build: towers 0 and 1 aligned");
}

/* Single tower 0 requests on the given capture ticks, L = 64, engine 0 gating class 1 with sample value M */
static void sample_scenario(unsigned m_value, const long long *ticks, int count)
{
    struct change gate[] = { { 0x000, 0x000F0040u }, { 0x004, m_value }, { 0x030, 0x2u << 21 } };

    scenario(0);
    for (int i = 0; i < count; i++)
        tower_pulse(0, ticks[i], ticks[i]);
    commit(0, gate, 3, 0);
}

static void test_sample(void)
{
    static const long long nine[] = { 500, 600, 700, 800, 900, 1000, 1100, 1200, 1300 };
    svBitVecVal record[16];
    long long list[16];
    int count, flags_ok = 1;

    printf("Gate and sample count\n");

    sample_scenario(3, nine, 9);
    pps_tick = 1400;
    count = accepts_in(416, 1410, list, 16);
    check(count == 3 && list[0] == 740 && list[1] == 1040 && list[2] == 1340, "M = 3: the third, sixth and ninth hits");
    check(vt_model_counter(0, 10) == 6 && vt_model_counter(0, 7) == 0, "filtered 6, lost 0 in the strobe of 1403");
    check(reg(0x060 + 4 * 10) == 6, "SNAP_LAST word 10 reads 6");
    for (int i = 0; i < 3; i++)
        flags_ok &= next_record(list[i] + 64, record) == 1 && record[14] == (0xFFFFu | 64u << 16) && record[15] == (5 | LINK_DOWN_HIGH);
    check(flags_ok, "each record: class 1 with the sample flag");
    pps_tick = 1500;
    advance(1510);
    check(reg(0x0A0 + 4 * 10) == 6 && reg(0x060 + 4 * 10) == 0, "next strobe: SNAP_PREV word 10 is 6, SNAP_LAST 0");

    sample_scenario(0, nine, 3);
    check(accepts_in(416, 800, list, 16) == 0, "M = 0: every hit removed");
    sample_scenario(1, nine, 3);
    count = accepts_in(416, 800, list, 16);
    flags_ok = count == 3;
    for (int i = 0; i < count; i++)
        flags_ok &= next_record(list[i] + 64, record) == 1 && record[15] == (5 | LINK_DOWN_HIGH);
    check(flags_ok && list[0] == 540 && list[2] == 740, "M = 1: every hit sampled");

    /* a class 2 request is no hit and leaves the count alone */
    struct change gate3[] = { { 0x000, 0x000F0040u }, { 0x004, 3 }, { 0x030, 0x2u << 21 } };
    scenario(0);
    tower_pulse(0, 500, 500);
    tower_pulse(0, 600, 600);
    tower_pulse(5, 600, 600);
    tower_pulse(0, 700, 700);
    tower_pulse(0, 800, 800);
    commit(0, gate3, 3, 0);
    count = accepts_in(416, 900, list, 16);
    check(count == 2 && list[0] == 640 && list[1] == 840, "M = 3 with a two-tower request: it passes, third hit on 800");
    check(next_record(640 + 64, record) == 1 && record[15] == (2 | LINK_DOWN_HIGH) && next_record(840 + 64, record) == 1 &&
              record[15] == (5 | LINK_DOWN_HIGH),
          "records: class 2 without the flag, class 1 with it");

    /* the count restarts at a switch */
    scenario(0);
    tower_pulse(0, 500, 500);
    tower_pulse(0, 600, 600);
    for (int i = 0; i < 3; i++)
        tower_pulse(0, 1500 + 100 * i, 1500 + 100 * i);
    commit(0, gate3, 3, 0);
    check(commit_from(1000, 0, gate3, 3, 0) == 1415 && (reg(0x020) >> 16) == 2, "second commit on decision tick 1415");
    count = accepts_in(416, 1800, list, 16);
    check(count == 1 && list[0] == 1740, "two hits before it, then the third after it is sampled");

    /* a sampled hit may still be lost, and a removed one in a window is only filtered */
    struct change gate2[] = { { 0x000, 0x000F0040u }, { 0x001, 110 }, { 0x004, 2 }, { 0x030, 0x2u << 21 } };
    scenario(0);
    tower_pulse(0, 500, 500);
    tower_pulse(5, 500, 500);
    tower_pulse(0, 520, 520);
    tower_pulse(0, 540, 540);
    tower_pulse(0, 600, 600);
    tower_pulse(0, 700, 700);
    pps_tick = 760;
    commit(0, gate2, 4, 0);
    count = accepts_in(416, 770, list, 16);
    check(count == 2 && list[0] == 540 && list[1] == 740, "M = 2: hits on 520 and 600 removed, 540 lost, 700 accepted");
    check(vt_model_counter(0, 7) == 1 && vt_model_counter(0, 10) == 2, "lost window 1, filtered 2");
    check(next_record(540 + 64, record) == 1 && ((record[4] >> 27) & 1) && (record[5] >> 16) == 2 &&
              !((record[4] >> 26) & 1),
          "removed and lost hits in the window are both pile-up requests");
    check(next_record(740 + 64, record) == 1 && ((record[4] >> 26) & 1) && record[15] == (5 | LINK_DOWN_HIGH),
          "P = 110: pre flag from the removed request on 600");
}

/* ---------------------------------------------------------------- partial readout */

/* Readout word with window length L and per-tower increment Lt, every busy line enabled */
static uint32_t readout_word(unsigned length, unsigned step)
{
    return step << 20 | 0xFu << 16 | length;
}

/* One request from a tower set, captured on tick 500 and accepted on 540, after a commit */
static void readout_scenario(int small, unsigned towers, const struct change *changes, int count)
{
    scenario(small);
    collect = 1;
    for (int t = 0; t < (small ? 4 : 16); t++)
        if ((towers >> t) & 1)
            tower_pulse(t, 500, 500);
    commit(small, changes, count, 0);
}

/* Check the accept on 540: tower_read_o, beat 2, record beat 7 and the record on A + L(A) */
static void check_readout(const char *what, unsigned towers, unsigned length, unsigned filter, int sampled)
{
    uint64_t beat2 = towers | (uint64_t)length << 16 | (uint64_t)filter << 32 | (uint64_t)sampled << 34 | LINK_DOWN;
    long long accept = 540;
    char label[128];
    int ok;

    advance(accept + length + 1);
    ok = accepted[accept] && read_at[accept] == towers && beat2_at[accept] == beat2 && beat7_at[accept] == beat2 &&
         record_at[accept] == accept + length;
    snprintf(label, sizeof label, "%s: towers 0x%04X, L(A) %u", what, towers, length);
    check(ok, label);
    if (!ok)
        printf("    seen: accept %d, towers 0x%04X, beat 2 0x%09llX, beat 7 0x%09llX, record on %lld\n",
               accepted[accept], read_at[accept], (unsigned long long)beat2_at[accept],
               (unsigned long long)beat7_at[accept], record_at[accept]);
}

static void test_readout_image(void)
{
    printf("Partial readout image words\n");
    for (int small = 0; small < 2; small++) {
        unsigned towers = small ? 0xFu : 0xFFFFu;
        int defaults_ok = 1;
        char label[96];

        scenario(small);
        check(vt_model_tower_read() == 0, small ? "small build: tower_read_o zero after reset" :
                                                  "tower_read_o zero after reset");
        advance(2);
        for (unsigned window = 0x1000; window <= 0x2000; window += 0x800)
            defaults_ok &= reg(window + 4 * 0x000) == 0x000F03C0u && reg(window + 4 * 0x005) == towers &&
                           reg(window + 4 * 0x030) == 0;
        snprintf(label, sizeof label, "%s build: readout word, towers word 0x%04X and scope 0 in every image",
                 small ? "small" : "large", towers);
        check(defaults_ok, label);

        check(vt_model_apb_write(0x1000 + 4 * 0x000, 0xFFFFFFFFu, 0xF) == 0 && reg(0x1000 + 4 * 0x000) == 0xFFFFFFFFu,
              "readout word keeps Lt in [31:20]");
        snprintf(label, sizeof label, "towers word keeps one bit per tower, 0x%04X", towers);
        check(vt_model_apb_write(0x1000 + 4 * 0x005, 0xFFFFFFFFu, 0xF) == 0 && reg(0x1000 + 4 * 0x005) == towers,
              label);
        check(vt_model_apb_write(0x1000 + 4 * 0x03F, 0xFFFFFFFFu, 0xF) == 0 && reg(0x1000 + 4 * 0x03F) == 0x07FFFFFFu,
              "engine word keeps the scope in [26:25]");
    }
}

static void test_readout_scopes(void)
{
    static const struct {
        uint32_t engine;
        unsigned towers, length, sampled;
        const char *what;
    } scopes[] = {
        { 0u << 25, 0xFFFF, 224, 0, "scope 0" },
        { 1u << 25 | 0x4u << 21, 0x0060, 84, 1, "scope 1, sampled" },
        { 2u << 25, 0x0FFF, 184, 0, "scope 2" },
        { 3u << 25, 0x0000, 64, 0, "scope 3" },
    };

    printf("Readout scopes, towers 5 and 6, L = 64, Lt = 10\n");
    for (unsigned i = 0; i < sizeof scopes / sizeof scopes[0]; i++) {
        struct change image[] = { { 0x000, readout_word(64, 10) }, { 0x004, 1 }, { 0x030, scopes[i].engine } };

        readout_scenario(0, 1u << 5 | 1u << 6, image, 3);
        check_readout(scopes[i].what, scopes[i].towers, scopes[i].length, 2, (int)scopes[i].sampled);
    }

    /* a removed request reads nothing */
    struct change removal[] = { { 0x000, readout_word(64, 10) }, { 0x030, 1u << 25 | 0x4u << 21 } };
    readout_scenario(0, 1u << 5 | 1u << 6, removal, 2);
    advance(700);
    check(!accepted[540] && read_at[540] == 0, "M = 0: request removed, tower_read_o stays zero");
}

static void test_neighbours(void)
{
    static const struct {
        int tower;
        unsigned towers;
        const char *what;
    } large[] = {
        { 0, 0x0033, "corner tower 0" },  { 3, 0x00CC, "corner tower 3" },   { 12, 0x3300, "corner tower 12" },
        { 15, 0xCC00, "corner tower 15" }, { 1, 0x0077, "edge tower 1" },     { 4, 0x0333, "edge tower 4" },
        { 11, 0xCCC0, "edge tower 11" },  { 14, 0xEE00, "edge tower 14" },   { 5, 0x0777, "middle tower 5" },
        { 10, 0xEEE0, "middle tower 10" },
    };
    struct change image[] = { { 0x000, readout_word(64, 1) }, { 0x030, 2u << 25 } };

    printf("Neighbour sets under scope 2, L = 64, Lt = 1\n");
    for (unsigned i = 0; i < sizeof large / sizeof large[0]; i++) {
        readout_scenario(0, 1u << large[i].tower, image, 2);
        check_readout(large[i].what, large[i].towers, 64 + (unsigned)__builtin_popcount(large[i].towers), 1, 0);
    }
    for (int tower = 0; tower < 4; tower++) {
        char what[64];

        snprintf(what, sizeof what, "small build: tower %d", tower);
        readout_scenario(1, 1u << tower, image, 2);
        check_readout(what, 0xF, 68, 1, 0);
    }
}

static void test_enables(void)
{
    static const struct {
        unsigned scope, set, towers, length, filter;
        const char *what;
    } cases[] = {
        { 0, 0x0060, 0xFFBF, 214, 2, "scope 0, tower 6 disabled" },
        { 1, 0x0060, 0x0020, 74, 2, "scope 1, set 5 and 6, tower 6 disabled" },
        { 2, 0x0060, 0x0FBF, 174, 2, "scope 2, set 5 and 6, tower 6 disabled" },
        { 1, 0x0040, 0x0000, 64, 1, "scope 1, set of disabled tower 6 reads nothing" },
    };

    printf("Tower enables, L = 64, Lt = 10\n");
    for (unsigned i = 0; i < sizeof cases / sizeof cases[0]; i++) {
        struct change image[] = { { 0x000, readout_word(64, 10) }, { 0x005, 0xFFBF }, { 0x030, cases[i].scope << 25 } };

        readout_scenario(0, cases[i].set, image, 3);
        check_readout(cases[i].what, cases[i].towers, cases[i].length, cases[i].filter, 0);
    }

    struct change small[] = { { 0x000, readout_word(64, 10) }, { 0x005, 0xB }, { 0x030, 2u << 25 } };
    readout_scenario(1, 1u << 0, small, 3);
    check_readout("small build: scope 2 from tower 0, tower 2 disabled", 0xB, 94, 1, 0);
}

static void test_empty_set(void)
{
    static const struct {
        int small;
        unsigned scope, towers, length;
        const char *what;
    } cases[] = {
        { 0, 1, 0x0000, 64, "CAL_LO request, scope 1" },
        { 0, 2, 0x0000, 64, "CAL_LO request, scope 2" },
        { 0, 0, 0xFFFF, 224, "CAL_LO request, scope 0" },
        { 1, 2, 0x0000, 64, "small build: CAL_LO request, scope 2" },
    };

    printf("Empty tower set, L = 64, Lt = 10\n");
    for (unsigned i = 0; i < sizeof cases / sizeof cases[0]; i++) {
        struct change image[] = { { 0x000, readout_word(64, 10) }, { 0x003, 0x00000F05u },
                                  { 0x030, cases[i].scope << 25 } };

        readout_scenario(cases[i].small, 0, image, 3);
        pulse(cases[i].small ? 128 : 576, 500, 500);
        check_readout(cases[i].what, cases[i].towers, cases[i].length, 0, 0);
    }
}

static void test_window_length(void)
{
    static const struct {
        int small;
        uint32_t readout, engine;
        unsigned set, towers, length;
        const char *what;
    } cases[] = {
        { 0, 300, 0, 0x0060, 0xFFFF, 300, "Lt = 0: L(A) is L = 300" },
        { 0, 10 | 5u << 20, 0, 0x0060, 0xFFFF, 144, "L = 10 acts as 64, then 16 towers at Lt = 5" },
        { 0, 100 | 25u << 20, 1u << 25, 0x0060, 0x0060, 150, "L = 100, two towers at Lt = 25" },
        { 0, 64 | 4095u << 20, 1u << 25, 0x0001, 0x0001, 4159, "L = 64, one tower at Lt = 4095" },
        { 1, 65000 | 200u << 20, 0, 0x0001, 0x000F, 65535, "small build: L = 65000, four towers at Lt = 200 saturate" },
    };

    printf("Window length L(A)\n");
    for (unsigned i = 0; i < sizeof cases / sizeof cases[0]; i++) {
        struct change image[] = { { 0x000, cases[i].readout | 0xFu << 16 }, { 0x030, cases[i].engine } };

        readout_scenario(cases[i].small, cases[i].set, image, 2);
        check_readout(cases[i].what, cases[i].towers, cases[i].length, cases[i].set & (cases[i].set - 1) ? 2 : 1, 0);
    }
}

/*
 * Tower 0 alone under scope 1 with L = 64 and Lt = 20, so the accept on
 * 540 has L(A) = 84 and its window ends on 623.
 */
static void test_window_edge(void)
{
    struct change image[] = { { 0x000, readout_word(64, 20) }, { 0x030, 1u << 25 } };
    long long list[8];

    printf("Per-accept window, L = 64, Lt = 20, one tower\n");
    readout_scenario(0, 1u << 0, image, 2);
    tower_pulse(0, 583, 583);
    pulse(384 + 1, 583, 583);
    pulse(384 + 2, 584, 584);
    pps_tick = 700;
    check(accepts_in(416, 710, list, 8) == 1 && list[0] == 540 && beat2_at[540] == (1u | 84u << 16 | 1ull << 32 | LINK_DOWN),
          "accept on 540 with L(A) 84, request on A + L(A) - 1 = 623 lost");
    check(vt_model_counter(0, 7) == 1 && vt_model_counter(0, 3) == 83, "lost window 1, dead window 83 (541 to 623)");
    check(record_at[540] == 624, "record on A + L(A) = 624");
    check(((last_record[4] >> 27) & 1) && (last_record[5] >> 16) == 1, "pile-up in flag and count 1 from tick 623");
    check(last_record[11] == 1u << 1 && last_record[12] == 0, "late tile 1 at accept time 623, tile 2 at 624 not");

    readout_scenario(0, 1u << 0, image, 2);
    tower_pulse(0, 584, 584);
    pps_tick = 700;
    check(accepts_in(416, 710, list, 8) == 2 && list[0] == 540 && list[1] == 624 && read_at[624] == 1,
          "request on A + L(A) = 624 accepted, reading tower 0");
    check(vt_model_counter(0, 7) == 0 && record_at[540] == 624 && !((last_record[4] >> 27) & 1),
          "nothing lost, first record on 624 without pile-up");
}

/* A commit pending from 1415 waits for the window of an accept on 1400 with L(A) = 114 */
static void test_readout_quiet(void)
{
    struct change image[] = { { 0x000, readout_word(64, 50) }, { 0x030, 1u << 25 } };

    printf("Quiet test with L(A)\n");
    scenario(0);
    collect = 1;
    tower_pulse(0, 1360, 1360);
    commit(0, image, 2, 0);
    commit_from(1000, 0, image, 2, 0);
    check(first_accept(1000, 1410) == 1400 && beat2_at[1400] == (1u | 114u << 16 | 1ull << 32 | LINK_DOWN),
          "accept on 1400 with L(A) 114");
    advance(1514);
    check((reg(0x020) & 0x4) && (reg(0x020) >> 16) == 1, "commit still pending on 1513, the window's last tick");
    advance(1515);
    check((reg(0x020) >> 16) == 1, "decision tick 1514 = A + L(A)");
    advance(1516);
    check((reg(0x020) & 0x4) == 0 && (reg(0x020) >> 16) == 2, "epoch 2 from 1515");

    vt_model_reset();
    check(vt_model_tower_read() == 0, "tower_read_o zero after a reset");
    check(stray_reads == 0, "tower_read_o zero on every tick without an accept, in every scenario");
}

/* ---------------------------------------------------------------- calorimeter sum */

enum { EXT_LINE0 = 576, CAL_STATUS = 0x054, CAL_ERRORS = 0x058, CAL_IRQ = 1u << 11 };

/* Register value held on tick t, read by an access on t + 1 */
static unsigned reg_on(long long t, unsigned address)
{
    advance(t + 1);
    return reg(address);
}

static unsigned cal_ctrl(unsigned length, unsigned delay, unsigned stretch, unsigned timeout, unsigned span)
{
    return (length - 1) | delay << 4 | stretch << 8 | timeout << 16 | span << 26;
}

static unsigned menu_word(unsigned request_mask, unsigned low_source, unsigned high_source)
{
    return request_mask | 0xF00u | low_source << 12 | high_source << 14;
}

static void test_cal_image(void)
{
    int defaults_ok = 1;

    printf("Calorimeter image words\n");
    for (int small = 0; small < 2; small++) {
        scenario(small);
        advance(2);
        for (unsigned window = 0x1000; window <= 0x2000; window += 0x800)
            defaults_ok &= reg(window + 4 * 0x014) == 0 && reg(window + 4 * 0x015) == 0x01001000u &&
                           reg(window + 4 * 0x003) == 0x00000F01u;
    }
    check(defaults_ok, "both builds: thresholds 0, sum word 0x01001000, menu 0x00000F01 in every image");

    scenario(0);
    advance(10);
    vt_model_apb_write(0x1000 + 4 * 0x014, 0xFFFFFFFFu, 0xF);
    vt_model_apb_write(0x1000 + 4 * 0x015, 0xFFFFFFFFu, 0xF);
    vt_model_apb_write(0x1000 + 4 * 0x003, 0xFFFFFFFFu, 0xF);
    advance(12);
    check(reg(0x1000 + 4 * 0x014) == 0xFFFFFFFFu, "staging thresholds hold every bit");
    check(reg(0x1000 + 4 * 0x015) == 0xFFFF7FF3u, "staging sum word keeps K - 1, d, S, W and X only");
    check(reg(0x1000 + 4 * 0x003) == 0x0000FFFFu, "staging menu word holds both source fields");

    /* one-copy injection into the active sum word on x = 50: copies differ on d = x + 7 */
    scenario(0);
    advance(50);
    inject(1, 0x015, 1, 0x1);
    advance(59);
    check(reg(0x00C) == 0, "sum unit flag low on d + 1");
    advance(60);
    check(reg(0x00C) == 1u << 30 && reg(0x03C) == 0, "active flag of the sum unit in bit 30 on d + 2");
    advance(61);
    check(reg(0x00C) == 0 && reg(0x03C) == 1 && reg(0x1800 + 4 * 0x015) == 0x01001000u,
          "count 1 on d + 3, the word kept by the vote");
    scenario(0);
    advance(50);
    inject(2, 0x014, 4, 0x1);
    advance(60);
    check(reg(0x00C) == 1u << 31, "last-good threshold word flags bit 31");
    scenario(0);
    advance(50);
    inject(0, 0x014, 2, 0x1);
    advance(60);
    check(reg(0x00C) == 1u << 29, "staging threshold word flags bit 29");
}

/* Link, bad samples and the register and interrupt ticks under the default sum word */
static void test_cal_link(void)
{
    printf("Calorimeter link and registers\n");
    scenario(0);
    advance(10);
    vt_model_apb_write(0x0F4, CAL_IRQ, 0xF);
    capture(20, 100, 0);
    check(reg_on(29, CAL_STATUS) == 0, "CAL_STATUS 0 on tick 29, aligned tick 19");
    check(reg_on(30, CAL_STATUS) == (100u << 16 | 1), "sample on 20: link up, sum 100 on tick 30");
    check(reg_on(283, CAL_ERRORS) == 0, "loss on aligned tick 277 not counted on 283");
    check(reg_on(284, CAL_ERRORS) == 1u << 16, "link loss counted from 284");
    check((reg(0x0F0) & CAL_IRQ) == 0 && vt_model_irq() == 0, "IRQ_STATUS[11] clear on 284, irq_o low on 285");
    check((reg_on(285, 0x0F0) & CAL_IRQ) != 0, "IRQ_STATUS[11] set on 285");
    check(vt_model_irq() == 3, "irq_o high on 286");
    check(reg(CAL_STATUS) == (100u << 16 | 1), "still up on aligned tick 276, W = 256");
    check(reg_on(287, CAL_STATUS) == 0, "down on aligned tick 277: CAL_STATUS 0 on 287");

    /* the first sample after the loss is bad, and the last good sample went with the link */
    capture(300, 800, 1);
    check(reg_on(310, CAL_STATUS) == 1, "bad sample after a loss enters as 0, link up");
    check(reg_on(307, CAL_ERRORS) == (1u << 16 | 1), "bad sample on aligned tick 300 counted from 307");

    scenario(0);
    capture(20, 100, 0);
    capture(24, 500, 1);
    capture(28, 40, 0);
    check(reg_on(30, CAL_ERRORS) == 0 && reg_on(31, CAL_ERRORS) == 1, "bad sample on 24 counted from a + 7 = 31");
    check((reg(0x0F0) & CAL_IRQ) == 0 && (reg_on(32, 0x0F0) & CAL_IRQ) != 0, "IRQ_STATUS[11] set on a + 8 = 32");
    check(reg_on(34, CAL_STATUS) == (100u << 16 | 1), "bad sample on 24 replaced by the last good sample, 100");
    check(reg_on(38, CAL_STATUS) == (40u << 16 | 1), "next good sample 40 on 28");

    scenario(0);
    capture(20, 700, 1);
    capture(24, 300, 0);
    capture(28, 0, 0);
    capture(32, 900, 1);
    check(reg_on(30, CAL_STATUS) == 1, "bad first sample: link up with sum 0");
    check(reg_on(34, CAL_STATUS) == (300u << 16 | 1), "good sample 300");
    check(reg_on(38, CAL_STATUS) == 1 && reg(CAL_ERRORS) == 1, "a sum of 0 with its parity bit set is good");
    check(reg_on(42, CAL_STATUS) == 1 && reg(CAL_ERRORS) == 2, "bad sample 900 replaced by the last good sample, 0");
}

/* Sample 200 on 24 after 100 on 20, told by the read whose setup tick is 34 */
static int open_capture(int late, int lossy, unsigned seen)
{
    unsigned value;

    scenario(0);
    capture(20, 100, 0);
    advance(23);
    vt_model_cal_capture_open(200, !(__builtin_popcount(200) & 1), late, lossy);
    advance(35);
    if (vt_model_cal_branches() != 1 + late + lossy)
        return 0;
    vt_model_apb_read(CAL_STATUS, &value);
    return vt_model_read_check(CAL_STATUS, seen);
}

/* Samples whose capture tick is open, in the capture window or at a reset */
static void test_cal_open(void)
{
    printf("Calorimeter captures with an open outcome\n");
    check(open_capture(1, 0, 100u << 16 | 1) && vt_model_cal_branches() == 1 && vt_model_cal_late() == 1 &&
          reg_on(35, CAL_STATUS) == (200u << 16 | 1), "window sample read late: captured on 25");
    check(open_capture(1, 0, 200u << 16 | 1) && vt_model_cal_branches() == 1 && vt_model_cal_late() == 0,
          "window sample read on time: captured on 24");
    check(!open_capture(1, 0, 300u << 16 | 1) && vt_model_cal_branches() == 2, "a third value fails and keeps both");
    check(open_capture(0, 1, 100u << 16 | 1) && vt_model_cal_branches() == 1 && vt_model_cal_lost() == 1 &&
          reg_on(45, CAL_STATUS) == (100u << 16 | 1), "sample in flight at a reset read as lost");
    check(open_capture(0, 1, 200u << 16 | 1) && vt_model_cal_lost() == 0 && vt_model_cal_late() == 0,
          "sample in flight at a reset read as kept");
    check(open_capture(1, 1, 100u << 16 | 1) && vt_model_cal_branches() == 2, "late or lost both read 100 on 34");
    advance(36);
    reg(CAL_STATUS);
    check(vt_model_read_check(CAL_STATUS, 200u << 16 | 1) && vt_model_cal_branches() == 1 && vt_model_cal_late() == 1,
          "and 200 on 35 leaves the late one");
    open_capture(1, 0, 100u << 16 | 1);
    advance(36);
    vt_model_cal_capture_open(300, !(__builtin_popcount(300) & 1), 1, 0);
    vt_model_reset();
    check(vt_model_cal_unresolved() == 1 && vt_model_cal_branches() == 1, "a reset with an outcome open counts it unresolved");
}

/* Moving sum of K = 1 to 4 under a committed sum word, with saturation */
static void test_cal_sum(void)
{
    static const unsigned small_sums[4] = { 4, 34, 234, 1234 };

    printf("Calorimeter moving sum\n");
    for (unsigned length = 1; length <= 4; length++) {
        struct change sum_word = { 0x015, cal_ctrl(length, 0, 16, 256, 0) };
        char label[96];

        scenario(0);
        commit(0, &sum_word, 1, 0);
        capture(440, 1000, 0);
        capture(444, 200, 0);
        capture(448, 30, 0);
        capture(452, 4, 0);
        capture(480, 40000, 0);
        capture(484, 30000, 0);
        snprintf(label, sizeof label, "K = %u: 1000, 200, 30 and 4 sum to %u", length, small_sums[length - 1]);
        check(reg_on(462, CAL_STATUS) == (small_sums[length - 1] << 16 | 1), label);
        snprintf(label, sizeof label, "K = %u: the sum holds between samples", length);
        check(reg_on(489, CAL_STATUS) == (small_sums[length - 1] << 16 | 1), label);
        snprintf(label, sizeof label, "K = %u: 40000 then 30000 reads %u", length, length == 1 ? 30000u : 65535u);
        check(reg_on(494, CAL_STATUS) == ((length == 1 ? 30000u : 65535u) << 16 | 1), label);
    }
}

/* Timeout W: a link loss clears the history, so the sum restarts */
static void test_cal_timeout(void)
{
    struct change short_timeout = { 0x015, cal_ctrl(2, 0, 16, 8, 0) };
    struct change long_timeout = { 0x015, cal_ctrl(2, 0, 16, 256, 0) };
    struct change no_timeout = { 0x015, cal_ctrl(1, 0, 16, 0, 0) };

    printf("Calorimeter timeout\n");
    scenario(0);
    commit(0, &short_timeout, 1, 0);
    capture(500, 1000, 0);
    capture(520, 1000, 0);
    check(reg_on(515, CAL_ERRORS) == 0 && reg_on(516, CAL_ERRORS) == 1u << 16, "loss on 509 counted from 516");
    check(reg_on(518, CAL_STATUS) == (1000u << 16 | 1), "W = 8: up on aligned tick 508");
    check(reg_on(519, CAL_STATUS) == 0, "down on 509");
    check(reg_on(530, CAL_STATUS) == (1000u << 16 | 1), "K = 2 after the loss: history cleared, sum 1000");

    scenario(0);
    commit(0, &long_timeout, 1, 0);
    capture(500, 1000, 0);
    capture(520, 1000, 0);
    check(reg_on(530, CAL_STATUS) == (2000u << 16 | 1) && reg(CAL_ERRORS) == 0, "W = 256: sum 2000, no loss");

    scenario(0);
    commit(0, &no_timeout, 1, 0);
    capture(500, 1000, 0);
    capture(503, 1000, 0);
    check(reg_on(510, CAL_STATUS) == (1000u << 16 | 1) && reg_on(511, CAL_STATUS) == 0,
          "W = 0: up on the sample's aligned tick only");
    check(reg_on(515, CAL_ERRORS) == 2u << 16, "two losses, on 501 and 504");
}

/* Accept tick of a single CAL request under a committed image, or -1 */
static long long cal_request(const struct change *changes, int count, long long ext_tick, long long sum_tick,
                             unsigned sum)
{
    scenario(0);
    if (ext_tick >= 0)
        pulse(EXT_LINE0, ext_tick, ext_tick);
    if (sum_tick >= 0)
        capture(sum_tick, sum, 0);
    commit(0, changes, count, 0);
    return first_accept(416, 900);
}

static void test_cal_primitives(void)
{
    struct change low_only[] = { { 0x003, menu_word(0x0C, 1, 1) }, { 0x014, 1000 } };
    struct change exact[] = { { 0x003, menu_word(0x04, 1, 0) }, { 0x014, 2000 } };
    struct change above[] = { { 0x003, menu_word(0x04, 1, 0) }, { 0x014, 2001 } };
    struct change both[] = { { 0x003, menu_word(0x08, 1, 1) }, { 0x014, 1000u | 3000u << 16 } };
    svBitVecVal record[16];
    long long accept;

    printf("Calorimeter sum primitives\n");
    accept = cal_request(low_only, 2, -1, 500, 2000);
    check(accept == 540, "T_lo 1000, T_hi 0, sum 2000 on aligned tick 500: accepted on 540");
    check(next_record(1500, record) == 1 && (record[3] >> 24) == 0x04,
          "condition word CAL_LO only, a threshold of 0 keeps CAL_HI off");
    check(record[15] == 2000u << 4, "class 0, link up, energy 2000 with X = 0");

    check(cal_request(exact, 2, -1, 500, 2000) == 540, "sum equal to the threshold sets the level");
    check(cal_request(above, 2, -1, 500, 2000) < 0, "one below it does not");
    check(cal_request(both, 2, -1, 500, 2000) < 0, "sum 2000 under T_hi 3000: no CAL_HI request");
    accept = cal_request(both, 2, -1, 500, 4000);
    check(accept == 540 && next_record(1500, record) == 1 && (record[3] >> 24) == 0x0C,
          "sum 4000: CAL_HI request, both bits in the word");
}

/* Stretch S of the sum primitive against a one-tick external line 0, CAL_LO as their AND */
static void test_cal_stretch(void)
{
    static const struct {
        unsigned stretch;
        long long ext_tick, accept;
        const char *what;
    } cases[] = {
        { 16, 515, 555, "S = 16: line on a + 15 meets the stretch" },
        { 16, 516, -1, "S = 16: line on a + 16 misses it" },
        { 16, 485, 540, "line stretched from a - 15 meets the edge" },
        { 16, 484, -1, "line from a - 16 has ended" },
        { 4, 503, 543, "S = 4: line on a + 3 meets the stretch" },
        { 4, 504, -1, "S = 4: line on a + 4 misses it" },
    };
    struct change ctrl_s0[] = { { 0x003, menu_word(0x04, 1, 0) }, { 0x014, 1000 }, { 0x015, cal_ctrl(1, 0, 0, 256, 0) } };
    struct change ctrl_s127[] = { { 0x003, menu_word(0x04, 1, 0) }, { 0x014, 1 }, { 0x015, cal_ctrl(1, 0, 127, 256, 0) } };

    printf("Calorimeter edge, age and stretch\n");
    for (unsigned i = 0; i < sizeof cases / sizeof cases[0]; i++) {
        struct change image[] = { { 0x003, menu_word(0x04, 3, 0) }, { 0x014, 1000 },
                                  { 0x015, cal_ctrl(1, 0, cases[i].stretch, 256, 0) } };
        check(cal_request(image, 3, cases[i].ext_tick, 500, 2000) == cases[i].accept, cases[i].what);
    }
    check(cal_request(ctrl_s0, 3, -1, 500, 2000) < 0, "S = 0 keeps the primitive low");
    check(cal_request(ctrl_s127, 3, -1, -1, 0) < 0, "S = 127 and T_lo = 1 without a sample: age 511 from reset, no request");
    check(cal_request(ctrl_s127, 3, -1, 600, 1) == 640, "and a sample of 1 rises on its aligned tick");

    /* a level held high gives one edge: no second request after the stretch */
    scenario(0);
    capture(500, 2000, 0);
    capture(560, 2000, 0);
    {
        struct change image[] = { { 0x000, 0x000F0040u }, { 0x003, menu_word(0x04, 1, 0) }, { 0x014, 1000 } };
        commit(0, image, 3, 0);
    }
    check(first_accept(416, 900) == 540 && first_accept(541, 900) < 0, "level held high: one edge, one request");
}

/* Sources 0 to 3 of CAL_LO: external line 0 on 450, sum edge on 600, window of 64 */
static void test_cal_sources(void)
{
    static const char *names[4] = { "line", "primitive", "OR", "AND" };

    printf("Calorimeter sources\n");
    for (unsigned source = 0; source < 4; source++) {
        struct change image[] = { { 0x000, 0x000F0040u }, { 0x003, menu_word(0x04, source, 0) }, { 0x014, 1000 } };
        long long list[4];
        int count;
        char label[96];

        scenario(0);
        pulse(EXT_LINE0, 450, 450);
        capture(600, 2000, 0);
        commit(0, image, 3, 0);
        count = accepts_in(416, 900, list, 4);
        snprintf(label, sizeof label, "source %u (%s): %s", source, names[source],
                 source == 0 ? "accept on 490 only" : source == 1 ? "accept on 640 only"
                 : source == 2 ? "accepts on 490 and 640" : "no accept");
        check(source == 0   ? count == 1 && list[0] == 490
              : source == 1 ? count == 1 && list[0] == 640
              : source == 2 ? count == 2 && list[0] == 490 && list[1] == 640
                            : count == 0,
              label);
    }
}

/* A switch on D = 415 that changes d from 0 to 5 drops the samples captured up to 414 that are not yet out */
static void test_cal_delay(void)
{
    struct change delayed = { 0x015, cal_ctrl(4, 5, 16, 256, 0) };
    struct change undelayed = { 0x015, cal_ctrl(4, 0, 16, 256, 0) };
    struct change length2 = { 0x015, cal_ctrl(2, 0, 16, 256, 0) };

    printf("Calorimeter delay\n");
    scenario(0);
    capture(410, 1, 0);
    capture(413, 10, 0);
    capture(416, 1000, 0);
    commit(0, &delayed, 1, 0);
    check(reg_on(423, CAL_STATUS) == (11u << 16 | 1), "k + d = D - 2 = 413 passes under the old delay, K = 4: 11");
    check(reg_on(431, CAL_STATUS) == (1011u << 16 | 1), "sample of 416 on aligned tick 421, K = 4: 1011");

    scenario(0);
    capture(411, 1, 0);
    capture(414, 10, 0);
    capture(417, 1000, 0);
    commit(0, &delayed, 1, 0);
    check(reg_on(431, CAL_STATUS) == (1u << 16 | 1), "sample captured on D - 1 dropped, aligned ticks 414 to 421 empty");
    check(reg_on(432, CAL_STATUS) == (1001u << 16 | 1), "sample of 417 on aligned tick 422: 1001");

    scenario(0);
    capture(411, 1, 0);
    capture(414, 10, 0);
    capture(417, 1000, 0);
    commit(0, &undelayed, 1, 0);
    check(reg_on(427, CAL_STATUS) == (1011u << 16 | 1), "same samples, d unchanged: nothing dropped, 1011");

    /* an injection from d = 0 to 4 on w = 606 gives the sample of 603 a second time on 607 */
    scenario(0);
    commit(0, &length2, 1, 0);
    capture(603, 100, 0);
    advance(600);
    inject(1, 0x015, 0, 1u << 6);
    check(reg_on(613, CAL_STATUS) == (100u << 16 | 1), "injected delay: sample of 603 on aligned tick 603");
    check(reg_on(616, CAL_STATUS) == (100u << 16 | 1), "aligned tick 606 reads sample 602, none");
    check(reg_on(617, CAL_STATUS) == (200u << 16 | 1), "aligned tick 607 reads it again, K = 2: 200");
    check(reg_on(620, CAL_ERRORS) == 0 && vt_model_error()[0] == 0, "no error, no model message");
}

/* Energy over the peak span X: the request of aligned tick 500, a sum of 100 from 496 and a peak of 5000 */
static void test_cal_energy(void)
{
    static const unsigned spans[3] = { 0, 7, 63 };

    printf("Calorimeter energy\n");
    for (int i = 0; i < 3; i++)
        for (int late = 0; late < 2; late++) {
            struct change sum_word = { 0x015, cal_ctrl(1, 0, 16, 256, spans[i]) };
            svBitVecVal record[16];
            unsigned expected = late ? 100 : 5000;
            char label[96];

            scenario(0);
            tower_pulse(0, 500, 500);
            capture(496, 100, 0);
            capture(500 + spans[i] + late, 5000, 0);
            commit(0, &sum_word, 1, 0);
            snprintf(label, sizeof label, "X = %u, peak on a + %u: E = %u, link up", spans[i], spans[i] + late,
                     expected);
            check(first_accept(416, 600) == 540 && next_record(1500, record) == 1 &&
                      record[15] == (1u | expected << 4),
                  label);
        }
}

/* Leading edges of the sum primitives in the monitor: an edge on a counts in the first strobe s >= a + 10 */
static void test_cal_monitor(void)
{
    struct change image[] = { { 0x014, 1000u | 3000u << 16 } };

    printf("Calorimeter monitor counts\n");
    for (int early = 0; early < 2; early++) {
        scenario(0);
        capture(500, early ? 4000 : 2000, 0);
        pps_tick = early ? 506 : 507;
        commit(0, image, 1, 0);
        advance(530);
        if (early)
            check(reg(0x4000 + 4 * (584 + 32)) == 0 && reg(0x4000 + 4 * (584 + 33)) == 0,
                  "strobe on a + 9: both edges wait for the next interval");
        else
            check(reg(0x4000 + 4 * (584 + 32)) == 1 && reg(0x4000 + 4 * (584 + 33)) == 0,
                  "strobe on a + 10: low edge counted, no high edge under 3000");
        check(reg(0x4000 + 4 * (584 + 34)) == 0, "the word after the sum edges reads zero");
    }
}

/* Bad samples on every tick of the small build saturate the count */
static void test_cal_saturation(void)
{
    printf("Calorimeter count saturation\n");
    scenario(1);
    for (long long k = 10; k < 65560; k++)
        capture(k, 0x1234, 1);
    check(reg_on(65570, CAL_ERRORS) == 0xFFFF, "65550 bad samples read 65535");
}

/* ---------------------------------------------------------------- SpaceWire port */

enum {
    SPW_CTRL = 0x120,
    SPW_RATE = 0x124,
    SPW_CREDIT_TO = 0x128,
    SPW_STATUS = 0x12C,
    SPW_ERRORS2 = 0x138,
    SPW_RESENT = 0x13C,
    SPW_PACKETS = 0x140,
    EVT_LEVEL = 0x0E4,
    IRQ_ENABLE = 0x0F4,
    SPW_ENABLE = 1,
    ROUTE_LINK = 2 << 16,
    ROUTE_BOTH = 3 << 16
};

/* Requests on tower 0 every 1000 ticks from tick 20, so accepts come on 60, 1060, 2060 and so on */
static void spw_requests(int count)
{
    for (int k = 0; k < count; k++)
        tower_pulse(0, 20 + 1000 * k, 20 + 1000 * k);
}

static void spw_write(long long access, unsigned address, unsigned value)
{
    advance(access);
    vt_model_apb_write((int)address, value, 0xF);
}

static int may_read_now(unsigned address, unsigned seen)
{
    unsigned value;

    vt_model_apb_read((int)address, &value);
    return vt_model_read_check((int)address, seen);
}

/* Both values allowed for a read now, found without pinning a span */
static int allows_both(unsigned address, unsigned first, unsigned second)
{
    char one[16], two[16];
    unsigned value;

    vt_model_apb_read((int)address, &value);
    vt_model_read_check((int)address, 0xDEADBEEFu);
    snprintf(one, sizeof one, "%08x", first);
    snprintf(two, sizeof two, "%08x", second);
    return strstr(vt_model_allowed(), one) && strstr(vt_model_allowed(), two);
}

static void test_spw_registers(void)
{
    printf("SpaceWire registers\n");
    scenario(0);
    advance(2);
    check(reg(SPW_CTRL) == 0 && reg(SPW_RATE) == 48 && reg(SPW_CREDIT_TO) == 48000,
          "SPW_CTRL 0, SPW_RATE 48 and SPW_CREDIT_TO 48000 after reset");
    check(reg(SPW_RESENT) == 0 && reg(SPW_PACKETS) == 0 && reg(0x008) == 0x107, "counts 0 and VERSION 0x107");
    vt_model_apb_write(SPW_RATE, 0xFFFFFFFFu, 0xF);
    vt_model_apb_write(SPW_CREDIT_TO, 0xFFFFFFFFu, 0xF);
    advance(4);
    check(reg(SPW_RATE) == 0xFF && reg(SPW_CREDIT_TO) == 0xFFFFFF, "rate and credit timeout keep [7:0] and [23:0]");
    check(vt_model_apb_write(0x17C, 1, 0xF) == 1, "0x17C is not mapped");

    /* the link leaves ErrorReset after 3,072 ticks and ErrorWait after 6,144 more, each on its last tick */
    advance(3072);
    check(reg(SPW_STATUS) == 0, "ErrorReset on tick 3,071");
    advance(3073);
    check(reg(SPW_STATUS) == 1, "ErrorWait on tick 3,072");
    advance(9216);
    check(reg(SPW_STATUS) == 1, "ErrorWait on tick 9,215");
    advance(9217);
    check(reg(SPW_STATUS) == 2, "Ready with no credit on tick 9,216");
    advance(9240);

    /* the model leaves SPW_STATUS to the testbench once the link has been enabled */
    check(vt_model_apb_write(SPW_CTRL, 0xFFFFFFFFu, 0xF) == 1, "SPW_CTRL refuses identifier 0xFF with its enable");
    vt_model_apb_write(SPW_CTRL, 0xFEFFFFFFu, 0xF);
    advance(9242);
    check(reg(SPW_CTRL) == 0xFE03FF07u, "SPW_CTRL keeps [2:0], [15:8], [17:16] and [31:24]");
    check(may_read_now(SPW_STATUS, 0x00383805u), "the link state is not judged once enabled");
}

static void test_spw_routes(void)
{
    svBitVecVal beat0[2], beat1[2], beat2[2];

    printf("SpaceWire routes\n");
    scenario(0);
    spw_requests(4);
    spw_write(50, SPW_CTRL, ROUTE_LINK);
    spw_write(1060, SPW_CTRL, ROUTE_BOTH);
    spw_write(1500, SPW_CTRL, 0);
    advance(60);
    check(vt_model_pop_msg(beat0, beat1, beat2) == 0 && vt_model_pop_link(beat0, beat1, beat2) == 2 && beat0[0] == 0,
          "route written on 50: message 0 of tick 60 goes to the link alone");
    advance(1060);
    check(vt_model_pop_msg(beat0, beat1, beat2) == 0 && vt_model_pop_link(beat0, beat1, beat2) == 2 && beat0[0] == 1,
          "a write on the accept tick 1060 leaves its message on the old route");
    advance(2060);
    check(vt_model_pop_msg(beat0, beat1, beat2) == 1 && beat0[0] == 2 && vt_model_pop_link(beat0, beat1, beat2) == 0,
          "route 0 acts as 1: message 2 on the stream alone");
    check(reg(SPW_CTRL) == 0, "SPW_CTRL reads 0");
    advance(3060);
    check(vt_model_pop_msg(beat0, beat1, beat2) == 1 && beat0[0] == 3, "message 3 on the stream");
}

/*
 * Link finish at e + G and the release: accepts on 60 to 7060 fill the
 * queue with route 2, so the request whose accept tick is 8060 is lost. The
 * EOP of message 0 leaves on 8100, it is finished and released on 11556,
 * and the Fifo test sees that release from tick 11558.
 */
static void release_scenario(long long pulse_tick)
{
    scenario(0);
    collect = 1;
    spw_requests(9);
    tower_pulse(0, pulse_tick, pulse_tick);
    spw_write(10, SPW_CTRL, SPW_ENABLE | ROUTE_LINK);
    advance(8200);
    vt_model_spw_packet(0, 8100);
}

static void test_spw_release(void)
{
    printf("SpaceWire release and the Fifo test\n");
    release_scenario(11517);
    pps_tick = 11600;
    check(first_accept(9000, 13000) < 0, "accept tick 11557 is a Fifo tick");
    check(vt_model_counter(0, 9) == 2, "and its request is lost, as is the one of 8060");
    release_scenario(11518);
    check(first_accept(9000, 13000) == 11558, "accept tick 11558, two ticks after the release, is live");

    release_scenario(11518);
    check((reg(EVT_LEVEL) & 0xF) == 8, "EVT_LEVEL 8 with eight messages waiting for the link");
    advance(11557);
    check((reg(EVT_LEVEL) & 0xF) == 8, "still 8 on tick 11556");
    advance(11559);
    check((reg(EVT_LEVEL) & 0xF) == 7, "7 on tick 11558");
    check(vt_model_spw_next() == 1, "the link sends message 1 next");

    /* one release a tick: message 0 waits for the stream, message 1 for the link */
    scenario(0);
    collect = 1;
    hold_stream = 1;
    stream_handshake[6000] = 1;
    spw_requests(2);
    spw_write(10, SPW_CTRL, SPW_ENABLE | ROUTE_BOTH);
    spw_write(1000, SPW_CTRL, SPW_ENABLE | ROUTE_LINK);
    advance(1500);
    vt_model_spw_packet(0, 1400);
    vt_model_spw_packet(1, 1401);
    advance(6002);
    check((reg(EVT_LEVEL) & 0xF) == 2, "both messages count on tick 6001");
    advance(6003);
    check((reg(EVT_LEVEL) & 0xF) == 1, "message 0 released on 6000 counts out on 6002");
    advance(6004);
    check((reg(EVT_LEVEL) & 0xF) == 0, "message 1, finished on 4857, released on 6001");
    check(beat2_at[60] != 0 && beat2_at[1060] == 0, "only message 0 on the stream");

    /* a link exit inside the guard time sends the message again */
    scenario(0);
    spw_requests(1);
    spw_write(10, SPW_CTRL, SPW_ENABLE | ROUTE_LINK);
    advance(2100);
    vt_model_spw_packet(0, 2000);
    check(vt_model_spw_next() == -1, "nothing left to send after the whole packet");
    advance(3000);
    vt_model_spw_down(2990, 3000);
    check(vt_model_spw_next() == 0, "the link left Run on 2,990 to 3,000: message 0 is sent again");
    advance(12100);
    vt_model_spw_packet(0, 12000);
    advance(15457);
    check((reg(EVT_LEVEL) & 0xF) == 1, "not released on 5,456");
    advance(15459);
    check((reg(EVT_LEVEL) & 0xF) == 0, "released on 15,456");
    check(vt_model_error()[0] == 0, "no model message");

    scenario(0);
    spw_requests(1);
    spw_write(10, SPW_CTRL, SPW_ENABLE | ROUTE_LINK);
    advance(2100);
    vt_model_spw_packet(0, 2000);
    vt_model_spw_down(5450, 5460);
    check(vt_model_error()[0] != 0, "an exit that spans the end of a guard time is refused");
}

static void test_spw_abandon(void)
{
    printf("SpaceWire abandons\n");

    /* three messages wait, the first in its guard time, when the enable clears on 3001 */
    scenario(0);
    spw_requests(3);
    spw_write(10, SPW_CTRL, SPW_ENABLE | ROUTE_LINK);
    spw_write(11, IRQ_ENABLE, 1u << 12);
    advance(2600);
    vt_model_spw_packet(0, 2500);
    spw_write(3000, SPW_CTRL, ROUTE_LINK);
    advance(3002);
    check(vt_model_irq() == 0, "irq_o low on 3,002");
    check(may_read_now(SPW_RESENT, 0) && !may_read_now(SPW_RESENT, 1u << 16), "abandon count 0 on tick 3,001");
    advance(3003);
    check(allows_both(SPW_RESENT, 0, 1u << 16), "0 or 1 on tick 3,002");
    check(vt_model_irq() == 2, "irq_o may be high on 3,003");
    advance(3006);
    check(vt_model_irq() == 3, "and is high on 3,006");
    advance(3008);
    check(may_read_now(SPW_RESENT, 3u << 16) && !may_read_now(SPW_RESENT, 2u << 16), "three abandoned by 3,007");
    check((reg(EVT_LEVEL) & 0xF) == 0, "released on 3,001, 3,002 and 3,003");
    check(vt_model_spw_abandoned() == 0 && vt_model_spw_abandoned() == 1 && vt_model_spw_abandoned() == 2 &&
              vt_model_spw_abandoned() == -1,
          "messages 0, 1 and 2 abandoned in order");
    advance(8000);
    check(vt_model_error()[0] == 0, "the guard time of message 0 ends on nothing");

    /* an accept while the enable is clear is abandoned on the tick after it */
    scenario(0);
    spw_requests(1);
    spw_write(10, SPW_CTRL, ROUTE_LINK);
    advance(61);
    check((reg(EVT_LEVEL) & 0xF) == 0, "no message counts on tick 60");
    advance(63);
    check((reg(EVT_LEVEL) & 0xF) == 1, "the message of tick 60 counts on 61 and 62");
    advance(64);
    check((reg(EVT_LEVEL) & 0xF) == 0, "released on 61");
    advance(70);
    check(reg(SPW_RESENT) == 1u << 16, "and abandoned");

    /* setting the enable again sends the messages not yet abandoned */
    scenario(0);
    spw_requests(4);
    spw_write(10, SPW_CTRL, SPW_ENABLE | ROUTE_LINK);
    spw_write(3500, SPW_CTRL, ROUTE_LINK);
    spw_write(3501, SPW_CTRL, SPW_ENABLE | ROUTE_LINK);
    advance(3600);
    check(vt_model_spw_abandoned() == 0 && vt_model_spw_abandoned() == -1, "one tick clear abandons message 0");
    check(vt_model_spw_next() == 1, "and the link sends message 1 next");
    advance(3700);
    check(reg(SPW_RESENT) == 1u << 16, "abandon count 1");

    /* counts of events the testbench tells */
    scenario(0);
    advance(100);
    vt_model_spw_event(5, 5000, 5004);
    advance(5002);
    check(may_read_now(SPW_ERRORS2, 0) && !may_read_now(SPW_ERRORS2, 1u << 16), "start timeout not shown on 5,000");
    advance(5006);
    check(allows_both(SPW_ERRORS2, 0, 1u << 16), "either on 5,005");
    advance(5010);
    check(!may_read_now(SPW_ERRORS2, 0) && may_read_now(SPW_ERRORS2, 1u << 16), "shown by 5,008");
    vt_model_spw_event(9, 4000, 4100);
    advance(5011);
    check(reg(SPW_PACKETS) == 1u << 16, "a sent packet told after its span counts at once");
}

/* ---------------------------------------------------------------- SpaceWire time codes */

enum {
    FLY_PERIOD = 0x048,
    SNAP_COUNT = 0x050,
    IRQ_STATUS = 0x0F0,
    TC_CTRL = 0x144,
    TC_TX = 0x148,
    TC_RX = 0x14C,
    TC_TIME_LO = 0x150,
    TC_TIME_HI = 0x154,
    TC_CODE = 0x158,
    TC_COUNT0 = 0x15C,
    TC_COUNT1 = 0x160,
    TC_COUNT2 = 0x164,
    TC_IRQ = 1u << 13
};

static int no_model_message(void)
{
    return vt_model_error()[0] == 0;
}

/* The range that a count register allows now, as the model prints it, found without a read that fits */
static int count_allows(unsigned address, const char *range)
{
    unsigned value;

    vt_model_apb_read((int)address, &value);
    vt_model_read_check((int)address, 0xFFFFFFFFu);
    return strstr(vt_model_allowed(), range) != NULL;
}

static void test_tc_registers(void)
{
    int refused = 1;
    unsigned value;

    printf("Time-code registers\n");
    scenario(0);
    advance(2);
    check(reg(TC_CTRL) == 0 && reg(TC_TX) == 0 && reg(TC_RX) == 0 && reg(TC_TIME_LO) == 0 && reg(TC_TIME_HI) == 0 &&
              reg(TC_CODE) == 0,
          "every time-code register reads 0 after reset");
    check(reg(TC_COUNT0) == 0 && reg(TC_COUNT1) == 0 && reg(TC_COUNT2) == 0, "and every time-code count");
    spw_write(3, TC_CTRL, 0xFFFFFFFFu);
    spw_write(4, TC_TX, 0xFFFFFFFFu);
    advance(6);
    check(reg(TC_CTRL) == 1 && reg(TC_TX) == 0x3F, "SPW_TC_CTRL keeps [0] and SPW_TC_TX [5:0]");
    for (unsigned address = TC_RX; address <= TC_COUNT2; address += 4)
        refused &= vt_model_apb_write((int)address, 0, 0xF) == 1;
    check(refused, "writes to SPW_TC_RX up to SPW_TC_COUNT2 refused");
    check(vt_model_apb_write(0x17C, 1, 0xF) == 1 && vt_model_apb_read(0x17C, &value) == 1, "0x17C is not mapped");
}

/*
 * FLY_PERIOD 1,000 from tick 12: the flywheel strobes on 1,000 and steps
 * the counter to 1. A PPS captured on 1,397 strobes on 1,400, 400 ticks
 * after the flywheel, and 2 x 400 < 1,000, so it is late. The flywheel
 * strobes on 2,400 (to 2) and a PPS on 2,900 is not late (2 x 500 = W), so
 * it steps to 3. The link is not in Run, so each code is dropped.
 */
static void test_tc_counter(void)
{
    printf("Time-code transmit counter and late PPS\n");
    scenario(0);
    spw_write(10, TC_CTRL, 1);
    spw_write(11, FLY_PERIOD, 1000);
    check(reg_on(1000, TC_TX) == 0 && reg_on(1001, TC_TX) == 1, "flywheel strobe on 1,000: SPW_TC_TX 1 from 1,001");
    pps_tick = 1397;
    check(reg_on(1401, TC_TX) == 1 && reg_on(1402, SNAP_COUNT) == 2, "late PPS strobe on 1,400 strobes but does not step");
    check(reg_on(2401, TC_TX) == 2, "flywheel strobe on 2,400 steps to 2");
    pps_tick = 2897;
    check(reg_on(2900, TC_TX) == 2 && reg_on(2901, TC_TX) == 3, "PPS strobe on 2,900, 500 ticks after it, steps to 3");
    check(reg_on(2910, TC_COUNT2) == 3 && reg(TC_COUNT1) == 0, "three codes out of Run dropped");
    check(vt_model_spw_tc_codes(1) == 3 && no_model_message(), "and lost");

    /* a write on a strobe's access tick wins, and the code keeps the stepped value */
    vt_model_spw_tc_run(1, 3000, 3010);
    spw_write(3900, TC_TX, 40);
    check(reg_on(3901, TC_TX) == 40, "write on the strobe tick 3,900: 40 from 3,901");
    advance(3940);
    vt_model_spw_tc_sent(4, 3930);
    check(no_model_message() && vt_model_spw_tc_codes(0) == 1, "the code of that strobe is 4");

    /* a write on the tick before a strobe is stepped from */
    spw_write(4899, TC_TX, 20);
    check(reg_on(4900, TC_TX) == 20 && reg_on(4901, TC_TX) == 21, "write on 4,899, strobe on 4,900: 21 from 4,901");
    advance(4950);
    vt_model_spw_tc_sent(21, 4925);
    check(no_model_message() && reg_on(4960, TC_COUNT1) == 2u << 16, "code 21 sent, two codes sent in all");

    /* with the master clear a strobe neither steps nor queues */
    spw_write(5000, TC_CTRL, 0);
    check(reg_on(5901, TC_TX) == 21 && vt_model_spw_tc_codes(3) == 0, "master clear: no step on 5,900 and no code");
}

/*
 * Link in Run from tick 30, PPS strobes on 103 and 123. Code 1 still
 * waits on 123 and is replaced by code 2, whose ESC shows on 140. The
 * lost count shows on 124 to 127 and the sent count on 137 to 144. At
 * P_run 48 a code must show by s + 3 + max(24 x 48, 48 + 11 x 48) = s + 1,155.
 */
static void test_tc_send(void)
{
    printf("Time codes sent, replaced and dropped\n");
    scenario(0);
    spw_write(10, TC_CTRL, 1);
    vt_model_spw_tc_run(1, 20, 30);
    pps_tick = 100;
    advance(110);
    pps_tick = 120;
    advance(124);
    check(count_allows(TC_COUNT2, "[15:0]=0..1") && count_allows(TC_COUNT1, "[31:16]=0..1"),
          "on 123 code 1 may be sent or lost until the pins tell");
    advance(130);
    vt_model_spw_tc_sent(2, 140);
    check(no_model_message(), "code 1 replaced on 123, code 2 on the pins on 140");
    check(vt_model_spw_tc_codes(0) == 1 && vt_model_spw_tc_codes(1) == 1, "one code sent and one lost");
    check(reg_on(130, TC_COUNT2) == 1, "lost count 1 by 127");
    check(may_read_now(TC_COUNT1, 0) && !may_read_now(TC_COUNT1, 1u << 16), "sent count 0 on 130");
    advance(142);
    check(count_allows(TC_COUNT1, "[31:16]=0..1"), "either on 141");
    check(reg_on(144, TC_COUNT1) == 1u << 16, "1 from 144");

    /* on 125 the pins may still show code 1, replaced on 123, or already code 2: the value tells */
    scenario(0);
    spw_write(10, TC_CTRL, 1);
    vt_model_spw_tc_run(1, 20, 30);
    pps_tick = 100;
    advance(110);
    pps_tick = 120;
    advance(200);
    vt_model_spw_tc_sent(2, 125);
    check(no_model_message() && vt_model_spw_tc_codes(0) == 1 && vt_model_spw_tc_codes(1) == 1,
          "code 2 on the pins on 125, two ticks after its strobe: code 1 lost");

    scenario(0);
    spw_write(10, TC_CTRL, 1);
    vt_model_spw_tc_run(1, 20, 30);
    pps_tick = 100;
    advance(1300);
    vt_model_spw_tc_sent(1, 1258);
    check(no_model_message(), "code of the strobe on 103 on the pins on 1,258, its bound");
    scenario(0);
    spw_write(10, TC_CTRL, 1);
    vt_model_spw_tc_run(1, 20, 30);
    pps_tick = 100;
    advance(1300);
    vt_model_spw_tc_sent(1, 1259);
    check(!no_model_message(), "and refused on 1,259");
    scenario(0);
    spw_write(10, TC_CTRL, 1);
    vt_model_spw_tc_run(1, 20, 30);
    pps_tick = 100;
    advance(2041);
    check(no_model_message(), "a code not yet decoded on 2,041");
    advance(2043);
    check(!no_model_message(), "a code never on the pins fails once the bound, 14 bits and the slack have passed");

    /* out of Run a code is dropped on s + 1 and counted by s + 5 */
    scenario(0);
    spw_write(10, TC_CTRL, 1);
    pps_tick = 100;
    check(reg_on(104, TC_COUNT2) == 0 && !may_read_now(TC_COUNT2, 1), "dropped on 104, count 0 on 104");
    check(reg_on(108, TC_COUNT2) == 1, "and 1 on 108");

    /* a link exit on 150 to 160 drops the waiting code */
    scenario(0);
    spw_write(10, TC_CTRL, 1);
    vt_model_spw_tc_run(1, 20, 30);
    pps_tick = 100;
    advance(200);
    vt_model_spw_tc_run(0, 150, 160);
    check(count_allows(TC_COUNT2, "[15:0]=0..1"), "exit on 150 to 160: either until the pins can no longer show the code");
    advance(1000);
    check(reg(TC_COUNT2) == 1 && reg(TC_COUNT1) == 0 && no_model_message(), "then lost");

    /* the pins falling inside an ESC that may begin the code leave it sent or lost */
    scenario(0);
    spw_write(10, TC_CTRL, 1);
    vt_model_spw_tc_run(1, 20, 30);
    pps_tick = 100;
    advance(200);
    vt_model_spw_tc_cut(150);
    vt_model_spw_tc_run(0, 152, 160);
    advance(1000);
    check(vt_model_spw_tc_codes(2) == 1 && count_allows(TC_COUNT1, "[31:16]=0..1") && count_allows(TC_COUNT2, "[15:0]=0..1"),
          "cut on 150: sent or lost");
    check(may_read_now(TC_COUNT1, 1u << 16) && vt_model_spw_tc_codes(5) == 0, "a read of sent count 1 settles it as sent");
    check(!may_read_now(TC_COUNT2, 1) && may_read_now(TC_COUNT2, 0) && no_model_message(), "so the lost count stays 0");
    scenario(0);
    spw_write(10, TC_CTRL, 1);
    vt_model_spw_tc_run(1, 20, 30);
    pps_tick = 100;
    advance(200);
    vt_model_spw_tc_cut(150);
    vt_model_spw_tc_run(0, 152, 160);
    advance(1000);
    check(may_read_now(TC_COUNT2, 1) && !may_read_now(TC_COUNT1, 1u << 16) && vt_model_spw_tc_codes(5) == 0,
          "and a read of lost count 1 as lost");

    /* reads on a tick on which a code is undecided are judged once it is */
    for (int seen = 0; seen < 2; seen++) {
        scenario(0);
        spw_write(10, TC_CTRL, 1);
        vt_model_spw_tc_run(1, 20, 30);
        pps_tick = 100;
        advance(110);
        pps_tick = 120;
        advance(124);
        check(may_read_now(TC_COUNT2, (unsigned)seen) && vt_model_spw_tc_codes(4) == 1,
              seen ? "lost count 1 on 123 kept until code 1 is decided" : "lost count 0 on 123 kept");
        vt_model_spw_tc_sent(2, 140);
        advance(142);
        check(vt_model_spw_tc_codes(4) == 0 && no_model_message() == !seen,
              seen ? "and fails: code 1, replaced on 123, counts from 124" : "and passes");
    }
    for (int tick = 240; tick <= 300; tick += 60) {
        scenario(0);
        spw_write(10, TC_CTRL, 1);
        vt_model_spw_tc_run(1, 20, 30);
        pps_tick = 100;
        advance(tick + 1);
        check(may_read_now(TC_COUNT2, 1), "a lost count of 1 before the testbench has seen the exit");
        vt_model_spw_tc_run(0, 250, 260);
        advance(1100);
        check(vt_model_spw_tc_codes(4) == 0 && no_model_message() == (tick == 300),
              tick == 300 ? "passes on 300, after the exit on 250 to 260" : "fails on 240, before it");
    }
}

/*
 * A code whose data character's last bit reaches the first flop on k and
 * the next flag on f is taken on m = f + 3. A tick captures the tick count
 * of k + 2 and sets IRQ_STATUS[13] on m + 2, so irq_o rises on m + 3.
 */
static void test_tc_receive(void)
{
    printf("Time codes received\n");
    scenario(0);
    spw_write(10, IRQ_ENABLE, TC_IRQ);
    advance(400);
    vt_model_spw_tc_received(0x01, 500, 520, 1, 1);
    check(reg_on(522, TC_RX) == 0 && reg_on(523, TC_RX) == 0x0101, "code 01 with f on 520 taken on 523");
    check(reg_on(524, IRQ_STATUS) == 0 && vt_model_irq() == 0, "IRQ_STATUS[13] clear on 524 and irq_o low on 525");
    check(reg_on(525, IRQ_STATUS) == TC_IRQ && vt_model_irq() == 3, "set on 525 and irq_o high on 526");
    check(reg_on(526, TC_TIME_LO) == 502, "capture of tick 502");
    check(reg_on(527, TC_TIME_HI) == 0 && reg_on(528, TC_CODE) == 0x01, "latched high half 0 and code 01");
    check(reg_on(528, TC_COUNT0) == 1, "one valid tick by 527");
    spw_write(560, IRQ_STATUS, TC_IRQ);

    vt_model_spw_tc_received(0x05, 600, 620, 1, 1);
    check(reg_on(623, TC_RX) == 0x0505 && reg_on(624, TC_TIME_LO) == 502, "05 after 01 out of step: counter 5, no capture");
    check(reg_on(630, TC_COUNT0) == (1u | 1u << 16) && reg_on(631, IRQ_STATUS) == 0, "counted, no interrupt");
    vt_model_spw_tc_received(0x46, 700, 720, 1, 1);
    check(reg_on(723, TC_RX) == 0x4605 && reg_on(730, TC_COUNT1) == 1, "46, flags 01: last code only, counted");
    vt_model_spw_tc_received(0x06, 800, 820, 1, 1);
    check(reg_on(823, TC_RX) == 0x0606 && reg_on(824, TC_TIME_LO) == 802, "06 after 05 a valid tick");

    /* a tick between the reads of TIME_LO and CODE */
    vt_model_spw_tc_received(0x07, 840, 850, 1, 1);
    check(reg_on(860, TC_CODE) == 0x06, "CODE keeps 06, latched by the read on 825");
    check(reg_on(870, TC_TIME_LO) == 842 && reg_on(871, TC_CODE) == 0x07, "a new read latches 07 with 842");

    vt_model_spw_tc_received(0x08, 900, 920, 0, 1);
    vt_model_spw_tc_received(0x08, 1000, 1020, 1, 0);
    check(reg_on(1100, TC_RX) == 0x0707 && reg(TC_COUNT0) == (3u | 1u << 16), "bad parity after it or out of Run: nothing");
    vt_model_spw_tc_received(0x3F, 1200, 1220, 1, 1);
    vt_model_spw_tc_received(0x00, 1300, 1320, 1, 1);
    check(reg_on(1330, TC_RX) == 0 && reg_on(1331, TC_TIME_LO) == 1302, "3F then 00 wraps to a valid tick");
    advance(1410);
    vt_model_spw_tc_received(0x01, 1400, 1402, 1, 1);
    check(!no_model_message(), "a code told after its tick m is refused");
}

/* ---------------------------------------------------------------- RMAP target */

enum {
    RMAP_CTRL = 0x168,
    RMAP_STATUS = 0x16C,
    RMAP_COUNT0 = 0x170,
    RMAP_COUNT1 = 0x174,
    RMAP_COUNT2 = 0x178,
    CFG_CRC = 0x018,
    CFG_BOUND = 0x01C,
    MON_THRESHOLD = 0x110,
    TARGET = 0xFE,
    INITIATOR = 0x67,
    KEY = 0x00,
    SPACING = 20
};

enum { KIND_DATA, KIND_EOP, KIND_EEP };

/* CRC-8 by the bit stream: each byte least significant bit first, the remainder of M(x) x^8 by x^8 + x^2 + x + 1 */
static uint8_t crc8_by_division(const uint8_t *bytes, unsigned length)
{
    unsigned remainder = 0;
    uint8_t out = 0;

    for (unsigned i = 0; i < length; i++)
        for (int b = 0; b < 8; b++) {
            unsigned top = ((remainder >> 7) & 1) ^ ((bytes[i] >> b) & 1);
            remainder = (remainder << 1) & 0xFF;
            if (top)
                remainder ^= 0x07;
        }
    /* the byte carries the term of x^7 in bit 0 */
    for (int b = 0; b < 8; b++)
        out |= (uint8_t)(((remainder >> (7 - b)) & 1) << b);
    return out;
}

static void test_rmap_crc(void)
{
    uint8_t byte, bytes[64];
    int table_ok = 1;

    printf("RMAP: CRC-8\n");
    for (unsigned n = 0; n < 256; n++) {
        byte = (uint8_t)n;
        table_ok &= vt_model_rmap_crc8(&byte, 1) == crc8_by_division(&byte, 1);
    }
    check(table_ok, "every byte from register 0 matches the division by the bit stream");

    /* x^7 (byte 0x01) times x^8 leaves x^7 + x^3 + 1, which is 0x91 with x^7 in bit 0 */
    byte = 0x01;
    check(vt_model_rmap_crc8(&byte, 1) == 0x91, "byte 0x01 gives 0x91, worked by hand");
    byte = 0x04;
    check(vt_model_rmap_crc8(&byte, 1) == 0x07, "byte 0x04 gives 0x07");
    for (int i = 0; i < 64; i++)
        bytes[i] = (uint8_t)(i * 37 + 5);
    check(vt_model_rmap_crc8(bytes, 64) == crc8_by_division(bytes, 64), "64 bytes match the division");
    {
        uint8_t with[65];
        memcpy(with, bytes, 64);
        with[64] = vt_model_rmap_crc8(bytes, 64);
        check(vt_model_rmap_crc8(with, 65) == 0, "a string followed by its CRC leaves 0");
    }
}

/* Command bytes: header with its CRC, and for a write the data and the data CRC */
static int command(uint8_t *b, int instruction, int key, const uint8_t *reply_address, int tid, uint32_t address,
                   unsigned length, const uint32_t *data)
{
    int n = 0, ra = 4 * (instruction & 3), start;

    b[n++] = TARGET;
    b[n++] = 0x01;
    b[n++] = (uint8_t)instruction;
    b[n++] = (uint8_t)key;
    for (int i = 0; i < ra; i++)
        b[n++] = reply_address ? reply_address[i] : 0;
    b[n++] = INITIATOR;
    b[n++] = (uint8_t)(tid >> 8);
    b[n++] = (uint8_t)tid;
    b[n++] = 0;
    for (int k = 3; k >= 0; k--)
        b[n++] = (uint8_t)(address >> (8 * k));
    for (int k = 2; k >= 0; k--)
        b[n++] = (uint8_t)(length >> (8 * k));
    b[n] = crc8_by_division(b, (unsigned)n);
    n++;
    if (instruction & 0x20) {
        start = n;
        for (unsigned w = 0; w < length / 4; w++)
            for (int k = 3; k >= 0; k--)
                b[n++] = (uint8_t)(data[w] >> (8 * k));
        b[n] = crc8_by_division(b + start, (unsigned)(n - start));
        n++;
    }
    return n;
}

/* Hand the model a packet whose characters reach the port every SPACING ticks from k, and return the end's k */
static long long send(const uint8_t *b, int n, int end, long long k)
{
    for (int i = 0; i < n; i++)
        vt_model_rmap_char(KIND_DATA, b[i], k + (long long)SPACING * i);
    if (end >= 0)
        vt_model_rmap_char(end, 0, k + (long long)SPACING * n);
    return k + (long long)SPACING * n;
}

/* Step to tick t and take the reply the model has ready, or -1 */
static int reply_at(long long t, uint8_t *bytes, long long *ready)
{
    long long earliest;
    int n;

    advance(t);
    n = vt_model_rmap_reply(ready, &earliest);
    for (int i = 0; i < n; i++)
        bytes[i] = (uint8_t)vt_model_rmap_reply_byte(i);
    return n;
}

static void rmap_scenario(void)
{
    scenario(1);
    spw_write(1, SPW_CTRL, SPW_ENABLE);
}

static void test_rmap_write(void)
{
    uint8_t b[300], reply[300];
    uint32_t data[2] = { 0x12345678u, 0x9ABCDEF0u };
    long long end, ready;
    int n;

    printf("RMAP: writes\n");

    /* write without verify, no reply: byte 19 read on 103 + 19 * 20 = 483, access set up on 484 */
    rmap_scenario();
    n = command(b, 0x60, KEY, NULL, 0x1234, CFG_CRC, 4, data);
    check(n == 21, "a one-word write is 21 bytes");
    end = send(b, n, KIND_EOP, 100);
    advance(484);
    check(reg(CFG_CRC) == 0, "a read started on 483 sees the old word");
    advance(487);
    check(reg(CFG_CRC) == 0x12345678u, "one started on 486, the first free tick after the answer on 485, the new");
    advance(end + 3);
    check(reg(RMAP_STATUS) == 0 && vt_model_rmap_state(0) == 0, "the command has not ended when its EOP is read");
    advance(end + 5);
    check(vt_model_rmap_state(11) == end + 4 && reg(RMAP_STATUS) == 0, "it ends on the tick after its EOP is read");
    advance(end + 6);
    check(reg(RMAP_STATUS) == 0x12340000u, "and RMAP_STATUS shows it from the next");
    advance(end + 9);
    check(reg(RMAP_COUNT0) == 1 && vt_model_rmap_state(6) == 1, "counted as done, with one access");
    check(vt_model_rmap_reply(&ready, &ready) == -1, "and no reply");

    /* incrementing write with reply and a reply address 00 00 00 05 (zeros stripped) */
    rmap_scenario();
    {
        const uint8_t address[4] = { 0, 0, 0, 5 };
        n = command(b, 0x6D, KEY, address, 7, MON_THRESHOLD, 8, data);
    }
    end = send(b, n, KIND_EOP, 100);
    n = reply_at(end + 4, reply, &ready);
    check(n == 9 && ready == end + 4, "a write reply of 9 bytes is ready on the tick after the EOP is read");
    check(reply[0] == 5 && reply[1] == INITIATOR && reply[2] == 0x01 && reply[3] == 0x2D && reply[4] == 0 &&
              reply[5] == TARGET && reply[6] == 0 && reply[7] == 7 && reply[8] == crc8_by_division(reply + 1, 7),
          "reply address 5 alone, instruction 0x2D, status 0, target, transaction 7, CRC from the initiator");
    check(reg(MON_THRESHOLD) == 0x12345678u && reg(MON_THRESHOLD + 4) == 0x9ABCDEF0u, "both words written");
    advance(end + 400);
    check(reg(RMAP_STATUS) == 0 && vt_model_rmap_state(0) == 0, "the command waits for its reply");
    vt_model_rmap_reply_sent(end + 400);
    advance(end + 402);
    check(reg(RMAP_STATUS) == 7u << 16, "RMAP_STATUS from the tick after the reply counts as sent");
    advance(end + 410);
    check(reg(RMAP_COUNT0) == 1 && reg(RMAP_COUNT2) == 1, "done and reply sent counted");

    /* verified single-address write: the access waits for the EOP, then two accesses of one address */
    rmap_scenario();
    n = command(b, 0x78, KEY, NULL, 9, CFG_CRC, 8, data);
    end = send(b, n, KIND_EOP, 100);
    advance(end + 4);
    check(reg(CFG_CRC) == 0 && vt_model_rmap_state(6) == 0, "nothing written before the EOP is read");
    advance(end + 8);
    check(vt_model_rmap_state(6) == 2 && reg(CFG_CRC) == 0x9ABCDEF0u,
          "accesses on end + 4 and end + 6, the second word last into one address");
    n = reply_at(end + 8, reply, &ready);
    check(n == 8 && ready == end + 8, "reply ready on the tick after the last answer");
}

static void test_rmap_read(void)
{
    uint8_t b[300], reply[300];
    long long end, ready;
    int n;

    printf("RMAP: reads\n");
    rmap_scenario();
    spw_write(5, CFG_CRC, 0xCAFEF00Du);
    n = command(b, 0x4C, KEY, NULL, 0x0102, CFG_CRC, 8, NULL);
    check(n == 16, "a read command is 16 bytes");
    end = send(b, n, KIND_EOP, 100);
    n = reply_at(end + 8, reply, &ready);
    check(n == 21 && ready == end + 8, "reply of 12 + 8 + 1 bytes ready after accesses on end + 4 and + 6");
    check(reply[0] == INITIATOR && reply[2] == 0x0C && reply[3] == 0 && reply[5] == 1 && reply[6] == 2 &&
              reply[7] == 0 && reply[8] == 0 && reply[9] == 0 && reply[10] == 8 &&
              reply[11] == crc8_by_division(reply, 11),
          "header of the read reply: reserved byte, length 8, CRC");
    check(reply[12] == 0xCA && reply[15] == 0x0D && reply[16] == 0 && reply[17] == 0 && reply[18] == 0x04 &&
              reply[19] == 0 && reply[20] == crc8_by_division(reply + 12, 8),
          "data most significant byte first, CFG_BOUND 0x400 next, data CRC");

    /* TIME_LO and TIME_HI in one incrementing read, and an APB read of TIME_HI between keeps its own latch */
    rmap_scenario();
    n = command(b, 0x4C, KEY, NULL, 3, 0x040, 8, NULL);
    end = send(b, n, KIND_EOP, 100);
    n = reply_at(end + 8, reply, &ready);
    check(n == 21 && reply[12] == 0 && reply[13] == 0 && reply[14] == (uint8_t)((end + 4) >> 8) &&
              reply[15] == (uint8_t)(end + 4),
          "TIME_LO reads its start tick, end + 4");
    check(reg(0x044) == 0, "the APB latch is untouched");
}

/* A tick count deposited near a carry of its low word, read by APB and RMAP and taken by captures */
static void test_time_preset(void)
{
    svBitVecVal beat0[2], beat1[2], beat2[2], record[16];
    uint8_t b[300], reply[300];
    long long end, ready;
    int n;

    printf("Tick count preset\n");

    /* count from 0x1_FFFF_FFF0 on tick 10, so the low word carries on tick 26 */
    scenario(0);
    advance(10);
    vt_model_time_preset(10, 0x1FFFFFFF0ull);
    check(reg_on(10, 0x040) == 0xFFFFFFF0u && reg_on(12, 0x044) == 1, "the preset reads on its own tick");
    check(reg_on(25, 0x040) == 0xFFFFFFFFu, "low word 0xFFFFFFFF on tick 25");
    check(reg_on(27, 0x044) == 1, "TIME_HI keeps the high word latched on tick 25");
    check(reg_on(28, 0x040) == 2 && reg_on(30, 0x044) == 2, "a new read on tick 28 latches the carried high word");

    /* a strobe and a message after the carry carry the preset count */
    scenario(0);
    advance(5);
    vt_model_time_preset(5, 0x3FFFFFFC0ull);
    tower_pulse(0, 20, 20);
    pps_tick = 150;
    advance(60);
    check(vt_model_pop_msg(beat0, beat1, beat2) == 1 && beat1[0] == 0xFFFFFFF7u && beat1[1] == 3,
          "message of the accept on tick 60 reads 0x3_FFFF_FFF7");
    advance(1020);
    check(vt_model_pop_rec(record) == 1 && record[0] == 0xFFFFFFF7u && record[1] == 3, "its record too");
    check(reg(0x060) == 0x54 && reg(0x064) == 4, "strobe on tick 153 captures 0x4_0000_0054");
    check(no_model_message(), "no model message");

    /* captures of time codes on either side of a carry, and the latch between them */
    scenario(0);
    spw_write(10, IRQ_ENABLE, TC_IRQ);
    advance(100);
    vt_model_time_preset(100, 0x200000000ull - 404);
    advance(400);
    vt_model_spw_tc_received(0x01, 500, 520, 1, 1);
    check(reg_on(526, TC_TIME_LO) == 0xFFFFFFFEu, "capture of tick 502 reads 0x1_FFFF_FFFE");
    spw_write(560, IRQ_STATUS, TC_IRQ);
    vt_model_spw_tc_received(0x02, 600, 620, 1, 1);
    check(reg_on(630, TC_TIME_HI) == 1 && reg_on(631, TC_CODE) == 0x01, "HI and CODE keep the capture before the carry");
    check(reg_on(632, TC_TIME_LO) == 0x62 && reg_on(634, TC_TIME_HI) == 2 && reg_on(636, TC_CODE) == 0x02,
          "capture of tick 602 reads 0x2_0000_0062 with code 02");

    /* an 8-byte RMAP read whose low word is read on the last tick before the carry */
    rmap_scenario();
    advance(50);
    vt_model_time_preset(50, 0x1FFFFFFFFull - (420 + 4 - 50));
    n = command(b, 0x4C, KEY, NULL, 4, 0x040, 8, NULL);
    end = send(b, n, KIND_EOP, 100);
    n = reply_at(end + 8, reply, &ready);
    check(end == 420 && n == 21 && reply[12] == 0xFF && reply[13] == 0xFF && reply[14] == 0xFF && reply[15] == 0xFF &&
              reply[16] == 0 && reply[17] == 0 && reply[18] == 0 && reply[19] == 1,
          "RMAP pair read across the carry: 0x1_FFFF_FFFF from the latch");
    check(reg(0x044) == 0 && reg_on(429, 0x040) == 4 && reg_on(431, 0x044) == 2,
          "the APB latch is untouched, then a read on tick 429 takes 0x2_0000_0004");
    check(no_model_message(), "no model message");
    vt_model_time_preset(400, 0);
    check(!no_model_message(), "a preset for a tick already stepped is refused");
}

/* Every command code of the table, each with and without the increment */
static void test_rmap_kinds(void)
{
    uint8_t b[300], reply[300];
    uint32_t data[2] = { 0x0A0B0C0Du, 0x01020304u };
    long long end, ready;
    int n, all = 1;

    printf("RMAP: command kinds\n");
    for (int code = 8; code <= 15; code++) {
        int increment = code & 1, reply_bit = (code >> 1) & 1;
        rmap_scenario();
        n = command(b, 0x40 | code << 2, KEY, NULL, code, MON_THRESHOLD, 8, data);
        end = send(b, n, KIND_EOP, 100);
        n = reply_at(end + 40, reply, &ready);
        if (n > 0)
            vt_model_rmap_reply_sent(end + 40);
        advance(end + 50);
        all &= (n > 0) == reply_bit && (n < 0 || (n == 8 && reply[3] == 0 && reply[2] == code << 2)) &&
               reg(MON_THRESHOLD) == (increment ? data[0] : data[1]) &&
               reg(MON_THRESHOLD + 4) == (increment ? data[1] : 0) && (reg(RMAP_COUNT0) & 0xFFFF) == 1;
    }
    check(all, "writes 1000 to 1111: reply with the reply bit, words at one or two addresses");
    for (int code = 2; code <= 3; code++) {
        rmap_scenario();
        spw_write(3, MON_THRESHOLD, 0x31u);
        spw_write(4, MON_THRESHOLD + 4, 0x32u);
        n = command(b, 0x40 | code << 2, KEY, NULL, code, MON_THRESHOLD, 8, NULL);
        end = send(b, n, KIND_EOP, 100);
        n = reply_at(end + 40, reply, &ready);
        check(n == 21 && reply[15] == 0x31 && reply[19] == (code & 1 ? 0x32 : 0x31),
              code & 1 ? "incrementing read: two words" : "single-address read: one word twice");
    }

    /* only the reply address's leading zeros are removed */
    {
        const uint8_t zeros[8] = { 0 }, inner[8] = { 0, 0, 0, 5, 0, 7, 0, 0 };
        rmap_scenario();
        n = command(b, 0x4A, KEY, zeros, 1, MON_THRESHOLD, 4, NULL);
        end = send(b, n, KIND_EOP, 100);
        n = reply_at(end + 40, reply, &ready);
        check(n == 17 && reply[0] == INITIATOR, "a reply address of eight zeros leaves none");
        rmap_scenario();
        n = command(b, 0x4A, KEY, inner, 1, MON_THRESHOLD, 4, NULL);
        end = send(b, n, KIND_EOP, 100);
        n = reply_at(end + 40, reply, &ready);
        check(n == 22 && reply[0] == 5 && reply[1] == 0 && reply[2] == 7 && reply[3] == 0 && reply[4] == 0 &&
                  reply[5] == INITIATOR && reply[16] == crc8_by_division(reply + 5, 11),
              "00 00 00 05 00 07 00 00 keeps 05 00 07 00 00, and the CRC starts after it");
    }
}

/* A command cut before its header CRC byte, after its second byte, is a header error */
static void test_rmap_cuts(void)
{
    uint8_t b[300];
    int n, counted = 1, irq_ok = 1, silent = 1, short_ok = 1;
    long long end;

    printf("RMAP: cut headers\n");
    for (int cut = 2; cut <= 15; cut++)
        for (int kind = KIND_EOP; kind <= KIND_EEP; kind++) {
            rmap_scenario();
            spw_write(2, IRQ_ENABLE, 1u << 14);
            n = command(b, 0x4C, KEY, NULL, 1, CFG_CRC, 4, NULL);
            (void)n;
            end = send(b, cut, kind, 100);
            advance(end + 4);
            irq_ok &= (reg(0x0F0) & (1u << 14)) == 0;
            advance(end + 6);
            irq_ok &= (reg(0x0F0) & (1u << 14)) != 0;
            advance(end + 10);
            counted &= reg(RMAP_COUNT1) == 1 && reg(RMAP_COUNT0) == 0;
            silent &= vt_model_rmap_state(0) == 0;
        }
    check(counted, "cut after 2 to 15 bytes, the last in place of the CRC byte: one header error each");
    check(irq_ok, "interrupt bit 14 set two ticks after the cutting end is read");
    check(silent, "no command ends");
    for (int cut = 0; cut <= 1; cut++) {
        rmap_scenario();
        n = command(b, 0x4C, KEY, NULL, 1, CFG_CRC, 4, NULL);
        end = send(b, cut, KIND_EOP, 100);
        advance(end + 10);
        short_ok &= reg(RMAP_COUNT1) == 1u << 16;
    }
    check(short_ok, "a packet ending before its second byte is discarded");

    /* the header CRC byte wrong: a header error and no reply */
    rmap_scenario();
    n = command(b, 0x4C, KEY, NULL, 1, CFG_CRC, 4, NULL);
    b[15] ^= 1;
    end = send(b, n, KIND_EOP, 100);
    advance(end + 10);
    check(reg(RMAP_COUNT1) == 1 && vt_model_rmap_state(0) == 0, "a bad header CRC is a header error");
}

/* Every status with what it leaves written */
static void test_rmap_status(void)
{
    uint8_t b[300], reply[300];
    uint32_t data[2] = { 0x11111111u, 0x22222222u };
    long long end, ready;
    int n;
    struct { int instruction, key; uint32_t address; unsigned length; int status; const char *what; } header[] = {
        { 0x0C, KEY, CFG_CRC, 4, 2, "packet type 00 gives status 2" },
        { 0x54, KEY, CFG_CRC, 4, 2, "command code 0101 gives status 2" },
        { 0x4C, 0x55, CFG_CRC, 4, 3, "a wrong key gives status 3" },
        { 0x5C, KEY, CFG_CRC, 4, 10, "read-modify-write gives status 10" },
        { 0x4C, KEY, CFG_CRC + 2, 4, 10, "an unaligned address gives status 10" },
        { 0x4C, KEY, CFG_CRC, 6, 10, "a length of 6 gives status 10" },
        { 0x4C, KEY, CFG_CRC, 260, 10, "a length of 260 gives status 10" },
        { 0x4C, KEY, 0x7FFC, 8, 10, "an incrementing read past 0x7FFC gives status 10" },
        { 0x48, KEY, 0x7FFC, 8, 0, "a single-address read of 0x7FFC passes the header" },
        { 0x54, 0x55, CFG_CRC, 4, 2, "status 2 comes before 3" },
        { 0x5C, 0x55, CFG_CRC, 4, 3, "and 3 before 10" },
    };

    printf("RMAP: statuses\n");
    for (unsigned i = 0; i < sizeof header / sizeof header[0]; i++) {
        rmap_scenario();
        n = command(b, header[i].instruction, header[i].key, NULL, 0x55AA, header[i].address, header[i].length, NULL);
        end = send(b, n, KIND_EOP, 100);
        advance(end + 20);
        n = vt_model_rmap_reply(&ready, &ready);
        if (n > 0)
            vt_model_rmap_reply_sent(end + 20);
        advance(end + 30);
        check((int)(reg(RMAP_STATUS) & 0xFF) == header[i].status && (header[i].status != 0 || n > 0),
              header[i].what);
    }

    /* extended address */
    rmap_scenario();
    n = command(b, 0x4C, KEY, NULL, 1, CFG_CRC, 4, NULL);
    b[8] = 1;
    b[15] = crc8_by_division(b, 15);
    end = send(b, n, KIND_EOP, 100);
    n = reply_at(end + 40, reply, &ready);
    check(n == 13 && reply[3] == 10 && reply[7] == 0 && reply[10] == 0 && reply[12] == 0,
          "extended address 1: status 10, a read reply with length 0, no data, data CRC 0");

    /* data CRC: verified writes nothing, a plain write both words */
    for (int verify = 0; verify <= 1; verify++) {
        rmap_scenario();
        n = command(b, verify ? 0x7C : 0x6C, KEY, NULL, 1, MON_THRESHOLD, 8, data);
        b[n - 1] ^= 0x80;
        end = send(b, n, KIND_EOP, 100);
        n = reply_at(end + 40, reply, &ready);
        check(n == 8 && reply[3] == 4 && reg(MON_THRESHOLD) == (verify ? 0 : 0x11111111u) &&
                  reg(MON_THRESHOLD + 4) == (verify ? 0 : 0x22222222u),
              verify ? "bad data CRC with verify: status 4, nothing written" : "without verify: status 4, both written");
    }

    /* early EOP after five data bytes: one whole word before it without verify */
    for (int verify = 0; verify <= 1; verify++) {
        rmap_scenario();
        n = command(b, verify ? 0x7C : 0x6C, KEY, NULL, 1, MON_THRESHOLD, 8, data);
        end = send(b, 21, KIND_EOP, 100);
        n = reply_at(end + 40, reply, &ready);
        check(n == 8 && reply[3] == 5 && reg(MON_THRESHOLD) == (verify ? 0 : 0x11111111u) &&
                  reg(MON_THRESHOLD + 4) == 0,
              verify ? "early EOP with verify: status 5, nothing written" : "without verify: status 5, the whole word written");
    }

    /* EEP after the header: status 7 */
    for (int verify = 0; verify <= 1; verify++) {
        rmap_scenario();
        n = command(b, verify ? 0x7C : 0x6C, KEY, NULL, 1, MON_THRESHOLD, 8, data);
        end = send(b, 24, KIND_EEP, 100);
        n = reply_at(end + 40, reply, &ready);
        check(n == 8 && reply[3] == 7 && reg(MON_THRESHOLD) == (verify ? 0 : 0x11111111u) &&
                  reg(MON_THRESHOLD + 4) == (verify ? 0 : 0x22222222u),
              verify ? "EEP on the data CRC with verify: status 7, nothing written" : "without verify: status 7, both words written");
    }

    /* too much data after a write's data CRC and after a read's header */
    for (int verify = 0; verify <= 1; verify++) {
        rmap_scenario();
        n = command(b, verify ? 0x7C : 0x6C, KEY, NULL, 1, MON_THRESHOLD, 8, data);
        b[n] = 0x99;
        end = send(b, n + 1, KIND_EOP, 100);
        n = reply_at(end + 40, reply, &ready);
        check(n == 8 && reply[3] == 6 && reg(MON_THRESHOLD) == (verify ? 0 : 0x11111111u),
              verify ? "a byte after the data CRC with verify: status 6, nothing written" : "without verify: status 6, every word written");
    }
    rmap_scenario();
    n = command(b, 0x4C, KEY, NULL, 1, CFG_CRC, 4, NULL);
    b[n] = 0x99;
    end = send(b, n + 1, KIND_EOP, 100);
    n = reply_at(end + 40, reply, &ready);
    check(n == 13 && reply[3] == 6 && vt_model_rmap_state(6) == 0, "a byte after a read's header: status 6, no access");

    /* a refused word stops the command: a write to 0x004 (BUILD, read-only) second */
    rmap_scenario();
    n = command(b, 0x6C, KEY, NULL, 1, 0x000, 8, data);
    end = send(b, n, KIND_EOP, 100);
    n = reply_at(end + 40, reply, &ready);
    check(n == 8 && reply[3] == 10 && vt_model_rmap_state(6) == 1, "a write to ID refused on the first word: status 10");
    rmap_scenario();
    {
        uint32_t words[2] = { 0xAAAA5555u, 0x12345678u };
        n = command(b, 0x7C, KEY, NULL, 1, CFG_BOUND, 8, words);
    }
    end = send(b, n, KIND_EOP, 100);
    n = reply_at(end + 8, reply, &ready);
    check(n == 8 && reply[3] == 10 && reg(CFG_BOUND) == 0x5555u && vt_model_rmap_state(6) == 2,
          "a verified write whose second word (CFG_STATUS) is refused: the first word written");

    /* SPW_CTRL refuses an enabled identifier outside 0xF0 to 0xFE over RMAP too */
    rmap_scenario();
    {
        uint32_t word = 0x12000005u;
        n = command(b, 0x6C, KEY, NULL, 1, 0x120, 4, &word);
    }
    end = send(b, n, KIND_EOP, 100);
    n = reply_at(end + 40, reply, &ready);
    check(n == 8 && reply[3] == 10 && reg(SPW_CTRL) == SPW_ENABLE, "SPW_CTRL with identifier 0x12 enabled: status 10");
}

/* APB and RMAP take turns at a free block, the one that did not start the last access first */
static void test_rmap_turns(void)
{
    uint8_t b[300];
    uint32_t data[1] = { 0x01020304u };
    long long end, setup;
    unsigned value;
    int n;

    printf("RMAP: two masters\n");

    /* APB wrote SPW_CTRL last, so the target's access set up on 484 goes first and APB starts on 486 */
    rmap_scenario();
    n = command(b, 0x60, KEY, NULL, 1, CFG_CRC, 4, data);
    end = send(b, n, KIND_EOP, 100);
    advance(483);
    vt_model_apb_setup(484, 0, CFG_CRC);
    advance(485);
    check(vt_model_apb_start() == -1, "APB set up on 484 waits while the target's access runs");
    advance(486);
    check(vt_model_apb_start() == 486 && vt_model_rmap_state(12) == 1, "and starts on 486, after the answer on 485");
    advance(487);
    vt_model_apb_read(CFG_CRC, &value);
    check(value == 0x01020304u, "reading the word written, as of its own start tick");
    advance(end + 10);

    /* a verified write of two words: APB, which did not start the last access, wins the tie with the second */
    {
        uint32_t words[2] = { 0xA1u, 0xB2u };
        n = command(b, 0x7C, KEY, NULL, 2, MON_THRESHOLD, 8, words);
    }
    end = send(b, n, KIND_EOP, end + 100);
    setup = end + 3 + 3;
    advance(setup - 1);
    check(vt_model_rmap_state(6) == 2, "the first word's access is answered on end + 5");
    vt_model_apb_setup(setup, 0, MON_THRESHOLD + 4);
    advance(setup);
    check(vt_model_apb_start() == setup, "APB set up with the second word's access goes first");
    advance(setup + 1);
    vt_model_apb_read(MON_THRESHOLD + 4, &value);
    check(value == 0, "and reads the word before the target writes it");
    advance(setup + 4);
    check(vt_model_rmap_state(6) == 3 && reg(MON_THRESHOLD + 4) == 0xB2u, "the target's access starts on the tick after");
}

static void test_rmap_link(void)
{
    uint8_t b[300], reply[300];
    long long end, ready;
    int n;

    printf("RMAP: link and control\n");

    /* a reply waiting when APB clears the enable is dropped on the first tick the enable is clear */
    rmap_scenario();
    n = command(b, 0x4C, KEY, NULL, 1, CFG_CRC, 4, NULL);
    end = send(b, n, KIND_EOP, 100);
    n = reply_at(end + 10, reply, &ready);
    spw_write(end + 20, SPW_CTRL, 0);
    advance(end + 30);
    check(vt_model_rmap_state(5) == 1 && vt_model_rmap_state(11) == end + 21, "dropped on the tick after the access");

    /* an RMAP write clearing the enable: the command ends first, the enable clears from the next tick */
    rmap_scenario();
    {
        uint32_t word = 0x00000200u;
        n = command(b, 0x6C, KEY, NULL, 4, 0x120, 4, &word);
    }
    end = send(b, n, KIND_EOP, 100);
    n = reply_at(end + 4, reply, &ready);
    advance(end + 100);
    check(reg(SPW_CTRL) == 0x201u, "the write takes effect with the enable kept");
    check(vt_model_rmap_link_clear() == -1, "no clear told before the command ends");
    vt_model_rmap_reply_sent(end + 100);
    check(vt_model_rmap_link_clear() == end + 101, "the end tick tells the clear of the tick after");
    advance(end + 101);
    check(reg(SPW_CTRL) == 0x201u, "the enable still set on the end tick");
    advance(end + 102);
    check(reg(SPW_CTRL) == 0x200u, "as a read started then shows");

    /* RMAP_CTRL applies from the next packet: logical address 0x42 written over RMAP */
    rmap_scenario();
    {
        uint32_t word = 0x00004201u;
        n = command(b, 0x60, KEY, NULL, 4, RMAP_CTRL, 4, &word);
    }
    end = send(b, n, KIND_EOP, 100);
    n = command(b, 0x60, KEY, NULL, 5, CFG_CRC, 4, &(uint32_t){ 7 });
    end = send(b, n, KIND_EOP, end + 20);
    advance(end + 10);
    check(reg(RMAP_CTRL) == 0x4201u && reg(RMAP_COUNT1) == 1u << 16 && reg(CFG_CRC) == 0,
          "the next command to 0xFE is discarded");

    /* a command cut by the link's exit: status 7 and its reply dropped */
    rmap_scenario();
    n = command(b, 0x7C, KEY, NULL, 1, CFG_CRC, 8, (uint32_t[]){ 1, 2 });
    end = send(b, 20, -1, 100);
    advance(end + 60);
    vt_model_spw_down(end + 10, end + 14);
    advance(end + 80);
    check(vt_model_rmap_state(5) == 1 && vt_model_rmap_state(9) == 7, "status 7 and the reply dropped");

    /* message protocol identifier ahead of the message after the address byte */
    rmap_scenario();
    spw_write(10, SPW_CTRL, 0xF5000000u | 0x3300u | 7u);
    advance(20);
    {
        int head = 0;
        n = vt_model_spw_head(11, &head);
        check(n == 2 && head == (0x33 | 0xF5 << 8), "a packet started on 11 carries the address byte and 0xF5");
        n = vt_model_spw_head(10, &head);
        check(n == 0, "one started on 10 carries neither");
    }
}

static void test_speed(void)
{
    clock_t start;
    double seconds;
    long long ticks = 200000;
    uint32_t seed = 1;

    printf("Speed\n");
    vt_model_init(0);
    memset(lines, 0, sizeof lines);
    start = clock();
    for (long long t = 0; t < ticks; t++) {
        seed = seed * 1664525u + 1013904223u;
        if ((seed >> 24) < 4)
            lines[(seed >> 8) % LINE_WORDS] ^= 1u << ((seed >> 3) & 31);
        lines[LINE_WORDS - 1] &= 0xFF;
        vt_model_step(lines, 0, 0, 1, 1);
    }
    seconds = (double)(clock() - start) / CLOCKS_PER_SEC;
    printf("  %.1f million channel-ticks per second\n", ticks * 584.0 / seconds / 1e6);
    check(ticks * 584.0 / seconds > 1e6, "faster than one million channel-ticks per second");
}

int main(void)
{
    test_crc();
    test_secded();
    test_latency();
    test_stretch();
    test_window_and_pileup();
    test_commit();
    test_delay();
    test_hold();
    test_rollback();
    test_monitor();
    test_interrupts();
    test_command_status();
    test_walk_accesses();
    test_inject_arm_tick();
    test_restart();
    test_inflight();
    test_word_history();
    test_copy_vote();
    test_copy_restart();
    test_copy_masks();
    test_copy_refusals();
    test_copy_saturation();
    test_copy_detector();
    test_filter_image();
    test_distance();
    test_set_class();
    test_span();
    test_sample();
    test_readout_image();
    test_readout_scopes();
    test_neighbours();
    test_enables();
    test_empty_set();
    test_window_length();
    test_window_edge();
    test_readout_quiet();
    test_cal_image();
    test_cal_link();
    test_cal_open();
    test_cal_sum();
    test_cal_timeout();
    test_cal_primitives();
    test_cal_stretch();
    test_cal_sources();
    test_cal_delay();
    test_cal_energy();
    test_cal_monitor();
    test_cal_saturation();
    test_spw_registers();
    test_spw_routes();
    test_spw_release();
    test_spw_abandon();
    test_tc_registers();
    test_tc_counter();
    test_tc_send();
    test_tc_receive();
    test_rmap_crc();
    test_rmap_write();
    test_rmap_read();
    test_time_preset();
    test_rmap_kinds();
    test_rmap_cuts();
    test_rmap_status();
    test_rmap_turns();
    test_rmap_link();
    test_speed();
    printf("%s: %d failure%s\n", failures ? "FAIL" : "PASS", failures, failures == 1 ? "" : "s");
    return failures ? 1 : 0;
}
