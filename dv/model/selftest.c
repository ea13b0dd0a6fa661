/* Reference model self-test */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "vt_model.h"

enum { LARGE_LINES = 584, LINE_WORDS = 19 };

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
    unsigned n = 0;
    uint32_t words[512];
    int count = 0;

    words[count++] = 0x000F03C0u;
    words[count++] = 0;
    words[count++] = 1;
    words[count++] = 0x00000F01u;
    words[count++] = class0;
    for (int i = 1; i < 4; i++)
        words[count++] = 0x001FF210u;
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
        check(vt_model_image_words() == (small ? 182 : 308) && vt_model_ecc_words() == (small ? 132 : 176) &&
                  n == 4u * (unsigned)vt_model_image_words(),
              label);
        uint32_t ours = vt_model_image_crc(0), theirs = crc_by_table(image, n);
        snprintf(label, sizeof label, "%s default image CRC 0x%08X both ways", small ? "small" : "large", ours);
        check(ours == theirs, label);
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
static int accepted[4096];

static void set_line(int channel, int value)
{
    if (value)
        lines[channel / 32] |= 1u << (channel % 32);
    else
        lines[channel / 32] &= ~(1u << (channel % 32));
}

/* Drive tower 0 pairs 0 to 2, both planes, for the given capture ticks */
static void tower_pulse(int tower, int pairs_per_tower, int value)
{
    for (int p = 0; p < 3; p++) {
        set_line((tower * pairs_per_tower + p) * 2, value);
        set_line((tower * pairs_per_tower + p) * 2 + 1, value);
    }
}

static long long pulse_first = -1, pulse_last = -1;

static void step_once(long long t, int pps)
{
    tower_pulse(0, 12, t >= pulse_first && t <= pulse_last);
    accepted[t] = vt_model_step(lines, pps, 0, 0, 0);
}

static void run(long long from, long long to, long long pulse_from, long long pulse_to, int pps_tick)
{
    pulse_first = pulse_from;
    pulse_last = pulse_to;
    for (long long t = from; t < to; t++)
        step_once(t, t == pps_tick);
}

static int first_accept(long long from, long long to)
{
    for (long long t = from; t < to; t++)
        if (accepted[t])
            return (int)t;
    return -1;
}

static void test_latency(void)
{
    svBitVecVal beat0[2], beat1[2], record[16];

    printf("Latency and events\n");
    memset(lines, 0, sizeof lines);
    vt_model_init(0);
    run(0, 1100, 20, 20, 2000);
    check(first_accept(0, 1100) == 60 && first_accept(61, 1100) < 0, "pulse captured on tick 20 accepted on tick 60 only");

    vt_model_init(0);
    run(0, 61, 20, 20, 2000);
    check(vt_model_pop_msg(beat0, beat1) == 1, "message due on its accept tick");
    check(beat0[0] == 0 && beat0[1] == 0x01000000u && beat1[0] == 60 && beat1[1] == 0,
          "message: sequence 0, epoch 0, engine 0, word TKR, tick 60");
    run(61, 1019, -1, -1, 2000);
    check(vt_model_pop_rec(record) == 0, "record not due before A + L (1020)");
    run(1019, 1021, -1, -1, 2000);
    check(vt_model_pop_rec(record) == 1, "record due on A + L");
    check(record[0] == 60 && record[2] == beat0[0] && record[3] == beat0[1] && record[4] == 1 && record[6] == 0,
          "record: tick, message beat, tower vector 1, first pair 0");
}

static void test_window_and_counters(void)
{
    unsigned value;

    printf("Window and counters\n");
    memset(lines, 0, sizeof lines);
    vt_model_init(0);

    /* second pulse lands in the window of the first */
    run(0, 100, 20, 20, 150);
    run(100, 260, 100, 100, 150);
    check(first_accept(0, 260) == 60 && first_accept(61, 260) < 0, "second request inside the window is lost");

    /* strobe on 153, captured covering ticks 0 to 153 */
    vt_model_apb_read(0x050, &value);
    check(value == 1, "one strobe from the PPS edge on tick 150");
    vt_model_apb_read(0x060, &value);
    check(value == 153, "strobe tick 153");
    unsigned live = vt_model_counter(0, 2), window = vt_model_counter(0, 3), lost = vt_model_counter(0, 7);
    check(live + window + vt_model_counter(0, 4) + vt_model_counter(0, 5) + vt_model_counter(0, 6) == 154,
          "live plus dead equals 154 ticks");
    check(window == 153 - 60 && lost == 1, "dead window 93, lost window 1");
}

/* Write a staging word, arm and commit; returns the decision tick */
static long long commit_case(uint32_t class0, int check_timing, int pulse_offset, int pulse_length)
{
    uint8_t image[4 * 512];
    unsigned n = default_image_bytes(0, image, class0), value;
    long long t = 0, arm_access, commit_access;

    /* the decision tick is 415 */
    memset(lines, 0, sizeof lines);
    vt_model_init(0);
    pulse_first = pulse_length ? 415 + pulse_offset : -1;
    pulse_last = pulse_first + pulse_length - 1;
    for (; t < 100; t++)
        step_once(t, 0);

    step_once(t, 0);
    vt_model_apb_write(0x1000 + 4 * 0x010, class0, 0xF);
    t++;
    step_once(t, 0);
    vt_model_apb_write(0x018, crc_by_table(image, n), 0xF);
    t++;
    step_once(t, 0);
    arm_access = t++;
    vt_model_apb_write(0x010, 1, 0xF);

    /* armed from w + N + 3 */
    for (; t < arm_access + 308 + 3; t++)
        step_once(t, 0);
    vt_model_apb_read(0x020, &value);
    if (check_timing)
        check((value & 0x83) == 0x82, "arming and locked on w + N + 2");
    step_once(t, 0);
    vt_model_apb_read(0x020, &value);
    t++;
    if (check_timing)
        check((value & 0x83) == 0x81, "armed on w + N + 3");

    step_once(t, 0);
    commit_access = t++;
    vt_model_apb_write(0x014, 0x5654434B, 0xF);

    /* quiet, so the command tick is the decision tick */
    step_once(t, 0);
    t++;
    vt_model_apb_read(0x020, &value);
    if (check_timing)
        check((value & 0x4) && (value >> 16) == 0, "pending with epoch 0 on the decision tick");
    step_once(t, 0);
    t++;
    vt_model_apb_read(0x020, &value);
    if (check_timing) {
        check((value & 0x85) == 0 && (value >> 16) == 1, "epoch 1, unlocked, nothing pending on D + 1");
        vt_model_apb_read(0x1800 + 4 * 0x010, &value);
        check(value == class0, "active holds the committed class word");
        vt_model_apb_read(0x2000 + 4 * 0x010, &value);
        check(value == 0x001FF210u, "last-good holds the old class word");
    }
    return commit_access + 1;
}

static void steps_from_d1(long long d, long long to, int pps_tick)
{
    for (long long t = d + 2; t < to; t++)
        step_once(t, t == pps_tick);
}

static void test_commit(void)
{
    long long d;
    uint32_t filter3 = 0x001FF010u | (3u << 9);

    printf("Commit, block and filter\n");
    d = commit_case(filter3, 1, 0, 0);
    check(d == 415, "decision tick 415 is the commit's command tick");

    /* rise on aligned D - 4 is request tick D + 8: blocked */
    d = commit_case(filter3, 0, -4, 3);
    steps_from_d1(d, d + 200, (int)(d + 100));
    check(first_accept(d + 2, d + 200) < 0, "rise on request tick D + 8 forms nothing");
    check(vt_model_counter(0, 6) == 9, "nine Config ticks from D + 28 to D + 36");

    /* rise on aligned D - 3 is request tick D + 9: accepted on D + 37 */
    d = commit_case(filter3, 0, -3, 3);
    steps_from_d1(d, d + 200, -1);
    check(first_accept(d + 2, d + 200) == d + 37, "rise on request tick D + 9 accepted on D + 37");

    /* a two-tick pulse does not pass a filter of 3, a three-tick pulse keeps its first tick */
    d = commit_case(filter3, 0, 20, 2);
    steps_from_d1(d, d + 200, -1);
    check(first_accept(d + 2, d + 200) < 0, "two-sample pulse removed by F = 3");
    d = commit_case(filter3, 0, 20, 3);
    steps_from_d1(d, d + 200, -1);
    check(first_accept(d + 2, d + 200) == d + 60, "three-sample pulse accepted 40 ticks after its first sample");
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
    test_window_and_counters();
    test_commit();
    test_speed();
    printf("%s: %d failure%s\n", failures ? "FAIL" : "PASS", failures, failures == 1 ? "" : "s");
    return failures ? 1 : 0;
}
