/* Streaming-scan network reference model self-test */
#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rlb_ssn_core.h"
#include "rlb_ssn_model.h"

#define MAX_TRACE (1 << 16)
#define MAX_WORDS (1 << 15)

static int passed;
static int failed;
static int case_failures;

#define CHECK(cond, ...)                                                                           \
    do {                                                                                           \
        if (!(cond)) {                                                                             \
            case_failures++;                                                                       \
            printf("  FAIL %s:%d: ", __FILE__, __LINE__);                                          \
            printf(__VA_ARGS__);                                                                   \
            printf("\n");                                                                          \
        }                                                                                          \
    } while (0)

typedef struct {
    uint8_t scan, shift, capture, finished, fail;
    uint32_t chan_in, count, pattern, shift_index, mask, chan_out;
} pins_t;

typedef struct {
    int valid, active, done, pass, fail;
    uint64_t data;
    uint32_t status, cfg_error, progress, irq;
    pins_t host[SSM_MAX_HOSTS];
} record_t;

typedef struct {
    int valid;
    uint64_t data;
} input_t;

static record_t *trace;
static input_t *inputs;
static const record_t *drive_pins;
static int64_t now;
static int num_hosts;
static int bus_width;

/* Stimulus: words fed from feed_from on, gaps drawn from a seed */
static const uint64_t *feed_words;
static int64_t feed_count, feed_next, feed_from;
static int feed_gap_percent;
static uint32_t feed_random = 1;

static uint32_t next_random(uint32_t *state)
{
    *state ^= *state << 13;
    *state ^= *state >> 17;
    *state ^= *state << 5;
    return *state;
}

static void begin_case(const char *name)
{
    printf("[test] %s\n", name);
    case_failures = 0;
}

static void end_case(void)
{
    if (case_failures) {
        failed++;
        printf("  failed\n");
    } else {
        passed++;
        printf("  passed\n");
    }
}

static void build(int bw, int hosts, int max_packet, const int *in_lanes, const int *out_lanes,
                  const int *hops)
{
    ssm_build(bw, hosts, max_packet);
    for (int h = 0; h < hosts; h++)
        ssm_host(h, in_lanes[h], out_lanes[h], hops[h]);
    for (int h = 0; h < hosts; h++)
        ssm_set_host(h, 0, 0, 0, 0);
    num_hosts = hosts;
    bus_width = bw;
    now = 0;
    feed_words = NULL;
    feed_count = feed_next = 0;
    feed_from = 1ll << 60;
    feed_gap_percent = 0;
}

/* Run one cycle with the next stimulus and record every prediction */
static void step_with(int rst_n, uint64_t data, int valid)
{
    record_t *r = &trace[now % MAX_TRACE];

    inputs[now % MAX_TRACE].valid = valid;
    inputs[now % MAX_TRACE].data = data;
    CHECK(ssm_cycle(now, rst_n, data, valid) == 0, "ssm_cycle %" PRId64, now);
    ssm_expect_out(now, &r->valid, &r->data);
    ssm_expect_top(now, &r->active, &r->done, &r->pass, &r->fail);
    r->status = ssm_status_at(now);
    r->cfg_error = ssm_cfg_error_at(now);
    r->progress = ssm_progress_at(now);
    r->irq = ssm_irq_events(now);
    for (int h = 0; h < num_hosts; h++) {
        pins_t *p = &r->host[h];
        int scan, shift, capture, finished, fail;

        ssm_expect_host(h, now, &scan, &shift, &capture, &p->chan_in);
        ssm_expect_result(h, now, &finished, &fail, &p->count, &p->pattern, &p->shift_index,
                          &p->mask);
        p->scan = (uint8_t)scan;
        p->shift = (uint8_t)shift;
        p->capture = (uint8_t)capture;
        p->finished = (uint8_t)finished;
        p->fail = (uint8_t)fail;

        /* Drive the DUT-side core as a correct block would, or with given pins */
        if (drive_pins) {
            const pins_t *d = &drive_pins->host[h];

            p->chan_out = ssm_dut_core(h, now, d->scan, d->shift, d->capture, d->chan_in);
        } else {
            p->chan_out = ssm_dut_core(h, now, scan, shift, capture, p->chan_in);
        }
    }
    now++;
}

static void step(void)
{
    uint32_t junk = next_random(&feed_random);

    if (now >= feed_from && feed_next < feed_count) {
        if ((int)(next_random(&feed_random) % 100) >= feed_gap_percent)
            step_with(1, feed_words[feed_next++], 1);
        else
            step_with(1, junk, 0);
        return;
    }
    step_with(1, junk & ((bus_width < 32) ? ((1u << bus_width) - 1) : 0xFFFFFFFFu), junk >> 31);
}

static record_t *at(int64_t t)
{
    return &trace[t % MAX_TRACE];
}

static void run_to(int64_t t)
{
    while (now < t)
        step();
}

/* CTRL write whose decision cycle is the next cycle to run */
static void ctrl_write(int start, int abort)
{
    ssm_ctrl_write(now, start, abort);
    step();
}

/* Start at the next cycle, feed words from A on, run to the idle block */
static int64_t session(const uint64_t *words, int64_t count, int gap_percent, int64_t limit)
{
    int64_t r = now, last_feed = now;

    ctrl_write(1, 0);
    step();
    feed_words = words;
    feed_count = count;
    feed_next = 0;
    feed_gap_percent = gap_percent;
    feed_from = ssm_a_cycle() >= 0 ? ssm_a_cycle() : (1ll << 60);
    while (now < r + limit) {
        step();
        if (feed_next < feed_count)
            last_feed = now;
        if (feed_next == feed_count && ssm_idle_cycle() >= 0 &&
            now > ssm_idle_cycle() + ssm_network_latency() + 2 &&
            now > last_feed + ssm_network_latency() + 2)
            break;
    }
    return r;
}

static void set_cfg(uint32_t packet_bits, uint32_t shift_length, uint32_t capture_packets,
                    uint32_t patterns, uint32_t settle, uint32_t pulses)
{
    ssm_set_session(packet_bits, shift_length, capture_packets, patterns, settle, pulses);
}

/* Out words that left with valid high from cycle first on */
static int64_t out_words(int64_t first, uint64_t *out, int64_t max)
{
    int64_t count = 0;

    for (int64_t t = first; t < now && count < max; t++) {
        if (at(t)->valid)
            out[count++] = at(t)->data;
    }
    return count;
}

static void check_clean(const char *name)
{
    CHECK(ssm_model_errors() == 0, "%s: model error %s", name, ssm_error_text());
    CHECK(ssm_dut_errors() == 0, "%s: %d core-side contract errors", name, ssm_dut_errors());
    for (int h = 0; h < num_hosts; h++)
        CHECK(ssm_core_differ(h) == 0, "%s: host %d core sides differ", name, h);
}

/* Check function */
static void test_check(void)
{
    static const int lanes4[2] = {4, 4}, hops0[2] = {0, 0};

    begin_case("start check causes and the capture-window inequality");
    build(8, 2, 256, lanes4, lanes4, hops0);

    /* SN2: BW 8, PB 12, S 1, C 4, WINDOW 8 gives 60 < 64 */
    set_cfg(12, 1, 4, 1, 2, 2);
    ssm_set_host(0, SSM_MODE_UNLOAD, 0, 4, 4);
    CHECK(ssm_window() == 8, "WINDOW %d", ssm_window());
    CHECK(ssm_cfg_check() == SSM_ERR_WINDOW, "SN2 0x%x", ssm_cfg_check());

    /* Equality accepted, one below refused */
    set_cfg(16, 1, 3, 1, 2, 2);
    CHECK(ssm_cfg_check() == 0, "64 = 64: 0x%x", ssm_cfg_check());
    set_cfg(21, 1, 2, 1, 2, 2);
    CHECK(ssm_cfg_check() == SSM_ERR_WINDOW, "63 < 64: 0x%x", ssm_cfg_check());

    /* One cause at a time from a good configuration */
    set_cfg(16, 4, 3, 10, 2, 2);
    ssm_set_host(0, SSM_MODE_UNLOAD, 0, 4, 4);
    ssm_set_host(1, SSM_MODE_COMPARE, 4, 4, 4);
    CHECK(ssm_cfg_check() == 0, "good 0x%x", ssm_cfg_check());

    ssm_set_host(0, 0, 0, 4, 4);
    ssm_set_host(1, 0, 4, 4, 4);
    CHECK(ssm_cfg_check() == SSM_ERR_NO_HOST, "no host 0x%x", ssm_cfg_check());
    ssm_set_host(1, 3, 4, 4, 4);
    CHECK(ssm_cfg_check() == (SSM_ERR_NO_HOST | SSM_ERR_MODE), "mode 3 0x%x", ssm_cfg_check());
    ssm_set_host(0, SSM_MODE_UNLOAD, 0, 4, 4);
    ssm_set_host(1, SSM_MODE_COMPARE, 4, 4, 4);

    set_cfg(7, 4, 3, 10, 2, 2);
    CHECK(ssm_cfg_check() & SSM_ERR_PACKET_BITS, "PB 7 0x%x", ssm_cfg_check());
    set_cfg(257, 4, 30, 10, 2, 2);
    CHECK(ssm_cfg_check() == SSM_ERR_PACKET_BITS, "PB 257 0x%x", ssm_cfg_check());
    set_cfg(256, 4, 3, 10, 2, 2);
    CHECK(ssm_cfg_check() == 0, "PB 256 0x%x", ssm_cfg_check());

    /* Slice end: compare slice [4, 16) ends exactly at PB 16, then one past */
    set_cfg(16, 4, 3, 10, 2, 2);
    ssm_set_host(1, SSM_MODE_COMPARE, 5, 4, 4);
    CHECK(ssm_cfg_check() == SSM_ERR_SLICE_END, "slice end 0x%x", ssm_cfg_check());
    ssm_set_host(1, SSM_MODE_COMPARE, 4, 4, 4);

    ssm_set_host(0, SSM_MODE_UNLOAD, 0, 5, 4);
    CHECK(ssm_cfg_check() == (SSM_ERR_LANES | SSM_ERR_OVERLAP), "IN 5 0x%x", ssm_cfg_check());
    ssm_set_host(0, SSM_MODE_UNLOAD, 0, 0, 4);
    CHECK(ssm_cfg_check() == SSM_ERR_LANES, "IN 0 0x%x", ssm_cfg_check());
    ssm_set_host(0, SSM_MODE_UNLOAD, 0, 4, 0);
    CHECK(ssm_cfg_check() == SSM_ERR_LANES, "OUT 0 0x%x", ssm_cfg_check());
    ssm_set_host(0, SSM_MODE_UNLOAD, 0, 4, 4);

    set_cfg(16, 0, 3, 10, 2, 2);
    CHECK(ssm_cfg_check() == SSM_ERR_SHIFT_LENGTH, "S 0 0x%x", ssm_cfg_check());
    set_cfg(16, 4097, 3, 10, 2, 2);
    CHECK(ssm_cfg_check() == SSM_ERR_SHIFT_LENGTH, "S 4097 0x%x", ssm_cfg_check());
    set_cfg(16, 4096, 3, 10, 2, 2);
    CHECK(ssm_cfg_check() == 0, "S 4096 0x%x", ssm_cfg_check());
    set_cfg(16, 4, 3, 0, 2, 2);
    CHECK(ssm_cfg_check() == SSM_ERR_PATTERNS, "P 0 0x%x", ssm_cfg_check());
    set_cfg(16, 4, 3, (1u << 24) + 1, 2, 2);
    CHECK(ssm_cfg_check() == SSM_ERR_PATTERNS, "P 2^24 + 1 0x%x", ssm_cfg_check());
    set_cfg(16, 4, 3, 1u << 24, 2, 2);
    CHECK(ssm_cfg_check() == 0, "P 2^24 0x%x", ssm_cfg_check());
    set_cfg(16, 4, 3, 10, 0, 2);
    CHECK(ssm_cfg_check() == SSM_ERR_SETTLE, "SETTLE 0 0x%x", ssm_cfg_check());
    set_cfg(16, 4, 3, 10, 2, 0);
    CHECK(ssm_cfg_check() == SSM_ERR_PULSES, "PULSES 0 0x%x", ssm_cfg_check());
    set_cfg(16, 4, 5, 10, 2, 5);
    CHECK(ssm_cfg_check() == SSM_ERR_PULSES, "PULSES 5 0x%x", ssm_cfg_check());
    set_cfg(16, 4, 4, 10, 2, 4);
    CHECK(ssm_cfg_check() == 0, "PULSES 4, 80 >= 80: 0x%x", ssm_cfg_check());

    /* Overlap: unload against compare, compare against compare */
    set_cfg(16, 4, 3, 10, 2, 2);
    ssm_set_host(1, SSM_MODE_COMPARE, 3, 4, 4);
    CHECK(ssm_cfg_check() == SSM_ERR_OVERLAP, "overlap 0x%x", ssm_cfg_check());
    ssm_set_host(0, SSM_MODE_COMPARE, 3, 4, 4);
    CHECK(ssm_cfg_check() == 0, "compare slices coincide 0x%x", ssm_cfg_check());
    ssm_set_host(0, SSM_MODE_UNLOAD, 0, 4, 4);
    ssm_set_host(1, SSM_MODE_UNLOAD, 4, 4, 4);
    CHECK(ssm_cfg_check() == 0, "adjacent unload slices 0x%x", ssm_cfg_check());
    ssm_set_host(1, 0, 0, 4, 4);
    CHECK(ssm_cfg_check() == 0, "off host ignored 0x%x", ssm_cfg_check());
    end_case();
}

/*
 * Session at BW 8, PB 10, two hosts, worked by hand. Host 0 unloads slice
 * [0, 3) with OUT 2, host 1 compares slice [5, 10). S 2, C 3, P 1, SETTLE 1,
 * PULSES 1: WINDOW 5 and (C + 1) PB = 40 = WINDOW BW. T = 8 packets in 10
 * words, fed in every cycle from A = 17. Word 1 ends host 1's slice of packet
 * 0 (bits 0 and 1) and starts that of packet 1 (bit 7).
 */
static void test_worked_pb10(void)
{
    static const int lanes4[2] = {4, 4}, hops0[2] = {0, 0};
    static const uint64_t words[10] = {0xB5, 0xBC, 0xE7, 0x19, 0x6A, 0xD2, 0x4F, 0x81, 0x5B, 0xC6};
    static const int64_t shift0[4] = {20, 21, 26, 27}, shift1[4] = {25, 26, 31, 32};
    static const uint32_t in0[4] = {0x5, 0x7, 0x3, 0x0}, in1[4] = {0x1, 0x1, 0x0, 0x1};
    uint64_t expect_out[10] = {0xB4, 0xB0, 0xE7, 0x19, 0x6A, 0xD2, 0x43, 0x81, 0xDB, 0xC6};
    ssc_core_t shadow;
    uint32_t sample2_host0, sample2_host1, fail_lanes;

    begin_case("worked session, BW 8, PB 10, two hosts");
    build(8, 2, 64, lanes4, lanes4, hops0);
    CHECK(ssm_network_latency() == 9, "latency %d", ssm_network_latency());
    set_cfg(10, 2, 3, 1, 1, 1);
    ssm_set_host(0, SSM_MODE_UNLOAD, 0, 3, 2);
    ssm_set_host(1, SSM_MODE_COMPARE, 5, 1, 2);
    CHECK(ssm_cfg_check() == 0, "check 0x%x", ssm_cfg_check());
    CHECK(ssm_total_words() == 10, "words %" PRId64, ssm_total_words());
    for (int h = 0; h < 2; h++) {
        for (int lane = 0; lane < 4; lane++)
            ssm_core_length(h, lane, 1);
        ssm_core_fill(h, 77 + h);
    }

    /* Captured sample 2 of each host from the hand-known state before the capture */
    ssc_init(&shadow, 4, 4);
    ssc_fill(&shadow, 77);
    ssc_shift(&shadow, 0x5);
    ssc_shift(&shadow, 0x7);
    ssc_capture(&shadow);
    sample2_host0 = ssc_chan_out(&shadow) & 0x3;
    ssc_fill(&shadow, 78);
    ssc_shift(&shadow, 0x1);
    ssc_shift(&shadow, 0x1);
    ssc_capture(&shadow);
    sample2_host1 = ssc_chan_out(&shadow) & 0x3;
    ssc_free(&shadow);
    expect_out[7] = 0x81 | (sample2_host0 << 4);

    run_to(10);
    session(words, 10, 0, 200);
    CHECK(ssm_k_cycle() == 16 && ssm_b_cycle() == 16 && ssm_a_cycle() == 17,
          "K %" PRId64 " B %" PRId64 " A %" PRId64, ssm_k_cycle(), ssm_b_cycle(), ssm_a_cycle());
    CHECK(ssm_e_cycle() == 36, "E %" PRId64, ssm_e_cycle());

    /* Shifts and chan_in */
    for (int k = 0; k < 4; k++) {
        CHECK(at(shift0[k])->host[0].shift && at(shift0[k])->host[0].chan_in == in0[k],
              "host 0 shift %d at %" PRId64 ": shift %d chan_in 0x%x", k, shift0[k],
              at(shift0[k])->host[0].shift, at(shift0[k])->host[0].chan_in);
        CHECK(at(shift1[k])->host[1].shift && at(shift1[k])->host[1].chan_in == in1[k],
              "host 1 shift %d at %" PRId64 ": shift %d chan_in 0x%x", k, shift1[k],
              at(shift1[k])->host[1].shift, at(shift1[k])->host[1].chan_in);
    }
    for (int64_t t = 0; t < 40; t++) {
        int shifts0 = 0, shifts1 = 0;

        for (int k = 0; k < 4; k++) {
            shifts0 += t == shift0[k];
            shifts1 += t == shift1[k];
        }
        CHECK(at(t)->host[0].shift == shifts0, "host 0 shift_en in cycle %" PRId64, t);
        CHECK(at(t)->host[1].shift == shifts1, "host 1 shift_en in cycle %" PRId64, t);
    }

    /* scan_en and capture_en, x = 21 for host 0 and 26 for host 1 */
    for (int64_t t = 10; t < 40; t++) {
        int scan0 = t >= 16 && !(t >= 22 && t <= 24) && t < 31;
        int scan1 = t >= 16 && !(t >= 27 && t <= 29) && t < 35;

        CHECK(at(t)->host[0].scan == scan0, "host 0 scan_en %d in cycle %" PRId64,
              at(t)->host[0].scan, t);
        CHECK(at(t)->host[1].scan == scan1, "host 1 scan_en %d in cycle %" PRId64,
              at(t)->host[1].scan, t);
        CHECK(at(t)->host[0].capture == (t == 23), "host 0 capture_en in cycle %" PRId64, t);
        CHECK(at(t)->host[1].capture == (t == 28), "host 1 capture_en in cycle %" PRId64, t);
        CHECK(at(t)->progress == (uint32_t)(t >= 24), "PROGRESS %u in cycle %" PRId64,
              at(t)->progress, t);
        CHECK(at(t)->active == (t >= 17 && t < 36), "ssn_active in cycle %" PRId64, t);
        CHECK(at(t)->done == (t >= 36), "done in cycle %" PRId64, t);
        CHECK(at(t)->host[0].finished == (t >= 31), "host 0 FINISHED in cycle %" PRId64, t);
        CHECK(at(t)->host[1].finished == (t >= 35), "host 1 FINISHED in cycle %" PRId64, t);
        CHECK(!!(at(t)->status & SSM_STATUS_BUSY) == (t >= 12 && t < 36),
              "BUSY in cycle %" PRId64, t);
    }

    /* Out stream: word w leaves in cycle 26 + w */
    for (int w = 0; w < 10; w++)
        CHECK(at(26 + w)->valid && at(26 + w)->data == expect_out[w],
              "out word %d: 0x%02" PRIx64 " expected 0x%02" PRIx64, w, at(26 + w)->data,
              expect_out[w]);

    /* Compares: sample 2 in cycle 33 (expected 2, mask 1), sample 3 = 0 in 34 (0, mask 3) */
    fail_lanes = (sample2_host1 ^ 0x2) & 0x1;
    CHECK(at(32)->host[1].count == 0 && at(33)->host[1].count == (fail_lanes ? 1u : 0u),
          "count %u after sample 2", at(33)->host[1].count);
    CHECK(at(34)->host[1].count == at(33)->host[1].count, "sample 3 compare failed");
    CHECK(at(33)->host[1].fail == (fail_lanes != 0), "FAIL after sample 2");
    if (fail_lanes)
        CHECK(at(33)->host[1].pattern == 0 && at(33)->host[1].shift_index == 0 &&
                  at(33)->host[1].mask == 0x1,
              "first fail %u %u 0x%x", at(33)->host[1].pattern, at(33)->host[1].shift_index,
              at(33)->host[1].mask);
    CHECK(at(36)->fail == (fail_lanes != 0) && at(36)->pass == (fail_lanes == 0),
          "pass %d fail %d", at(36)->pass, at(36)->fail);
    printf("  host 1 sample 2 lanes 0x%x, session %s\n", sample2_host1,
           fail_lanes ? "fails" : "passes");
    check_clean("PB 10");
    end_case();
}

/* BW 8, PB 9, one unload host on slice [3, 7), S 3, C 4, P 1, from A = 16 */
static void test_worked_pb9(void)
{
    static const int lanes4[1] = {4}, hops0[1] = {0};
    static const uint64_t words[13] = {0x28, 0xC0, 0x60, 0x01, 0, 0, 0, 0, 0x24, 0x30, 0xE0, 0, 0};
    static const int64_t shift_cycle[6] = {19, 20, 22, 27, 28, 29};
    static const uint32_t in[6] = {0x5, 0xC, 0xB, 0x9, 0x6, 0xE};
    uint64_t expect_out[13] = {0x20, 0xC0, 0x00, 0x01, 0, 0, 0, 0, 0x20, 0x30, 0xD0, 0x40, 0};
    ssc_core_t shadow;
    uint32_t sample3;

    begin_case("worked session, BW 8, PB 9, a slice across two words");
    build(8, 1, 64, lanes4, lanes4, hops0);
    set_cfg(9, 3, 4, 1, 1, 1);
    ssm_set_host(0, SSM_MODE_UNLOAD, 3, 4, 2);
    CHECK(ssm_cfg_check() == 0, "check 0x%x", ssm_cfg_check());
    CHECK(ssm_total_words() == 13, "words %" PRId64, ssm_total_words());
    for (int lane = 0; lane < 4; lane++)
        ssm_core_length(0, lane, 1);
    ssm_core_fill(0, 5);

    ssc_init(&shadow, 4, 4);
    ssc_fill(&shadow, 5);
    ssc_shift(&shadow, 0xB);
    ssc_capture(&shadow);
    sample3 = ssc_chan_out(&shadow) & 0x3;
    ssc_free(&shadow);
    expect_out[9] = 0x30 & ~0x18ull;
    expect_out[9] |= (uint64_t)sample3 << 3;

    run_to(10);
    session(words, 13, 0, 200);
    CHECK(ssm_a_cycle() == 16 && ssm_e_cycle() == 34, "A %" PRId64 " E %" PRId64, ssm_a_cycle(),
          ssm_e_cycle());
    for (int k = 0; k < 6; k++)
        CHECK(at(shift_cycle[k])->host[0].shift && at(shift_cycle[k])->host[0].chan_in == in[k],
              "shift %d at %" PRId64 ": chan_in 0x%x", k, shift_cycle[k],
              at(shift_cycle[k])->host[0].chan_in);
    for (int64_t t = 15; t < 40; t++) {
        CHECK(at(t)->host[0].scan == (t >= 15 && !(t >= 23 && t <= 25) && t < 33),
              "scan_en in cycle %" PRId64, t);
        CHECK(at(t)->host[0].capture == (t == 24), "capture_en in cycle %" PRId64, t);
    }
    for (int w = 0; w < 13; w++)
        CHECK(at(21 + w)->valid && at(21 + w)->data == expect_out[w],
              "out word %d: 0x%02" PRIx64 " expected 0x%02" PRIx64, w, at(21 + w)->data,
              expect_out[w]);
    check_clean("PB 9");
    end_case();
}

/* BW 8, PB 8: one packet per word, unload slice [2, 5), S 2, C 4, P 1 */
static void test_worked_pb8(void)
{
    static const int lanes4[1] = {4}, hops0[1] = {0};
    static const uint64_t words[9] = {0x14, 0x08, 0xA5, 0xA5, 0xA5, 0xA5, 0x1C, 0x0C, 0xFF};
    static const int64_t shift_cycle[4] = {19, 20, 25, 26};
    static const uint32_t in[4] = {0x5, 0x2, 0x7, 0x3};
    uint64_t expect_out[9] = {0x00, 0x00, 0xA5, 0xA5, 0xA5, 0xA5, 0x00, 0x0C, 0xFF};
    ssc_core_t shadow;
    uint32_t sample2;

    begin_case("worked session, BW 8, PB 8, one packet per word");
    build(8, 1, 64, lanes4, lanes4, hops0);
    set_cfg(8, 2, 4, 1, 1, 1);
    ssm_set_host(0, SSM_MODE_UNLOAD, 2, 3, 3);
    CHECK(ssm_cfg_check() == 0, "check 0x%x", ssm_cfg_check());
    for (int lane = 0; lane < 4; lane++)
        ssm_core_length(0, lane, 1);
    ssm_core_fill(0, 9);

    ssc_init(&shadow, 4, 4);
    ssc_fill(&shadow, 9);
    ssc_shift(&shadow, 0x5);
    ssc_shift(&shadow, 0x2);
    ssc_capture(&shadow);
    sample2 = ssc_chan_out(&shadow) & 0x7;
    ssc_free(&shadow);
    expect_out[7] = (0x0C & ~0x1Cull) | ((uint64_t)sample2 << 2);

    run_to(10);
    session(words, 9, 0, 200);
    for (int k = 0; k < 4; k++)
        CHECK(at(shift_cycle[k])->host[0].shift && at(shift_cycle[k])->host[0].chan_in == in[k],
              "shift %d at %" PRId64 ": chan_in 0x%x", k, shift_cycle[k],
              at(shift_cycle[k])->host[0].chan_in);
    CHECK(at(29)->host[0].finished && !at(28)->host[0].finished, "FINISHED at 29");
    for (int w = 0; w < 9; w++)
        CHECK(at(21 + w)->valid && at(21 + w)->data == expect_out[w],
              "out word %d: 0x%02" PRIx64 " expected 0x%02" PRIx64, w, at(21 + w)->data,
              expect_out[w]);
    check_clean("PB 8");
    end_case();
}

/* Refused start: outcome in K = R + NUM_HOSTS + 4 */
static void test_refused(void)
{
    static const int lanes[3] = {4, 8, 2}, hops[3] = {1, 2, 0};

    begin_case("refused start at K, latency with repeater stages");
    build(16, 3, 128, lanes, lanes, hops);
    CHECK(ssm_network_latency() == 16 && ssm_host_delay(1) == 6 && ssm_host_delay(2) == 12,
          "latency %d D(1) %d D(2) %d", ssm_network_latency(), ssm_host_delay(1),
          ssm_host_delay(2));
    set_cfg(12, 1, 4, 1, 2, 2);
    ssm_set_host(0, SSM_MODE_UNLOAD, 0, 4, 4);
    run_to(20);
    ctrl_write(1, 0);
    run_to(40);
    CHECK(ssm_k_cycle() == 27, "K %" PRId64, ssm_k_cycle());
    for (int64_t t = 20; t < 40; t++) {
        int refused = t >= 27;

        CHECK(at(t)->done == refused && at(t)->fail == refused && !at(t)->pass,
              "done/fail in cycle %" PRId64, t);
        CHECK(!!(at(t)->status & SSM_STATUS_BUSY) == (t >= 22 && t < 27), "BUSY in %" PRId64, t);
        CHECK(at(t)->cfg_error == (refused ? (SSM_ERR_WINDOW | SSM_ERR_PACKET_BITS) : 0u),
              "CFG_ERROR 0x%x in %" PRId64, at(t)->cfg_error, t);
        CHECK(at(t)->irq == (t == 27 ? (SSM_IRQ_DONE | SSM_IRQ_FAIL | SSM_IRQ_CFG_ERR) : 0u),
              "irq events 0x%x in %" PRId64, at(t)->irq, t);
        CHECK(!at(t)->host[0].scan, "scan_en in %" PRId64, t);
    }

    /* Idle words pass with the latency */
    for (int64_t t = 16; t < 40; t++)
        CHECK(at(t)->valid == inputs[t - 16].valid &&
                  (!at(t)->valid || at(t)->data == inputs[t - 16].data),
              "idle word of cycle %" PRId64, t - 16);
    check_clean("refused");
    end_case();
}

/*
 * Independent re-derivation of a finished session from the recorded trace,
 * by the formulas of the stream section: slice bit positions by division,
 * the completion word of each slice, shift at W + 2, insertion and compares.
 */
typedef struct {
    uint32_t packet_bits, shift_length, capture_packets, patterns, settle, pulses;
    uint32_t mode[SSM_MAX_HOSTS], offset[SSM_MAX_HOSTS], in_bits[SSM_MAX_HOSTS],
        out_bits[SSM_MAX_HOSTS];
} cfg_t;

static uint64_t packet_of(const cfg_t *c, int64_t k)
{
    uint64_t s = c->shift_length, p = c->patterns;

    if ((uint64_t)k < p * s)
        return (uint64_t)k / s * (s + c->capture_packets) + (uint64_t)k % s;
    return p * (s + c->capture_packets) + (uint64_t)k - p * s;
}

static uint32_t slice_of(const cfg_t *c, int h)
{
    if (c->mode[h] == SSM_MODE_COMPARE)
        return c->in_bits[h] + 2 * c->out_bits[h];
    return c->in_bits[h] > c->out_bits[h] ? c->in_bits[h] : c->out_bits[h];
}

static void rederive(const cfg_t *c, const uint64_t *words, int64_t word_count, int64_t a,
                     const char *name)
{
    int64_t word_cycle[MAX_WORDS];
    int64_t n = 0, shifts = (int64_t)(c->patterns + 1) * c->shift_length;
    int64_t finish_max = 0;
    uint64_t expect[MAX_WORDS];
    int64_t bits = ((int64_t)c->patterns * (c->shift_length + c->capture_packets) +
                    c->shift_length + 1) *
                   c->packet_bits;

    /* Cycles in which the session words entered */
    for (int64_t t = a; t < now && n < word_count; t++) {
        if (inputs[t % MAX_TRACE].valid)
            word_cycle[n++] = t;
    }
    CHECK(n == word_count, "%s: %" PRId64 " of %" PRId64 " words entered", name, n, word_count);
    memcpy(expect, words, sizeof(uint64_t) * (size_t)word_count);

    for (int h = 0; h < num_hosts; h++) {
        int64_t shift_cycles[8192], count = 0, fails = 0, first = -1;
        uint32_t samples[8192], first_mask = 0;
        uint32_t slice = slice_of(c, h);
        int delay = ssm_host_delay(h);

        if (c->mode[h] != SSM_MODE_UNLOAD && c->mode[h] != SSM_MODE_COMPARE)
            continue;
        for (int64_t t = a - 1; t < now; t++) {
            if (at(t)->host[h].shift && count < 8192) {
                samples[count] = at(t)->host[h].chan_out &
                                 (c->out_bits[h] >= 32 ? 0xFFFFFFFFu : (1u << c->out_bits[h]) - 1u);
                shift_cycles[count++] = t;
            }
        }
        CHECK(count == shifts, "%s: host %d shifted %" PRId64 " times, %" PRId64 " expected",
              name, h, count, shifts);
        if (count != shifts)
            continue;

        /* Capture window after every load, and no capture_en elsewhere */
        {
            int64_t pulses = 0;

            for (uint32_t p = 0; p < c->patterns; p++) {
                int64_t x = shift_cycles[(int64_t)p * c->shift_length + c->shift_length - 1];

                for (int64_t t = x + 1; t <= x + 1 + c->settle + c->pulses; t++) {
                    int pulse = t >= x + 1 + c->settle && t <= x + c->settle + c->pulses;

                    CHECK(!at(t)->host[h].scan && at(t)->host[h].capture == pulse,
                          "%s: host %d window of pattern %u, cycle %" PRId64, name, h, p, t);
                }
                CHECK(at(x + 2 + c->settle + c->pulses)->host[h].scan,
                      "%s: host %d scan_en did not rise after pattern %u", name, h, p);
            }
            for (int64_t t = a - 1; t < now; t++)
                pulses += at(t)->host[h].capture;
            CHECK(pulses == (int64_t)c->patterns * c->pulses, "%s: host %d %" PRId64 " pulses",
                  name, h, pulses);
        }

        for (int64_t k = 0; k <= shifts; k++) {
            int64_t base = (int64_t)packet_of(c, k) * c->packet_bits + c->offset[h];
            int64_t last = base + slice - 1;
            int64_t seen = word_cycle[last / bus_width] + delay;
            uint32_t lanes = 0, expected = 0, mask = 0;

            for (uint32_t i = 0; i < c->in_bits[h]; i++) {
                int64_t j = base + i;

                lanes |= (uint32_t)((words[j / bus_width] >> (j % bus_width)) & 1u) << i;
            }
            if (k < shifts) {
                CHECK(shift_cycles[k] == seen + 2, "%s: host %d shift %" PRId64 " in %" PRId64
                      ", expected %" PRId64, name, h, k, shift_cycles[k], seen + 2);
                CHECK(at(shift_cycles[k])->host[h].chan_in == lanes,
                      "%s: host %d shift %" PRId64 " chan_in 0x%x, expected 0x%x", name, h, k,
                      at(shift_cycles[k])->host[h].chan_in, lanes);
            } else {
                CHECK(at(seen + 4)->host[h].finished && !at(seen + 3)->host[h].finished,
                      "%s: host %d FINISHED not from %" PRId64, name, h, seen + 4);
                if (seen + 5 > finish_max)
                    finish_max = seen + 5;
            }

            /* Out bits or compare of sample k - 1 */
            for (uint32_t i = 0; i < c->out_bits[h] && c->mode[h] == SSM_MODE_COMPARE; i++) {
                int64_t j = base + c->in_bits[h] + i;

                expected |= (uint32_t)((words[j / bus_width] >> (j % bus_width)) & 1u) << i;
                j += c->out_bits[h];
                mask |= (uint32_t)((words[j / bus_width] >> (j % bus_width)) & 1u) << i;
            }
            if (c->mode[h] == SSM_MODE_UNLOAD) {
                for (uint32_t i = 0; i < c->out_bits[h]; i++) {
                    int64_t j = base + i;
                    uint64_t bit =
                        k <= (int64_t)c->shift_length ? 0 : (samples[k - 1] >> i) & 1u;

                    expect[j / bus_width] &= ~(1ull << (j % bus_width));
                    expect[j / bus_width] |= bit << (j % bus_width);
                }
            } else if (k >= (int64_t)c->shift_length + 1) {
                uint32_t failing = (samples[k - 1] ^ expected) & mask;

                if (failing) {
                    if (first < 0) {
                        first = k - 1;
                        first_mask = failing;
                    }
                    fails++;
                }
            }
        }
        if (c->mode[h] == SSM_MODE_COMPARE) {
            pins_t *p = &at(now - 1)->host[h];

            CHECK(p->count == (uint32_t)fails && p->fail == (fails > 0),
                  "%s: host %d count %u fail %d, expected %" PRId64, name, h, p->count, p->fail,
                  fails);
            if (first >= 0)
                CHECK(p->pattern == (uint32_t)(first / c->shift_length - 1) &&
                          p->shift_index == (uint32_t)(first % c->shift_length) &&
                          p->mask == first_mask,
                      "%s: host %d first fail %u %u 0x%x, expected sample %" PRId64 " 0x%x",
                      name, h, p->pattern, p->shift_index, p->mask, first, first_mask);
        }
    }
    CHECK(ssm_e_cycle() == finish_max, "%s: E %" PRId64 ", expected %" PRId64, name,
          ssm_e_cycle(), finish_max);
    CHECK(at(now - 1)->progress == c->patterns, "%s: PROGRESS %u", name, at(now - 1)->progress);

    /* Out words: the bits past the end of the last packet pass too */
    for (int64_t w = 0; w < word_count && w < n; w++) {
        int64_t t = word_cycle[w] + ssm_network_latency();

        CHECK(at(t)->valid && at(t)->data == expect[w],
              "%s: out word %" PRId64 " 0x%" PRIx64 ", expected 0x%" PRIx64, name, w, at(t)->data,
              expect[w]);
    }
    (void)bits;
}

static void random_cfg(cfg_t *c, uint32_t *state, int max_packet)
{
    int unload_end = 0;

    memset(c, 0, sizeof(*c));
    for (int tries = 0; tries < 1000; tries++) {
        int end = 0, any = 0;

        c->settle = 1 + next_random(state) % 4;
        c->pulses = 1 + next_random(state) % 4;
        c->shift_length = 1 + next_random(state) % 6;
        c->patterns = 1 + next_random(state) % 4;
        c->packet_bits =
            (uint32_t)bus_width + next_random(state) % (uint32_t)(max_packet - bus_width + 1);
        for (int h = 0; h < num_hosts; h++) {
            int in_lanes = 4 + (h / 2 % 3) * 2, out_lanes = 3 + (h / 2 % 2) * 3;

            c->mode[h] = next_random(state) % 3;
            c->in_bits[h] = 1 + next_random(state) % (uint32_t)in_lanes;
            c->out_bits[h] = 1 + next_random(state) % (uint32_t)out_lanes;
            if (c->mode[h] == SSM_MODE_OFF)
                continue;
            any = 1;
            if (c->mode[h] == SSM_MODE_COMPARE && h % 2 == 1 && (next_random(state) & 3) == 0 &&
                c->mode[h - 1] == SSM_MODE_COMPARE && end >= unload_end) {
                /* Share the slice of the host before, as broadcast does */
                c->offset[h] = c->offset[h - 1];
                c->in_bits[h] = c->in_bits[h - 1];
                c->out_bits[h] = c->out_bits[h - 1];
            } else {
                c->offset[h] = (uint32_t)end + next_random(state) % 3;
            }
            if (c->offset[h] + slice_of(c, h) > (uint32_t)end)
                end = (int)(c->offset[h] + slice_of(c, h));
            if (c->mode[h] == SSM_MODE_UNLOAD)
                unload_end = end;
        }
        if (!any || end > (int)c->packet_bits)
            continue;
        c->capture_packets = 0;
        while ((uint64_t)(c->capture_packets + 1) * c->packet_bits <
               (uint64_t)(2 * c->settle + c->pulses + 2) * (uint64_t)bus_width)
            c->capture_packets++;
        c->capture_packets += next_random(state) % 2;
        return;
    }
}

static void apply_cfg(const cfg_t *c)
{
    set_cfg(c->packet_bits, c->shift_length, c->capture_packets, c->patterns, c->settle,
            c->pulses);
    for (int h = 0; h < num_hosts; h++)
        ssm_set_host(h, c->mode[h], c->offset[h], c->in_bits[h], c->out_bits[h]);
}

/*
 * Sixteen hosts with two repeater stages each, NETWORK_LATENCY 97: host 0's
 * samples wait nearly the whole latency for their out word, one per cycle
 */
static void test_deep_network(void)
{
    static int lanes[16], hops[16];
    static uint64_t words[1024];
    cfg_t c;
    int64_t count;

    begin_case("sixteen hosts with two repeater stages each, a shift in every cycle");
    for (int h = 0; h < 16; h++) {
        lanes[h] = 32;
        hops[h] = 2;
    }
    build(64, 16, 4096, lanes, lanes, hops);
    CHECK(ssm_network_latency() == 97, "latency %d", ssm_network_latency());
    memset(&c, 0, sizeof(c));
    c.packet_bits = 64;
    c.shift_length = 150;
    c.capture_packets = 4;
    c.patterns = 2;
    c.settle = 1;
    c.pulses = 1;
    c.mode[0] = SSM_MODE_UNLOAD;
    c.in_bits[0] = 32;
    c.out_bits[0] = 32;
    c.mode[15] = SSM_MODE_COMPARE;
    c.offset[15] = 32;
    c.in_bits[15] = 8;
    c.out_bits[15] = 12;
    apply_cfg(&c);
    CHECK(ssm_cfg_check() == 0, "check 0x%x", ssm_cfg_check());
    for (int h = 0; h < 16; h++) {
        for (int lane = 0; lane < 32; lane++)
            ssm_core_length(h, lane, 1 + (lane * 7 + h) % 150);
        ssm_core_fill(h, 900 + h);
    }
    count = ssm_stream_make(41, 0);
    ssm_stream_flip(15, 200, 5);
    for (int64_t w = 0; w < count; w++)
        words[w] = ssm_stream_word(w);
    run_to(4);
    session(words, count, 0, 4000);
    CHECK(ssm_session_state() == SSM_STATE_ENDED, "state %d", ssm_session_state());
    if (ssm_session_state() == SSM_STATE_ENDED)
        rederive(&c, words, count, ssm_a_cycle(), "deep");
    CHECK(at(now - 1)->host[15].fail, "flipped compare did not fail");
    check_clean("deep");
    end_case();
}

/* Random builds and sessions against the re-derivation */
static void test_random_sessions(void)
{
    static uint64_t words[MAX_WORDS];
    uint32_t state = 2024;
    int sessions = 0, failing = 0;

    begin_case("random sessions against the re-derivation, with gaps and repeater stages");
    for (int round = 0; round < 60; round++) {
        int hosts = 1 + next_random(&state) % 5;
        int bw = 8 + next_random(&state) % 57;
        int in_lanes[SSM_MAX_HOSTS], out_lanes[SSM_MAX_HOSTS], hops[SSM_MAX_HOSTS];
        cfg_t c;
        int64_t count, r;
        int max_packet, length[SSM_MAX_LANES];
        uint32_t core_seed = 0;
        char name[64];

        for (int h = 0; h < hosts; h++) {
            in_lanes[h] = 4 + (h / 2 % 3) * 2;
            out_lanes[h] = 3 + (h / 2 % 2) * 3;
            hops[h] = next_random(&state) % 3;
        }
        max_packet = 4 * bw < 200 ? 200 : 4 * bw;
        build(bw, hosts, max_packet, in_lanes, out_lanes, hops);
        random_cfg(&c, &state, max_packet);
        apply_cfg(&c);
        if (ssm_cfg_check() != 0)
            continue;
        for (int h = 0; h < hosts; h++) {
            int chains = in_lanes[h] > out_lanes[h] ? in_lanes[h] : out_lanes[h];
            int partner = h % 2 == 1 && c.mode[h] == SSM_MODE_COMPARE &&
                          c.mode[h - 1] == SSM_MODE_COMPARE && c.offset[h] == c.offset[h - 1];

            /* Broadcast partners get identical cores, every chain at most SHIFT_LENGTH */
            if (!partner)
                core_seed = next_random(&state);
            for (int lane = 0; lane < chains; lane++) {
                if (!partner)
                    length[lane] = 1 + (int)(next_random(&state) % c.shift_length);
                ssm_core_length(h, lane, length[lane]);
            }
            ssm_core_fill(h, core_seed);
        }
        count = ssm_stream_make(next_random(&state), round % 2);
        CHECK(count > 0, "round %d: no stream", round);
        if (count <= 0 || count > MAX_WORDS)
            continue;
        for (int64_t w = 0; w < count; w++)
            words[w] = ssm_stream_word(w);

        /* Fail some compares on purpose in odd rounds */
        if (round % 3 == 1) {
            for (int h = 0; h < hosts; h++) {
                if (c.mode[h] == SSM_MODE_COMPARE) {
                    int64_t sample =
                        c.shift_length + next_random(&state) % (c.patterns * c.shift_length);

                    ssm_stream_flip(h, sample, (int)(next_random(&state) % c.out_bits[h]));
                }
            }
            for (int64_t w = 0; w < count; w++)
                words[w] = ssm_stream_word(w);
        }

        run_to(now + 3 + next_random(&state) % 7);
        r = session(words, count, round % 2 ? 30 : 0, MAX_TRACE - 100);
        snprintf(name, sizeof(name), "round %d", round);
        CHECK(ssm_session_state() == SSM_STATE_ENDED, "%s: state %d", name, ssm_session_state());
        CHECK(now - r < MAX_TRACE - 200, "%s: session too long for the trace", name);
        if (ssm_session_state() == SSM_STATE_ENDED) {
            int any_fail = 0;

            rederive(&c, words, count, ssm_a_cycle(), name);
            for (int h = 0; h < hosts; h++)
                any_fail |= c.mode[h] == SSM_MODE_COMPARE && at(now - 1)->host[h].fail;
            failing += any_fail;
            CHECK(at(now - 1)->fail == any_fail && at(now - 1)->pass == !any_fail,
                  "%s: pass/fail", name);
            CHECK(round % 3 == 1 || !any_fail, "%s: a compare failed on a good-machine stream",
                  name);
        }
        check_clean(name);
        sessions++;
    }
    printf("  %d sessions, %d failing\n", sessions, failing);
    CHECK(sessions >= 40, "only %d sessions ran", sessions);
    end_case();
}

/*
 * SN2 drift: BW 8, PB 12, S 1, C 4 with WINDOW 7 (56 <= 60). The slices of a
 * load's last shift and of the next are 60 bits apart, 7 or 8 words.
 */
static void test_window_drift(void)
{
    static const int lanes4[1] = {4}, hops0[1] = {0};
    static uint64_t words[4096];
    int64_t count, last_load = -1, gap_min = 1 << 30, gap_max = 0;
    int window, shifts = 0;

    begin_case("capture window over many patterns with drifting alignment (SN2)");
    build(8, 1, 64, lanes4, lanes4, hops0);
    set_cfg(12, 1, 4, 40, 1, 3);
    ssm_set_host(0, SSM_MODE_UNLOAD, 0, 4, 4);
    window = ssm_window();
    CHECK(ssm_cfg_check() == 0 && window == 7, "check 0x%x WINDOW %d", ssm_cfg_check(), window);
    ssm_core_fill(0, 3);
    count = ssm_stream_make(11, 0);
    for (int64_t w = 0; w < count; w++)
        words[w] = ssm_stream_word(w);
    run_to(5);
    session(words, count, 0, 4000);
    for (int64_t t = 0; t < now; t++) {
        if (!at(t)->host[0].shift)
            continue;
        if (last_load >= 0 && shifts <= 40) {
            int64_t gap = t - last_load;

            gap_min = gap < gap_min ? gap : gap_min;
            gap_max = gap > gap_max ? gap : gap_max;
        }
        last_load = t;
        shifts++;
    }
    printf("  gaps from a load's last shift to the next: %" PRId64 " to %" PRId64 "\n", gap_min,
           gap_max);
    CHECK(gap_min == window && gap_max > gap_min, "gap %" PRId64 " to %" PRId64, gap_min,
          gap_max);
    CHECK(ssm_session_state() == SSM_STATE_ENDED, "state %d", ssm_session_state());
    check_clean("drift");
    end_case();
}

/* SN3: abort in mid-load, restart; out stream and results equal an uninterrupted run */
static void test_first_load(void)
{
    static const int lanes4[1] = {4}, hops0[1] = {1};
    static uint64_t words[256], reference[256], restarted[256];
    int64_t count, r, q, n_reference, n_restarted;

    begin_case("first-load out bits zero, abort in mid-load and restart (SN3)");
    for (int mode = SSM_MODE_UNLOAD; mode <= SSM_MODE_COMPARE; mode++) {
        int fail_reference;

        build(8, 1, 64, lanes4, lanes4, hops0);
        set_cfg(12, 4, 6, 3, 1, 2);
        ssm_set_host(0, (uint32_t)mode, mode == SSM_MODE_UNLOAD ? 1 : 0, 4, 4);
        CHECK(ssm_cfg_check() == 0, "check 0x%x", ssm_cfg_check());
        for (int lane = 0; lane < 4; lane++)
            ssm_core_length(0, lane, 4);
        ssm_core_fill(0, 21);
        count = ssm_stream_make(5, 0);
        for (int64_t w = 0; w < count; w++)
            words[w] = ssm_stream_word(w);

        /* Uninterrupted */
        run_to(5);
        r = session(words, count, 0, 1000);
        n_reference = out_words(ssm_a_cycle() + ssm_network_latency(), reference, count);
        fail_reference = at(now - 1)->fail;
        CHECK(!fail_reference && at(now - 1)->done, "reference run failed");
        if (mode == SSM_MODE_UNLOAD) {
            /* Out bits of shift-type packets 0 to S (packets 0 to 3 and 10) in bits [1, 5) */
            for (int n = 0; n <= 4; n++) {
                for (int i = 0; i < 4; i++) {
                    int j = (n < 4 ? n : 10) * 12 + 1 + i;

                    CHECK(((reference[j / 8] >> (j % 8)) & 1u) == 0, "packet %d out bit %d", n, i);
                }
            }
        }

        /* Abort after two shifts, which leaves the chains nonzero */
        run_to(now + 5);
        ctrl_write(1, 0);
        step();
        feed_words = words;
        feed_count = count;
        feed_next = 0;
        feed_from = ssm_a_cycle();
        while ((!(at(now - 1)->host[0].shift && at(now - 1)->host[0].chan_in != 0) ||
                now < feed_from + 5) &&
               now < feed_from + 200)
            step();
        q = now;
        ctrl_write(0, 1);
        feed_count = 0;
        run_to(q + 2 + ssm_network_latency() + 3);
        CHECK(ssm_session_state() == SSM_STATE_ABORTED && ssm_q_cycle() == q, "abort at %" PRId64,
              q);

        /* Restart with the same stream */
        r = session(words, count, 0, 1000);
        n_restarted = out_words(ssm_a_cycle() + ssm_network_latency(), restarted, count);
        CHECK(n_restarted == n_reference, "restart %" PRId64 " words, reference %" PRId64,
              n_restarted, n_reference);
        for (int64_t w = 0; w < n_reference && w < n_restarted && w < count; w++)
            CHECK(restarted[w] == reference[w],
                  "mode %d word %" PRId64 ": 0x%" PRIx64 " after restart, 0x%" PRIx64
                  " uninterrupted",
                  mode, w, restarted[w], reference[w]);
        CHECK(at(now - 1)->fail == fail_reference && at(now - 1)->done, "restart result");
        check_clean("SN3");
        (void)r;
    }
    end_case();
}

/* SN5: the count saturates */
static void test_saturation(void)
{
    static const int lanes4[1] = {4}, hops0[1] = {0};
    static uint64_t words[512];
    int64_t count;
    int64_t t_first = -1;

    begin_case("FAIL_COUNT saturates (SN5)");
    build(8, 1, 64, lanes4, lanes4, hops0);
    set_cfg(12, 2, 6, 4, 1, 1);
    ssm_set_host(0, SSM_MODE_COMPARE, 0, 2, 2);
    CHECK(ssm_cfg_check() == 0, "check 0x%x", ssm_cfg_check());
    ssm_core_fill(0, 4);
    count = ssm_stream_make(8, 0);
    ssm_stream_flip(0, 3, 1);
    ssm_stream_flip(0, 5, 0);
    ssm_stream_flip(0, 6, 1);
    for (int64_t w = 0; w < count; w++)
        words[w] = ssm_stream_word(w);
    run_to(5);
    ctrl_write(1, 0);
    step();
    run_to(ssm_a_cycle());
    ssm_test_preset_count(0, 0xFFFFFFFEu);
    feed_words = words;
    feed_count = count;
    feed_next = 0;
    feed_from = now;
    run_to(now + 400);
    for (int64_t t = ssm_a_cycle(); t < now; t++) {
        if (at(t)->host[0].fail && t_first < 0)
            t_first = t;
    }
    CHECK(at(now - 1)->host[0].count == 0xFFFFFFFFu, "count 0x%x", at(now - 1)->host[0].count);
    CHECK(t_first >= 0 && at(t_first)->host[0].count == 0xFFFFFFFFu &&
              at(t_first - 1)->host[0].count == 0xFFFFFFFEu,
          "count before and at the first fail");
    CHECK(at(now - 1)->host[0].pattern == 0 && at(now - 1)->host[0].shift_index == 1 &&
              at(now - 1)->host[0].mask == 0x2,
          "first fail %u %u 0x%x", at(now - 1)->host[0].pattern, at(now - 1)->host[0].shift_index,
          at(now - 1)->host[0].mask);
    CHECK(at(now - 1)->fail && at(now - 1)->done, "session did not fail");
    check_clean("SN5");
    end_case();
}

/* Abort: pins low from Q + 2, words seen from Q - 1 pass, drain of NETWORK_LATENCY */
static void test_abort_drain(void)
{
    static const int lanes[2] = {4, 4}, hops[2] = {2, 2};
    static uint64_t words[1024];
    int64_t count, q, latency, drain_end, r2;
    uint32_t frozen_count;

    begin_case("abort, drain, start during the drain and right after it (SN1)");
    build(16, 2, 128, lanes, lanes, hops);
    latency = ssm_network_latency();
    CHECK(latency == 13, "latency %" PRId64, latency);
    set_cfg(20, 4, 6, 6, 2, 2);
    ssm_set_host(0, SSM_MODE_UNLOAD, 0, 4, 4);
    ssm_set_host(1, SSM_MODE_COMPARE, 4, 4, 4);
    CHECK(ssm_cfg_check() == 0, "check 0x%x", ssm_cfg_check());
    ssm_core_fill(0, 1);
    ssm_core_fill(1, 2);
    count = ssm_stream_make(3, 0);
    for (int64_t w = 0; w < count; w++)
        words[w] = ssm_stream_word(w);
    run_to(5);
    ctrl_write(1, 0);
    step();
    feed_words = words;
    feed_count = count;
    feed_next = 0;
    feed_from = ssm_a_cycle();
    run_to(ssm_a_cycle() + 40);
    q = now;
    ctrl_write(0, 1);
    run_to(q + 5);

    /* A start in the drain is ignored and flagged at R + 2 */
    r2 = now;
    ctrl_write(1, 0);
    drain_end = q + 2 + latency;
    run_to(drain_end - 1);

    /* Start arbitrated in the cycle in which BUSY falls */
    ctrl_write(1, 0);
    run_to(drain_end + 10);
    CHECK(ssm_q_cycle() < 0 && ssm_request_cycle() == drain_end - 1,
          "second start R %" PRId64 ", expected %" PRId64, ssm_request_cycle(), drain_end - 1);
    frozen_count = at(q + 2)->host[1].count;
    for (int64_t t = q; t < drain_end + 2; t++) {
        CHECK(!!(at(t)->status & SSM_STATUS_BUSY) == (t < drain_end || t >= drain_end + 1),
              "BUSY in %" PRId64, t);
        CHECK(!!(at(t)->status & SSM_STATUS_ABORTED) == (t == drain_end), "ABORTED in %" PRId64,
              t);
        CHECK(!!(at(t)->irq & SSM_IRQ_ABORT) == (t == drain_end), "irq ABORT in %" PRId64, t);
        CHECK(!!(at(t)->irq & SSM_IRQ_START_IGNORED) == (t == r2 + 2), "irq ignored in %" PRId64,
              t);
        CHECK(at(t)->active == (t < q + 2), "ssn_active in %" PRId64, t);
        CHECK(!at(t)->done, "done in %" PRId64, t);
        if (t >= q + 2) {
            for (int h = 0; h < 2; h++) {
                CHECK(!at(t)->host[h].scan && !at(t)->host[h].shift && !at(t)->host[h].capture,
                      "host %d pins in %" PRId64, h, t);
                CHECK(at(t)->host[h].chan_in == at(q + 1)->host[h].chan_in,
                      "host %d chan_in held in %" PRId64, h, t);
            }
            CHECK(at(t)->host[1].count == frozen_count, "count frozen in %" PRId64, t);
        }
    }
    CHECK(ssm_starts_ignored() == 1, "%d starts ignored", ssm_starts_ignored());

    /* Words that host 0 saw from Q - 1 on leave unchanged */
    for (int64_t c = q - 1 - ssm_host_delay(0); c < q + 4; c++) {
        int64_t t = c + latency;

        if (inputs[c % MAX_TRACE].valid)
            CHECK(at(t)->data == inputs[c % MAX_TRACE].data, "word of cycle %" PRId64 " changed",
                  c);
    }
    check_clean("abort");
    end_case();
}

/* Gaps change no out word and no result */
static void test_gaps(void)
{
    static const int lanes[3] = {6, 4, 8}, hops[3] = {1, 0, 2};
    static uint64_t words[2048], dense[2048], sparse[2048];
    int64_t count, n_dense, n_sparse;
    uint32_t dense_results[3];

    begin_case("gaps in the stream leave the out stream and results unchanged");
    build(24, 3, 256, lanes, lanes, hops);
    set_cfg(50, 5, 5, 5, 3, 3);
    ssm_set_host(0, SSM_MODE_UNLOAD, 40, 6, 4);
    ssm_set_host(1, SSM_MODE_COMPARE, 2, 4, 4);
    ssm_set_host(2, SSM_MODE_COMPARE, 14, 8, 2);
    CHECK(ssm_cfg_check() == 0, "check 0x%x", ssm_cfg_check());
    for (int h = 0; h < 3; h++)
        ssm_core_fill(h, 40 + h);
    count = ssm_stream_make(12, 0);
    ssm_stream_flip(1, 7, 2);
    for (int64_t w = 0; w < count; w++)
        words[w] = ssm_stream_word(w);
    run_to(3);
    session(words, count, 0, 4000);
    n_dense = out_words(ssm_a_cycle() + ssm_network_latency(), dense, count);
    for (int h = 0; h < 3; h++)
        dense_results[h] = at(now - 1)->host[h].count;
    CHECK(dense_results[1] >= 1, "flipped compare did not fail");

    /* Same cores again, gaps in half the cycles */
    for (int h = 0; h < 3; h++)
        ssm_core_fill(h, 40 + h);
    session(words, count, 50, 8000);
    n_sparse = out_words(ssm_a_cycle() + ssm_network_latency(), sparse, count);
    CHECK(n_dense == count && n_sparse == count, "words %" PRId64 " and %" PRId64, n_dense,
          n_sparse);
    for (int64_t w = 0; w < count; w++)
        CHECK(dense[w] == sparse[w], "word %" PRId64 " differs with gaps", w);
    for (int h = 0; h < 3; h++)
        CHECK(at(now - 1)->host[h].count == dense_results[h], "host %d count differs", h);
    check_clean("gaps");
    end_case();
}

/* Reset in mid-stream */
static void test_reset(void)
{
    static const int lanes[1] = {4}, hops[1] = {1};
    static uint64_t words[512];
    int64_t count, r_cycle;

    begin_case("reset in mid-stream");
    build(16, 1, 64, lanes, lanes, hops);
    set_cfg(16, 3, 4, 3, 1, 1);
    ssm_set_host(0, SSM_MODE_UNLOAD, 0, 4, 4);
    ssm_core_fill(0, 8);
    count = ssm_stream_make(6, 0);
    for (int64_t w = 0; w < count; w++)
        words[w] = ssm_stream_word(w);
    run_to(4);
    ctrl_write(1, 0);
    step();
    feed_words = words;
    feed_count = count;
    feed_from = ssm_a_cycle();
    run_to(ssm_a_cycle() + 12);
    r_cycle = now;
    step_with(0, 0x1234, 1);
    step_with(0, 0x4321, 1);
    run_to(r_cycle + 20);
    for (int64_t t = r_cycle + 1; t < r_cycle + 20; t++) {
        CHECK(!at(t)->host[0].scan && !at(t)->host[0].shift && at(t)->host[0].chan_in == 0 &&
                  !at(t)->active && !at(t)->done && at(t)->status == 0,
              "outputs in cycle %" PRId64, t);
        CHECK(at(t)->valid == (t >= r_cycle + 2 + ssm_network_latency() &&
                               inputs[(t - ssm_network_latency()) % MAX_TRACE].valid),
              "out valid in cycle %" PRId64, t);
    }
    CHECK(ssm_session_state() == SSM_STATE_NONE, "session survived the reset");
    end_case();
}

/* Reset in mid-session: the first reset cycle still shows the flops of the cycle before */
static void test_reset_first_cycle(void)
{
    static const int lanes[2] = {4, 4}, hops[2] = {0, 1};
    static uint64_t words[1024], reference[1024], restarted[1024];
    record_t before;
    pins_t reference_result[2];
    int64_t count = 0, latency = 0, r = -1, n_reference, n_restarted;

    begin_case("first reset cycle shows the cycle before, lost CTRL write, start right after");
    for (int run = 0; run < 2; run++) {
        build(16, 2, 128, lanes, lanes, hops);
        set_cfg(20, 4, 6, 3, 2, 2);
        ssm_set_host(0, SSM_MODE_UNLOAD, 0, 4, 4);
        ssm_set_host(1, SSM_MODE_COMPARE, 4, 4, 4);
        for (int h = 0; h < 2; h++) {
            for (int lane = 0; lane < 4; lane++)
                ssm_core_length(h, lane, 1 + (lane + h) % 4);
            ssm_core_fill(h, 500 + h);
        }
        if (run == 0) {
            CHECK(ssm_cfg_check() == 0, "check 0x%x", ssm_cfg_check());
            count = ssm_stream_make(23, 0);
            ssm_stream_flip(1, 6, 2);
            for (int64_t w = 0; w < count; w++)
                words[w] = ssm_stream_word(w);
        }
        feed_random = 7;
        run_to(4);
        ctrl_write(1, 0);
        step();
        feed_words = words;
        feed_count = count;
        feed_next = 0;
        feed_gap_percent = 25;
        feed_from = ssm_a_cycle();
        if (run == 1)
            break;

        /* Finish the reference and pick r: a shift of host 0 while a word leaves */
        run_to(now + 1500);
        latency = ssm_network_latency();
        n_reference = out_words(ssm_a_cycle() + latency, reference, count);
        for (int h = 0; h < 2; h++)
            reference_result[h] = at(now - 1)->host[h];
        CHECK(n_reference == count && at(now - 1)->done && at(now - 1)->fail, "reference run");
        for (int64_t t = ssm_a_cycle() + latency + 20; t < now && r < 0; t++) {
            if (at(t)->host[0].shift && at(t)->host[1].scan && at(t)->valid)
                r = t;
        }
        CHECK(r > 0, "no reset cycle found");
        if (r < 0)
            return;
        before = *at(r);
    }

    /*
     * Same stimulus up to r, then one reset cycle in which the DUT-side cores
     * see the pins of the uninterrupted run, and a start decided in r
     */
    run_to(r);
    drive_pins = &before;
    step_with(0, 0x5A5A, 1);
    drive_pins = NULL;
    ssm_ctrl_write(r, 1, 0);
    printf("  reset in cycle %" PRId64 "\n", r);

    /* Cycle r shows what the uninterrupted run showed */
    CHECK(at(r)->valid == before.valid && at(r)->data == before.data, "out word in cycle r");
    CHECK(at(r)->active && at(r)->active == before.active && at(r)->done == before.done &&
              at(r)->pass == before.pass && at(r)->fail == before.fail,
          "ssn_active %d done %d in cycle r", at(r)->active, at(r)->done);
    CHECK(at(r)->status == before.status && at(r)->cfg_error == before.cfg_error &&
              at(r)->progress == before.progress && at(r)->irq == before.irq,
          "STATUS 0x%x in cycle r, 0x%x uninterrupted", at(r)->status, before.status);
    for (int h = 0; h < 2; h++) {
        pins_t *p = &at(r)->host[h], *q = &before.host[h];

        CHECK(p->scan == q->scan && p->shift == q->shift && p->capture == q->capture &&
                  p->chan_in == q->chan_in,
              "host %d pins %d %d %d 0x%x in cycle r, %d %d %d 0x%x uninterrupted", h, p->scan,
              p->shift, p->capture, p->chan_in, q->scan, q->shift, q->capture, q->chan_in);
        CHECK(p->finished == q->finished && p->fail == q->fail && p->count == q->count &&
                  p->pattern == q->pattern && p->shift_index == q->shift_index &&
                  p->mask == q->mask,
              "host %d results in cycle r", h);
    }
    CHECK(at(r)->host[0].scan && at(r)->host[0].shift && at(r)->valid,
          "cycle r is not a shift with a word leaving");

    /* Every output idle in r + 1, the first cycle after the reset, with its setup phase */
    step();
    CHECK(!at(r + 1)->valid && !at(r + 1)->active && !at(r + 1)->done &&
              at(r + 1)->status == 0 && at(r + 1)->progress == 0 && at(r + 1)->irq == 0,
          "top outputs in cycle r + 1");
    for (int h = 0; h < 2; h++)
        CHECK(!at(r + 1)->host[h].scan && !at(r + 1)->host[h].shift &&
                  !at(r + 1)->host[h].capture && at(r + 1)->host[h].chan_in == 0 &&
                  !at(r + 1)->host[h].finished && at(r + 1)->host[h].count == 0,
              "host %d outputs in cycle r + 1", h);

    /* The write decided in r is lost, and nothing of the session is left */
    CHECK(ssm_session_state() == SSM_STATE_NONE && ssm_request_cycle() < 0,
          "state %d, R %" PRId64 " after the reset", ssm_session_state(), ssm_request_cycle());
    CHECK(ssm_dut_errors() == 0, "%d core-side contract errors in cycle r", ssm_dut_errors());

    /* Start decided in r + 2 */
    session(words, count, 25, 4000);
    CHECK(ssm_request_cycle() == r + 2, "restart R %" PRId64, ssm_request_cycle());

    /* Words in flight in r and before never leave, the word of r + 1 does */
    for (int64_t t = r + 1; t <= r + 1 + latency; t++)
        CHECK(at(t)->valid == (t == r + 1 + latency && inputs[(r + 1) % MAX_TRACE].valid),
              "ssn_out_valid %d in cycle %" PRId64, at(t)->valid, t);
    n_restarted = out_words(ssm_a_cycle() + latency, restarted, count);
    CHECK(n_restarted == count, "%" PRId64 " words after the restart", n_restarted);
    for (int64_t w = 0; w < count && w < n_restarted; w++)
        CHECK(restarted[w] == reference[w], "word %" PRId64 " differs after the restart", w);
    for (int h = 0; h < 2; h++) {
        pins_t *p = &at(now - 1)->host[h];

        CHECK(p->count == reference_result[h].count && p->fail == reference_result[h].fail &&
                  p->pattern == reference_result[h].pattern &&
                  p->shift_index == reference_result[h].shift_index &&
                  p->mask == reference_result[h].mask,
              "host %d results differ after the restart", h);
    }
    CHECK(at(now - 1)->done && at(now - 1)->fail, "restart done %d fail %d", at(now - 1)->done,
          at(now - 1)->fail);
    check_clean("reset first cycle");
    end_case();
}

/* chan_in of every host is cleared in B, lanes at or above IN_BITS stay low */
static void test_chan_in(void)
{
    static const int lanes[2] = {4, 4}, hops[2] = {0, 0};
    static uint64_t ones[256];
    int64_t b1, b2, count, first, shifts = 0;

    begin_case("chan_in of every host cleared in B, lanes at or above IN_BITS low");
    build(16, 2, 128, lanes, lanes, hops);
    for (int w = 0; w < 256; w++)
        ones[w] = 0xFFFF;

    /* First session leaves every lane of both hosts high */
    set_cfg(16, 2, 7, 2, 1, 1);
    ssm_set_host(0, SSM_MODE_UNLOAD, 0, 4, 4);
    ssm_set_host(1, SSM_MODE_UNLOAD, 4, 4, 4);
    CHECK(ssm_cfg_check() == 0, "check 0x%x", ssm_cfg_check());
    count = ssm_total_words();
    run_to(4);
    first = now;
    session(ones, count, 0, 2000);
    b1 = ssm_b_cycle();
    CHECK(at(now - 1)->host[0].chan_in == 0xF && at(now - 1)->host[1].chan_in == 0xF,
          "chan_in 0x%x 0x%x after the first session", at(now - 1)->host[0].chan_in,
          at(now - 1)->host[1].chan_in);

    /* Second session: host 0 takes two lanes, host 1 is off */
    ssm_set_host(0, SSM_MODE_UNLOAD, 0, 2, 4);
    ssm_set_host(1, SSM_MODE_OFF, 4, 4, 4);
    CHECK(ssm_cfg_check() == 0, "check 0x%x", ssm_cfg_check());
    count = ssm_total_words();
    session(ones, count, 0, 2000);
    b2 = ssm_b_cycle();
    CHECK(at(b2 - 1)->host[0].chan_in == 0xF && at(b2 - 1)->host[1].chan_in == 0xF,
          "chan_in not held up to B");

    for (int64_t t = first + 1; t < now; t++) {
        for (int h = 0; h < 2; h++) {
            if (at(t)->host[h].chan_in != at(t - 1)->host[h].chan_in)
                CHECK(at(t)->host[h].shift || t == b1 || t == b2,
                      "host %d chan_in changed in cycle %" PRId64 " without a shift", h, t);
        }
        if (t < b2)
            continue;
        CHECK(at(t)->host[1].chan_in == 0 && !at(t)->host[1].scan && !at(t)->host[1].shift &&
                  !at(t)->host[1].capture,
              "off host 1 in cycle %" PRId64 ": chan_in 0x%x", t, at(t)->host[1].chan_in);
        CHECK((at(t)->host[0].chan_in & ~0x3u) == 0, "host 0 chan_in 0x%x in cycle %" PRId64,
              at(t)->host[0].chan_in, t);
        if (at(t)->host[0].shift) {
            CHECK(at(t)->host[0].chan_in == 0x3, "host 0 shift in cycle %" PRId64 ": 0x%x", t,
                  at(t)->host[0].chan_in);
            shifts++;
        }
    }
    CHECK(at(b2)->host[0].chan_in == 0 && at(b2)->host[1].chan_in == 0, "chan_in in B");
    CHECK(shifts == 6, "%" PRId64 " shifts in the second session", shifts);
    check_clean("chan_in");
    end_case();
}

/* A chain that the first load cannot flush is a testbench error */
static void test_chain_length(void)
{
    static const int lanes[2] = {4, 4}, hops[2] = {0, 0};

    begin_case("a chain longer than SHIFT_LENGTH is flagged when a start is accepted");
    build(16, 2, 128, lanes, lanes, hops);
    set_cfg(16, 3, 7, 1, 1, 1);
    ssm_set_host(0, SSM_MODE_UNLOAD, 0, 4, 4);
    ssm_set_host(1, SSM_MODE_OFF, 0, 4, 4);
    CHECK(ssm_cfg_check() == 0, "check 0x%x", ssm_cfg_check());

    /* SHIFT_LENGTH flops on an active host, more on an off one */
    CHECK(ssm_core_length(0, 2, 3) == 0 && ssm_core_length(1, 1, 9) == 0, "lengths refused");
    run_to(4);
    ctrl_write(1, 0);
    run_to(now + 20);
    CHECK(ssm_model_errors() == 0, "flagged: %s", ssm_error_text());
    ctrl_write(0, 1);
    run_to(now + ssm_network_latency() + 4);
    CHECK(ssm_session_state() == SSM_STATE_ABORTED, "state %d", ssm_session_state());

    /* One flop more on the active host */
    CHECK(ssm_core_length(0, 3, 4) == 0, "length 4 refused");
    ctrl_write(1, 0);
    step();
    CHECK(ssm_model_errors() == 1 && strstr(ssm_error_text(), "SHIFT_LENGTH 3"),
          "%d model errors: %s", ssm_model_errors(), ssm_error_text());
    printf("  flagged: %s\n", ssm_error_text());
    end_case();
}

/* Core by hand: chain order, chan_out before the shift, capture keyed by burst */
static void test_core(void)
{
    ssc_core_t a, b;
    uint32_t seen[5];
    static const uint32_t in[5] = {0x1, 0x0, 0x1, 0x1, 0x0};
    static const uint32_t expect[5] = {0x0, 0x0, 0x0, 0x1, 0x0};

    begin_case("testbench core by hand");
    ssc_init(&a, 2, 1);
    ssc_set_length(&a, 0, 3);
    ssc_set_length(&a, 1, 2);

    /* Lane 0 of length 3 shows its input three shifts later */
    for (int k = 0; k < 5; k++) {
        seen[k] = ssc_chan_out(&a);
        ssc_shift(&a, in[k]);
    }
    for (int k = 0; k < 5; k++)
        CHECK(seen[k] == expect[k], "chan_out before shift %d: 0x%x, expected 0x%x", k, seen[k],
              expect[k]);
    CHECK(ssc_bit(&a, 0, 0) == 0 && ssc_bit(&a, 0, 1) == 1 && ssc_bit(&a, 0, 2) == 1,
          "lane 0 holds %d%d%d", ssc_bit(&a, 0, 0), ssc_bit(&a, 0, 1), ssc_bit(&a, 0, 2));

    /* One flipped flop changes the capture; the same state captures alike */
    ssc_init(&b, 2, 1);
    ssc_set_length(&b, 0, 3);
    ssc_set_length(&b, 1, 2);
    ssc_copy(&b, &a);
    ssc_capture(&a);
    ssc_capture(&b);
    CHECK(ssc_differ(&a, &b) == 0, "equal states captured differently");
    ssc_set_bit(&b, 1, 1, !ssc_bit(&b, 1, 1));
    ssc_copy(&a, &b);
    ssc_set_bit(&a, 1, 1, !ssc_bit(&a, 1, 1));
    ssc_capture(&a);
    ssc_capture(&b);
    CHECK(ssc_differ(&a, &b) > 0, "a flipped flop left the capture unchanged");

    /* The second pulse of a burst differs from the first, a shift restarts the burst */
    ssc_copy(&b, &a);
    ssc_shift(&a, 0);
    ssc_shift(&b, 0);
    ssc_capture(&a);
    ssc_capture(&b);
    ssc_capture(&b);
    ssc_copy(&a, &b);
    CHECK(a.burst == 2, "burst %" PRIu64, a.burst);
    ssc_shift(&a, 0);
    CHECK(a.burst == 0, "shift kept the burst");

    /* Stuck flop */
    ssc_set_stuck(&a, 0, 2, 1);
    for (int k = 0; k < 4; k++) {
        CHECK(ssc_chan_out(&a) & 1u, "stuck last flop reads 0");
        ssc_shift(&a, 0);
    }
    ssc_set_stuck(&a, 0, 0, -1);
    ssc_free(&a);
    ssc_free(&b);
    end_case();
}

/* Abort before K, START and ABORT in one write, abort at F and at E */
static void test_abort_edges(void)
{
    static const int lanes[2] = {4, 4}, hops[2] = {0, 1};
    static uint64_t words[1024];
    int64_t count, q, k, e_plain, r;
    uint32_t ignored;

    begin_case("abort before K, START with ABORT, abort at E - 1 and at E");
    build(16, 2, 128, lanes, lanes, hops);

    /* Abort before K of a start that the check would refuse */
    set_cfg(12, 1, 4, 1, 2, 2);
    ssm_set_host(0, SSM_MODE_UNLOAD, 0, 4, 4);
    run_to(10);
    ctrl_write(1, 0);
    step();
    k = ssm_k_cycle();
    run_to(k - 3);
    q = now;
    ctrl_write(0, 1);
    run_to(q + 2 + ssm_network_latency() + 3);
    for (int64_t t = 10; t < now; t++) {
        CHECK(!at(t)->done && !at(t)->cfg_error && !(at(t)->status & SSM_STATUS_CFG_ERR) &&
                  !at(t)->host[0].scan,
              "cycle %" PRId64 " shows the check", t);
        CHECK(!!(at(t)->status & SSM_STATUS_BUSY) == (t >= 12 && t < q + 2 + ssm_network_latency()),
              "BUSY in %" PRId64, t);
    }
    CHECK(at(now - 1)->status == SSM_STATUS_ABORTED, "STATUS 0x%x", at(now - 1)->status);

    /* Uninterrupted reference for E */
    set_cfg(16, 2, 6, 2, 1, 1);
    ssm_set_host(0, SSM_MODE_UNLOAD, 0, 4, 4);
    ssm_set_host(1, SSM_MODE_COMPARE, 4, 2, 3);
    CHECK(ssm_cfg_check() == 0, "check 0x%x", ssm_cfg_check());
    for (int h = 0; h < 2; h++)
        ssm_core_fill(h, 60 + h);
    count = ssm_stream_make(2, 0);
    for (int64_t w = 0; w < count; w++)
        words[w] = ssm_stream_word(w);
    r = session(words, count, 0, 2000);
    e_plain = ssm_e_cycle() - r;
    CHECK(at(now - 1)->done && at(now - 1)->pass, "reference session");

    /* Abort arbitrated in E - 1 = F: done never rises */
    for (int h = 0; h < 2; h++)
        ssm_core_fill(h, 60 + h);
    r = now;
    ctrl_write(1, 0);
    step();
    feed_words = words;
    feed_count = count;
    feed_next = 0;
    feed_from = ssm_a_cycle();
    run_to(r + e_plain - 2);
    ctrl_write(0, 1);
    run_to(now + 30);
    CHECK(ssm_session_state() == SSM_STATE_ABORTED && ssm_q_cycle() == r + e_plain - 2,
          "abort in F did not act");
    for (int64_t t = r + 2; t < now; t++) {
        int drained = t == ssm_q_cycle() + 2 + ssm_network_latency();

        CHECK(!at(t)->done && !at(t)->pass && !at(t)->fail && !(at(t)->irq & SSM_IRQ_DONE),
              "done, pass or fail in %" PRId64 " after an abort in F", t);
        CHECK(!!(at(t)->irq & SSM_IRQ_ABORT) == drained, "irq ABORT in %" PRId64, t);
    }

    /*
     * Abort arbitrated in F - 1: every FINISHED is set in Q + 2 = F and kept,
     * and done stays low because the abort acted
     */
    for (int h = 0; h < 2; h++)
        ssm_core_fill(h, 60 + h);
    r = now;
    ctrl_write(1, 0);
    step();
    feed_words = words;
    feed_count = count;
    feed_next = 0;
    feed_from = ssm_a_cycle();
    run_to(r + e_plain - 3);
    ctrl_write(0, 1);
    run_to(now + 30);
    CHECK(ssm_session_state() == SSM_STATE_ABORTED, "abort in F - 1 did not act");
    CHECK(at(now - 1)->host[0].finished && at(now - 1)->host[1].finished,
          "FINISHED of Q + 2 not kept");
    for (int64_t t = r + 2; t < now; t++)
        CHECK(!at(t)->done, "done in %" PRId64 " after an abort in F - 1", t);

    /* Abort arbitrated in E finds the block idle */
    for (int h = 0; h < 2; h++)
        ssm_core_fill(h, 60 + h);
    r = now;
    ctrl_write(1, 0);
    step();
    feed_words = words;
    feed_count = count;
    feed_next = 0;
    feed_from = ssm_a_cycle();
    run_to(r + e_plain - 1);
    ctrl_write(0, 1);
    run_to(now + 30);
    CHECK(ssm_session_state() == SSM_STATE_ENDED && ssm_e_cycle() == r + e_plain,
          "abort in E acted, state %d", ssm_session_state());
    CHECK(at(now - 1)->done && !(at(now - 1)->status & SSM_STATUS_ABORTED), "abort in E");

    /* START with ABORT: abort on a busy block with the start flagged, start on an idle one */
    ignored = (uint32_t)ssm_starts_ignored();
    r = now;
    ctrl_write(1, 1);
    step();
    CHECK(ssm_request_cycle() == r, "START with ABORT on an idle block was no start");
    run_to(r + 8);
    ctrl_write(1, 1);
    run_to(now + 5);
    CHECK(ssm_session_state() == SSM_STATE_ABORTED && ssm_starts_ignored() == (int)ignored + 1,
          "START with ABORT on a busy block: state %d", ssm_session_state());
    run_to(now + 30);
    check_clean("abort edges");
    end_case();
}

/* Broadcast: two compare hosts share a slice, one core has a stuck flop */
static void test_broadcast(void)
{
    static const int lanes[3] = {4, 4, 4}, hops[3] = {1, 0, 2};
    static uint64_t words[2048];
    int64_t count, first_fail = -1;

    begin_case("broadcast compare with a stuck flop in one core");
    build(32, 3, 256, lanes, lanes, hops);
    set_cfg(40, 6, 7, 3, 2, 3);
    ssm_set_host(0, SSM_MODE_COMPARE, 8, 4, 4);
    ssm_set_host(1, SSM_MODE_COMPARE, 8, 4, 4);
    ssm_set_host(2, SSM_MODE_UNLOAD, 0, 4, 4);
    CHECK(ssm_cfg_check() == 0, "check 0x%x", ssm_cfg_check());
    for (int h = 0; h < 3; h++) {
        for (int lane = 0; lane < 4; lane++)
            ssm_core_length(h, lane, 6);
        ssm_core_fill(h, h < 2 ? 100 : 7);
    }
    count = ssm_stream_make(31, 0);
    for (int64_t w = 0; w < count; w++)
        words[w] = ssm_stream_word(w);

    /* Stuck on both sides so that the model predicts the failing DUT */
    ssm_core_stuck(1, SSM_SIDE_DUT, 2, 3, 1);
    ssm_core_stuck(1, SSM_SIDE_MODEL, 2, 3, 1);
    run_to(4);
    session(words, count, 20, 4000);
    CHECK(at(now - 1)->done && at(now - 1)->fail, "session did not fail");
    CHECK(!at(now - 1)->host[0].fail && at(now - 1)->host[0].count == 0, "host 0 failed");
    CHECK(at(now - 1)->host[1].fail && at(now - 1)->host[1].count > 0, "host 1 passed");
    for (int64_t t = ssm_a_cycle(); t < now; t++) {
        if (at(t)->host[1].count && first_fail < 0)
            first_fail = t;
    }
    /* The capture spreads the stuck flop over every lane, so pattern 0 shift 0 fails */
    CHECK(first_fail > 0 && at(first_fail)->host[1].count == 1 &&
              at(now - 1)->host[1].pattern == 0 && at(now - 1)->host[1].shift_index == 0 &&
              at(now - 1)->host[1].mask != 0 && at(now - 1)->host[1].mask < 0x10u,
          "first fail pattern %u shift %u lanes 0x%x", at(now - 1)->host[1].pattern,
          at(now - 1)->host[1].shift_index, at(now - 1)->host[1].mask);
    printf("  host 1: %u failing compares, first in pattern %u shift %u\n",
           at(now - 1)->host[1].count, at(now - 1)->host[1].pattern,
           at(now - 1)->host[1].shift_index);
    check_clean("broadcast");
    end_case();
}

/* The core-side contract checker of the DUT side */
static void test_dut_contract(void)
{
    static const int lanes[1] = {4}, hops[1] = {0};

    begin_case("core-side contract checks on the DUT side");
    build(8, 1, 64, lanes, lanes, hops);
    set_cfg(16, 4, 4, 1, 3, 1);
    ssm_dut_core(0, 0, 0, 1, 0, 0);
    CHECK(ssm_dut_errors() == 1, "shift with scan_en low: %d", ssm_dut_errors());
    ssm_dut_core(0, 1, 1, 0, 1, 0);
    CHECK(ssm_dut_errors() == 2, "capture with scan_en high: %d", ssm_dut_errors());
    ssm_dut_core(0, 2, 1, 1, 0, 0);
    CHECK(ssm_dut_errors() == 3, "shift within SETTLE of the rise: %d", ssm_dut_errors());
    ssm_dut_core(0, 4, 1, 1, 0, 0);
    CHECK(ssm_dut_errors() == 3, "shift SETTLE cycles after the rise: %d", ssm_dut_errors());
    end_case();
}

/* SN1: abort in every cycle of the first network latency after A, restart at once */
static void test_abort_sweep(void)
{
    static const int lanes[3] = {4, 6, 4}, hops[3] = {2, 2, 2};
    static uint64_t words[2048], reference[2048], restarted[2048];
    pins_t reference_result[3];
    int64_t count, latency, n_reference;
    int sweeps = 0;

    begin_case("abort in every cycle of the first network latency, then restart (SN1)");
    build(16, 3, 256, lanes, lanes, hops);
    latency = ssm_network_latency();
    set_cfg(30, 4, 5, 3, 2, 2);
    ssm_set_host(0, SSM_MODE_UNLOAD, 20, 4, 3);
    ssm_set_host(1, SSM_MODE_COMPARE, 0, 6, 4);
    ssm_set_host(2, SSM_MODE_UNLOAD, 15, 4, 4);
    CHECK(ssm_cfg_check() == 0, "check 0x%x", ssm_cfg_check());

    /* Chains no longer than SHIFT_LENGTH, so that the first load flushes them */
    for (int h = 0; h < 3; h++) {
        for (int lane = 0; lane < lanes[h]; lane++)
            ssm_core_length(h, lane, 1 + (lane + h) % 4);
        ssm_core_fill(h, 300 + h);
    }
    count = ssm_stream_make(17, 0);
    ssm_stream_flip(1, 9, 3);
    for (int64_t w = 0; w < count; w++)
        words[w] = ssm_stream_word(w);
    run_to(3);
    session(words, count, 0, 4000);
    n_reference = out_words(ssm_a_cycle() + latency, reference, count);
    for (int h = 0; h < 3; h++)
        reference_result[h] = at(now - 1)->host[h];
    CHECK(n_reference == count && at(now - 1)->fail, "reference run");

    for (int64_t offset = -2; offset <= latency + 4; offset++) {
        int64_t q, idle, n_restarted;

        ctrl_write(1, 0);
        step();
        feed_words = words;
        feed_count = count;
        feed_next = 0;
        feed_from = ssm_a_cycle();
        run_to(ssm_a_cycle() + offset);
        q = now;
        ctrl_write(0, 1);
        feed_count = 0;
        idle = q + 2 + latency;
        run_to(idle - 1);

        /* Restart arbitrated in the cycle in which BUSY falls */
        session(words, count, 0, 4000);
        CHECK(ssm_request_cycle() == idle - 1, "offset %" PRId64 ": restart R %" PRId64, offset,
              ssm_request_cycle());
        n_restarted = out_words(ssm_a_cycle() + latency, restarted, count);
        CHECK(n_restarted == count, "offset %" PRId64 ": %" PRId64 " words", offset, n_restarted);
        for (int64_t w = 0; w < count && w < n_restarted; w++)
            CHECK(restarted[w] == reference[w], "offset %" PRId64 ": word %" PRId64 " differs",
                  offset, w);
        for (int h = 0; h < 3; h++) {
            pins_t *p = &at(now - 1)->host[h];

            CHECK(p->count == reference_result[h].count && p->fail == reference_result[h].fail &&
                      p->pattern == reference_result[h].pattern &&
                      p->shift_index == reference_result[h].shift_index &&
                      p->mask == reference_result[h].mask && p->finished,
                  "offset %" PRId64 ": host %d results differ", offset, h);
        }
        CHECK(at(now - 1)->done && at(now - 1)->fail, "offset %" PRId64 ": done/fail", offset);
        sweeps++;
    }
    printf("  %d aborts from A - 2 to A + %" PRId64 "\n", sweeps, latency + 4);
    check_clean("sweep");
    end_case();
}

int main(void)
{
    setvbuf(stdout, NULL, _IOLBF, 0);
    trace = calloc(MAX_TRACE, sizeof(*trace));
    inputs = calloc(MAX_TRACE, sizeof(*inputs));
    if (!trace || !inputs)
        return 2;
    test_core();
    test_check();
    test_worked_pb10();
    test_worked_pb9();
    test_worked_pb8();
    test_refused();
    test_window_drift();
    test_first_load();
    test_saturation();
    test_abort_drain();
    test_gaps();
    test_reset();
    test_reset_first_cycle();
    test_chan_in();
    test_chain_length();
    test_abort_edges();
    test_abort_sweep();
    test_broadcast();
    test_dut_contract();
    test_deep_network();
    test_random_sessions();
    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
