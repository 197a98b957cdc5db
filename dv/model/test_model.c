/* Reference model self-test */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rlb_model.h"

static int failures;
static const char *first_failure;

#define CHECK(cond, what)                                                                    \
    do {                                                                                     \
        if (!(cond)) {                                                                       \
            printf("  mismatch: %s (%s:%d)\n", what, __FILE__, __LINE__);                    \
            if (!failures)                                                                   \
                first_failure = what;                                                        \
            failures++;                                                                      \
        }                                                                                    \
    } while (0)

#define CHECK_EQ(seen, expected, what)                                                       \
    do {                                                                                     \
        unsigned long long seen_value = (unsigned long long)(seen);                          \
        unsigned long long expected_value = (unsigned long long)(expected);                  \
        if (seen_value != expected_value)                                                    \
            printf("  %s: expected 0x%llx, seen 0x%llx\n", what, expected_value, seen_value); \
        CHECK(seen_value == expected_value, what);                                           \
    } while (0)

static void build_small(void)
{
    CHECK_EQ(rlb_model_build(64, 512, 512, 4, 32, 64, 32, 8, 8, 16, 64), 0, "small build");
}

static void build_fold(void)
{
    CHECK_EQ(rlb_model_build(100, 4096, 17, 32, 17, 17, 16, 8, 32, 16, 64), 0, "fold build");
}

/* Plain LBIST configuration with the given timing fields */
static void configure(int shift_div, int settle, int domain_en, int pulses, int stagger, int gap,
                      int shift_length, int pattern_count)
{
    rlb_model_set_config(0, 0, 0, 0, 0, shift_div, settle, domain_en, pulses, stagger, gap,
                         shift_length, pattern_count, 0, 0, 0, 0, 0, 0);
}

/* Galois step */
static void test_galois(void)
{
    uint64_t mask = rlb_poly(16, 0);

    printf("galois step\n");
    CHECK_EQ(mask, 0x2d, "poly(16, 0)");
    CHECK_EQ(rlb_galois_step(0x8001, mask, 16), 0x002f, "step of 0x8001");
    CHECK_EQ(rlb_galois_step(0x4000, mask, 16), 0x8000, "step of 0x4000");
    CHECK_EQ(rlb_galois_step(0xffff, mask, 16), 0xffd3, "step of 0xffff");
    CHECK_EQ(rlb_galois_step(1ULL << 63, rlb_poly(64, 0), 64), rlb_poly(64, 0), "64-bit wrap");
    CHECK_EQ(rlb_galois_step(0x9E3779B9, RLB_HOLD_MASK, 32), 0x3C2EF375, "hold step");

    /* Every table entry is below its degree and has the constant term */
    for (int degree = 16; degree <= 64; degree++)
        for (int index = 0; index < 4; index++) {
            uint64_t entry = rlb_poly(degree, index);

            CHECK((entry & 1) && (degree == 64 || entry >> degree == 0), "table entry shape");
        }

    /* Confirm the full period of every 16- to 20-bit polynomial */
    for (int degree = 16; degree <= 20; degree++) {
        for (int index = 0; index < 4; index++) {
            uint64_t x = 1;
            uint64_t steps = 0;
            char what[64];

            do {
                x = rlb_galois_step(x, rlb_poly(degree, index), degree);
                steps++;
            } while (x != 1 && steps <= (1ULL << degree));
            snprintf(what, sizeof what, "period of poly(%d, %d)", degree, index);
            CHECK_EQ(steps, (1ULL << degree) - 1, what);
        }
    }
}

/* Binomials and phase shifter rows */
static void test_binomial(void)
{
    printf("binomials\n");
    CHECK_EQ(rlb_binomial(15, 6), 5005, "C(15, 6)");
    CHECK_EQ(rlb_binomial(63, 4), 595665, "C(63, 4)");
    CHECK_EQ(rlb_binomial(63, 6), 67945521, "C(63, 6)");
    CHECK_EQ(rlb_binomial(64, 32), 1832624140942590534ULL, "C(64, 32)");
    CHECK_EQ(rlb_binomial(5, 7), 0, "C(5, 7)");
}

static void test_ps_hand(void)
{
    printf("phase shifter rows by hand\n");

    /* W 16, 16 chains: K 7, idx(5) = 782, gaps {0,4,6,7,8,11,12}, offset 1 */
    CHECK_EQ(rlb_ps_tap_count(16, 32), 7, "K at W 16");
    CHECK_EQ(rlb_ps_row_for(16, 32, 5), 0x33A2, "row 5 at W 16");

    /* W 64, 64 chains: idx(1) = 530824, gaps {0,3,5,14,18,26,30}, offset 1 */
    CHECK_EQ(rlb_ps_tap_count(64, 128), 7, "K at W 64, 64 chains");
    CHECK_EQ(rlb_ps_row_for(64, 128, 1), 0x88088052, "row 1 at W 64");

    /* Row 0 is gaps {0,1,...,K-1} at offset 0 */
    CHECK_EQ(rlb_ps_row_for(64, 128, 0), 0x7f, "row 0 at W 64");
    CHECK_EQ(rlb_ps_tap_count(32, 128), 7, "K for the small build");
    CHECK_EQ(rlb_ps_tap_count(64, 2048), 7, "K for the large build");
    CHECK_EQ(rlb_ps_tap_count(16, 4096), 7, "K at W 16, 2048 chains");
    CHECK_EQ(rlb_ps_tap_count(16, 5006), 0, "W 16 with too many rows");

    CHECK_EQ(rlb_ps_tap_count(64, 580), 7, "K at 580 rows");
    CHECK_EQ(rlb_ps_tap_count(64, 582), 7, "K at 582 rows");
    CHECK_EQ(rlb_ps_tap_count(64, 1), 7, "K at one row");
}

/* Next bit set of the same count, in increasing order */
static uint64_t next_combination(uint64_t v)
{
    uint64_t t = v | (v - 1);
    return (t + 1) | (((~t & -~t) - 1) >> (__builtin_ctzll(v) + 1));
}

/* Compare every row with an enumeration of gap sets in colex order */
static void check_ps_enumeration(int width, int rows)
{
    int taps = rlb_ps_tap_count(width, rows);
    uint64_t patterns = rlb_binomial(width - 1, taps - 1);
    uint64_t combination = (1ULL << (taps - 1)) - 1;
    uint64_t rank = 0;
    int bad = 0;
    char what[80];

    for (int r = 0; r < rows; r++) {
        uint64_t index = (uint64_t)((unsigned __int128)r * patterns / (unsigned)rows);
        uint64_t gaps;
        int top;
        uint64_t expected;

        while (rank < index) {
            combination = next_combination(combination);
            rank++;
        }
        gaps = 1 | (combination << 1);
        top = 63 - __builtin_clzll(gaps);
        expected = gaps << (r % (width - top));
        if (expected != rlb_ps_row_for(width, rows, r) && bad++ < 3)
            printf("  row %d: expected 0x%llx, seen 0x%llx\n", r, (unsigned long long)expected,
                   (unsigned long long)rlb_ps_row_for(width, rows, r));
    }
    snprintf(what, sizeof what, "enumerated rows at W %d, %d rows", width, rows);
    CHECK_EQ(bad, 0, what);
}

static void test_ps_enumeration(void)
{
    static const int cases[][2] = {{16, 32}, {16, 4096}, {17, 200}, {32, 128},
                                   {64, 128}, {64, 2048}, {40, 64}, {64, 32}};

    printf("phase shifter rows by enumeration\n");
    for (unsigned c = 0; c < sizeof cases / sizeof cases[0]; c++)
        check_ps_enumeration(cases[c][0], cases[c][1]);

    /* Built rows match and are distinct */
    build_small();
    for (int r = 0; r < 128; r++) {
        CHECK_EQ(rlb_model_ps_row(r), rlb_ps_row_for(32, 128, r), "built row");
        for (int s = 0; s < r; s++)
            CHECK(rlb_model_ps_row(r) != rlb_model_ps_row(s), "distinct rows");
    }
}

/* Compactor and MISR folding */
static void set_chain(uint32_t *vector, int chain)
{
    vector[chain / 32] |= 1u << (chain % 32);
}

static void test_fold(void)
{
    uint32_t so[RLB_VECTOR_WORDS];

    printf("compactor and MISR folding\n");
    build_fold();
    configure(0, 1, 1, 0, 0, 0, 17, 1);
    CHECK_EQ(rlb_model_unload_latency(), 3, "D with 100 chains on 32 channels");
    CHECK_EQ(rlb_model_fold(0xFFFFFFFF), 0, "32 channels folded onto 16 stages");
    CHECK_EQ(rlb_model_fold(0x00010001), 0, "channels 0 and 16 cancel");
    CHECK_EQ(rlb_model_fold(0x00010000), 0x1, "channel 16 onto stage 0");
    CHECK_EQ(rlb_model_fold(0x80000000), 0x8000, "channel 31 onto stage 15");
    CHECK_EQ(rlb_model_fold(0x00004002), 0x4002, "low channels in place");

    /* Chains 0, 32, 64 and 96 share channel 0 */
    memset(so, 0, sizeof so);
    set_chain(so, 0);
    set_chain(so, 32);
    CHECK_EQ(rlb_model_compact(so), 0, "chains 0 and 32 cancel");
    set_chain(so, 96);
    set_chain(so, 99);
    CHECK_EQ(rlb_model_compact(so), 0x9, "chains 96 and 99");

    /* MISR from zero: chain 16 reaches stage 0, then chain 48 */
    rlb_model_start();
    memset(so, 0, sizeof so);
    set_chain(so, 16);
    CHECK_EQ(rlb_model_unload(so), 0x10000, "channel of chain 16");
    CHECK_EQ(rlb_model_signature(), 0x1, "MISR after one unload");
    memset(so, 0, sizeof so);
    set_chain(so, 48);
    rlb_model_unload(so);
    CHECK_EQ(rlb_model_signature(), 0x3, "MISR after two unloads");

    /* Feedback with poly(16, 0) */
    memset(so, 0, sizeof so);
    set_chain(so, 15);
    for (int i = 0; i < 14; i++)
        rlb_model_unload((uint32_t[RLB_VECTOR_WORDS]){0});
    CHECK_EQ(rlb_model_signature(), 0xC000, "MISR shifted up");
    rlb_model_unload(so);
    CHECK_EQ(rlb_model_signature(), 0x002d, "MISR feedback");
    CHECK_EQ(rlb_model_expect_pass(0), 0, "pass against golden zero");

    /* 32 channels onto 20 stages */
    CHECK_EQ(rlb_model_build(100, 4096, 17, 32, 17, 17, 20, 8, 32, 16, 64), 0, "20-stage build");
    CHECK_EQ(rlb_model_fold(0x02000000), 1u << 5, "channel 25 onto stage 5");
    CHECK_EQ(rlb_model_fold(0x00090000), (1u << 19) | (1u << 16), "channels 16 and 19 in place");

    /* Tree depth at a fan-in of 64 and 65 */
    CHECK_EQ(rlb_tree_stages_for(1024, 16), 1, "fan-in 64");
    CHECK_EQ(rlb_tree_stages_for(130, 2), 2, "fan-in 65");
    CHECK_EQ(rlb_tree_stages_for(2048, 1), 2, "fan-in 2048");
    CHECK_EQ(rlb_model_build(1024, 256, 256, 16, 64, 64, 64, 8, 32, 16, 64), 0, "large build");
    CHECK_EQ(rlb_model_unload_latency(), 3, "D of the large build");
}

/* Period and timeline */
struct timeline_totals {
    long shift_pulses;
    long capture_pulses[RLB_MAX_DOMAINS];
    int order_ok;
    int guard_ok;
    int settle_ok;
};

static void walk_timeline(int domains, int settle, int pcap, struct timeline_totals *totals)
{
    int64_t end = rlb_model_end_cycle();
    int expected_phase = 0;
    int expected_pulse = 0;
    int low_run[RLB_MAX_DOMAINS] = {0};

    memset(totals, 0, sizeof *totals);
    totals->order_ok = 1;
    totals->guard_ok = 1;
    totals->settle_ok = 1;
    for (int64_t c = 0; c <= end + 2; c++) {
        int scan_en, clk_en, active, done, kind, phase, index;

        rlb_model_cycle(c, &scan_en, &clk_en, &active, &done, &kind, &phase, &index);
        if (c < end && (!active || done))
            totals->order_ok = 0;
        if (c >= end && (active || !done || scan_en || clk_en))
            totals->order_ok = 0;
        if (kind == RLB_PULSE_SHIFT) {
            totals->shift_pulses++;
            if (phase != expected_phase || index != expected_pulse)
                totals->order_ok = 0;
            if (scan_en != (1 << domains) - 1 || clk_en != scan_en)
                totals->guard_ok = 0;
            expected_pulse++;
        }
        for (int d = 0; d < domains; d++) {
            int pulse = (clk_en >> d) & 1;
            int enable = (scan_en >> d) & 1;

            if (pulse && !enable) {
                totals->capture_pulses[d]++;
                if (kind != RLB_PULSE_CAPTURE)
                    totals->guard_ok = 0;
                if (low_run[d] < settle)
                    totals->settle_ok = 0;
            }
            low_run[d] = enable ? 0 : low_run[d] + 1;
        }
        if (kind == RLB_PULSE_CAPTURE && (index < 0 || index >= pcap))
            totals->order_ok = 0;
        if (kind == RLB_PULSE_SHIFT) {
            int64_t first = rlb_model_first_pulse(phase);
            int64_t last = rlb_model_last_pulse(phase);

            if (c == last) {
                expected_phase++;
                expected_pulse = 0;
            } else if (c < first || c > last) {
                totals->order_ok = 0;
            }
        }
    }
}

static void test_timeline(void)
{
    struct timeline_totals totals;
    int scan_en, clk_en, active, done, kind, phase, index;

    printf("period and timeline\n");
    build_small();

    /* Simultaneous: L 4, N 2, SETTLE 3, PCAP 2 */
    configure(1, 3, 0x4A, 1, 0, 2, 4, 2);
    CHECK_EQ(rlb_model_capture_cycles(), 2, "C simultaneous");
    CHECK_EQ(rlb_model_period(), 4 * 2 + 3 + 2 + 4, "period simultaneous");

    /* Staggered: domains 1, 3 and 6 with GAP 2 */
    configure(1, 3, 0x4A, 1, 1, 2, 4, 2);
    CHECK_EQ(rlb_model_capture_cycles(), 3 * 2 + 2 * 2, "C staggered");
    CHECK_EQ(rlb_model_period(), 25, "period staggered");
    CHECK_EQ(rlb_model_first_pulse(0), 5, "F0");
    CHECK_EQ(rlb_model_last_pulse(0), 11, "T0");
    CHECK_EQ(rlb_model_first_pulse(1), 30, "F1");
    CHECK_EQ(rlb_model_end_cycle(), 61 + 3 + 2, "E - B");

    /* Fields taken from the register words */
    rlb_model_set_registers(0x00030000, 0x0A113205, 512, 9, 0, 0, 0, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_capture_cycles(), 3 * 2 + 2 * 10, "C from CAPTURE_CFG");
    CHECK_EQ(rlb_model_period(), 512 * 4 + 5 + 26 + 4, "period from the registers");
    CHECK_EQ(rlb_model_first_pulse(0), 7, "F0 with N 4");
    configure(1, 3, 0x4A, 1, 1, 2, 4, 2);

    /* Hand positions of pattern 0 */
    rlb_model_cycle(0, &scan_en, &clk_en, &active, &done, &kind, &phase, &index);
    CHECK(scan_en == 0xFF && clk_en == 0 && active && !done, "cycle B");
    rlb_model_cycle(7, &scan_en, &clk_en, &active, &done, &kind, &phase, &index);
    CHECK(kind == RLB_PULSE_SHIFT && phase == 0 && index == 1 && clk_en == 0xFF, "S0 pulse 1");
    rlb_model_cycle(8, &scan_en, &clk_en, &active, &done, &kind, &phase, &index);
    CHECK(kind == RLB_PULSE_NONE && clk_en == 0 && scan_en == 0xFF, "between shift pulses");
    rlb_model_cycle(12, &scan_en, &clk_en, &active, &done, &kind, &phase, &index);
    CHECK(scan_en == 0xB5 && clk_en == 0, "scan_en falls after T0");
    rlb_model_cycle(15, &scan_en, &clk_en, &active, &done, &kind, &phase, &index);
    CHECK(kind == RLB_PULSE_CAPTURE && clk_en == 0x02 && index == 0, "domain 1 pulse 0");
    rlb_model_cycle(16, &scan_en, &clk_en, &active, &done, &kind, &phase, &index);
    CHECK(clk_en == 0x02 && index == 1, "domain 1 pulse 1");
    rlb_model_cycle(17, &scan_en, &clk_en, &active, &done, &kind, &phase, &index);
    CHECK(clk_en == 0 && kind == RLB_PULSE_NONE, "gap after domain 1");
    rlb_model_cycle(19, &scan_en, &clk_en, &active, &done, &kind, &phase, &index);
    CHECK(clk_en == 0x08, "domain 3 pulse 0");
    rlb_model_cycle(24, &scan_en, &clk_en, &active, &done, &kind, &phase, &index);
    CHECK(clk_en == 0x40 && index == 1 && scan_en == 0xB5, "domain 6 pulse 1");
    rlb_model_cycle(25, &scan_en, &clk_en, &active, &done, &kind, &phase, &index);
    CHECK(clk_en == 0 && scan_en == 0xFF, "scan_en rises");
    rlb_model_cycle(30, &scan_en, &clk_en, &active, &done, &kind, &phase, &index);
    CHECK(kind == RLB_PULSE_SHIFT && phase == 1 && index == 0, "S1 pulse 0");
    rlb_model_cycle(62, &scan_en, &clk_en, &active, &done, &kind, &phase, &index);
    CHECK(scan_en == 0 && clk_en == 0 && active, "drain after SP");
    rlb_model_cycle(65, &scan_en, &clk_en, &active, &done, &kind, &phase, &index);
    CHECK(active && !done, "cycle E - 1");
    rlb_model_cycle(66, &scan_en, &clk_en, &active, &done, &kind, &phase, &index);
    CHECK(!active && done, "cycle E");

    /* Whole sessions, simultaneous and staggered */
    for (int stagger = 0; stagger <= 1; stagger++) {
        configure(2, 5, 0x4A, 3, stagger, 1, 6, 3);
        walk_timeline(8, 5, 4, &totals);
        CHECK_EQ(totals.shift_pulses, 4 * 6, "shift pulses");
        for (int d = 0; d < 8; d++)
            CHECK_EQ(totals.capture_pulses[d], (0x4A >> d) & 1 ? 3 * 4 : 0, "capture pulses");
        CHECK(totals.order_ok, "pulse order and result");
        CHECK(totals.guard_ok, "no clock enable with scan_en low outside a window");
        CHECK(totals.settle_ok, "settle before capture");
    }
}

/* Reseed entries */
static void test_reseed(void)
{
    static const int ri2_sc3[] = {0, -1, 1, -1, 2, -1, 0};
    static const int ri1_sc2[] = {0, 1, 0, 1, 0, 1};
    static const int ri3_sc16[] = {0, -1, -1, 1, -1};

    printf("reseed entries\n");
    build_small();
    rlb_model_set_config(0, 0, 0, 1, 0, 0, 1, 1, 0, 0, 0, 512, 6, 2, 3, 0, 0, 0, 0);
    for (int p = 0; p <= 6; p++)
        CHECK_EQ(rlb_model_reseed_entry(p), ri2_sc3[p], "P 6, RI 2, SC 3");
    rlb_model_set_config(0, 0, 0, 1, 0, 0, 1, 1, 0, 0, 0, 512, 5, 1, 2, 0, 0, 0, 0);
    for (int p = 0; p <= 5; p++)
        CHECK_EQ(rlb_model_reseed_entry(p), ri1_sc2[p], "P 5, RI 1, SC 2");
    rlb_model_set_config(0, 0, 0, 1, 0, 0, 1, 1, 0, 0, 0, 512, 4, 3, 16, 0, 0, 0, 0);
    for (int p = 0; p <= 4; p++)
        CHECK_EQ(rlb_model_reseed_entry(p), ri3_sc16[p], "P 4, RI 3, SC 16");
    rlb_model_set_config(0, 0, 0, 0, 0, 0, 1, 1, 0, 0, 0, 512, 4, 3, 16, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_reseed_entry(0), 0, "no reseed, S0");
    CHECK_EQ(rlb_model_reseed_entry(3), -1, "no reseed, S3");
}

/* Loads against a separate PRPG walk */
static void test_loads(void)
{
    uint32_t si[RLB_VECTOR_WORDS];
    uint32_t data[RLB_VECTOR_WORDS];
    uint32_t weight[RLB_VECTOR_WORDS];
    uint32_t offered[RLB_VECTOR_WORDS];
    uint64_t x = 0;
    uint64_t mask = rlb_poly(32, 2);
    int phase, pulse, count = 0, bad = 0;

    printf("PRPG loads with reseeding\n");
    build_small();
    rlb_model_set_seed(1, 0xFFFFFFFF00000001ULL);
    rlb_model_set_seed(2, 0x12345678);

    /* L 512, P 4, RI 2, SC 3, PRPG_POLY 2 */
    rlb_model_set_config(0, 2, 0, 1, 0, 0, 1, 1, 0, 0, 0, 512, 4, 2, 3, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_check_config(0), 0, "reseed configuration accepted");
    rlb_model_start();
    while (rlb_model_next_load(si, &phase, &pulse)) {
        if (pulse == 0 && phase % 2 == 0)
            x = rlb_model_get_seed((phase / 2) % 3) & 0xFFFFFFFF;
        rlb_model_expand(x, data, weight, offered);
        if (memcmp(si, data, sizeof si) != 0 && bad++ < 3)
            printf("  load mismatch at S%d pulse %d\n", phase, pulse);
        x = rlb_galois_step(x, mask, 32);
        count++;
    }
    CHECK_EQ(bad, 0, "loads follow the PRPG");
    CHECK_EQ(count, 5 * 512, "pulses in S0 to SP");
    CHECK_EQ(rlb_model_zero_guard(), 0, "no zero guard");

    /* Zero guard on a zero seed that bypasses the check */
    rlb_model_set_seed(0, 0xABCD000000000000ULL);
    rlb_model_set_config(0, 0, 0, 0, 0, 0, 1, 1, 0, 0, 0, 512, 1, 0, 0, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_ZERO_SEED, "zero seed refused");
    rlb_model_start();
    rlb_model_next_load(si, &phase, &pulse);
    CHECK_EQ(rlb_model_zero_guard(), 1, "zero guard fired");
    CHECK_EQ(rlb_model_prpg_state(), rlb_galois_step(1, rlb_poly(32, 0), 32), "loaded with 1");
}

/* Weighting */
static void test_weighting(void)
{
    uint32_t data[RLB_VECTOR_WORDS];
    uint32_t weight[RLB_VECTOR_WORDS];
    uint32_t offered[RLB_VECTOR_WORDS];
    int ones[3] = {0};
    int trials = 4000;
    uint64_t x = 0x1234567;

    printf("weighting\n");
    build_small();

    /* Groups 0 to 2 plain, AND and OR; code 3 on group 8 is not built */
    rlb_model_set_config(0, 0, 0, 0, 0, 0, 1, 1, 0, 0, 0, 512, 1, 0, 0, 0x24 | (3u << 16), 0, 0,
                         0);
    CHECK_EQ(rlb_model_check_config(0), 0, "weight code 3 of an unbuilt group ignored");
    for (int t = 0; t < trials; t++) {
        rlb_model_expand(x, data, weight, offered);
        for (int i = 0; i < 64; i++) {
            int a = (data[i / 32] >> (i % 32)) & 1;
            int b = (weight[i / 32] >> (i % 32)) & 1;
            int bit = (offered[i / 32] >> (i % 32)) & 1;
            int group = i % 8;
            int expected = group == 1 ? (a & b) : group == 2 ? (a | b) : a;

            CHECK(bit == expected, "offered bit");
            if (group < 3)
                ones[group] += bit;
        }
        x = rlb_galois_step(x, rlb_poly(32, 0), 32);
    }

    /* Each group has eight chains per vector */
    printf("  ones: plain %.3f, AND %.3f, OR %.3f\n", ones[0] / (8.0 * trials),
           ones[1] / (8.0 * trials), ones[2] / (8.0 * trials));
    CHECK(ones[0] > 0.45 * 8 * trials && ones[0] < 0.55 * 8 * trials, "plain near 0.5");
    CHECK(ones[1] > 0.20 * 8 * trials && ones[1] < 0.30 * 8 * trials, "AND near 0.25");
    CHECK(ones[2] > 0.70 * 8 * trials && ones[2] < 0.80 * 8 * trials, "OR near 0.75");
}

/* Hold select and low-toggle fill */
static void test_hold(void)
{
    static const uint32_t hand[] = {0x9E3779B9, 0x3C2EF375, 0x785DE6EA, 0xF0BBCDD4, 0xE1379BAF};
    uint32_t si[RLB_VECTOR_WORDS];
    uint32_t first[RLB_VECTOR_WORDS];
    int phase, pulse, bad = 0, toggles = 0;

    printf("hold select and low-toggle fill\n");
    build_small();
    for (int p = 0; p < 5; p++)
        CHECK_EQ(rlb_model_hold_state(p), hand[p], "hold-select state");

    /* All eight groups may hold: S0 holds 0xB9, S1 0x75 */
    rlb_model_set_config(0, 0, 0, 0, 0, 0, 1, 1, 0, 0, 0, 512, 1, 0, 0, 0, 0, 0x1FF, 0);
    CHECK_EQ(rlb_model_hold_groups(0), 0xB9, "held groups in S0");
    CHECK_EQ(rlb_model_hold_groups(1), 0x75, "held groups in S1");
    CHECK_EQ(rlb_model_hold_groups(2), 0xEA, "held groups in S2");
    rlb_model_start();
    while (rlb_model_next_load(si, &phase, &pulse)) {
        uint32_t held = rlb_model_hold_groups(phase);

        if (pulse == 0)
            memcpy(first, si, sizeof si);
        for (int i = 0; i < 64; i++) {
            int bit = (si[i / 32] >> (i % 32)) & 1;
            int start = (first[i / 32] >> (i % 32)) & 1;

            if ((held >> (i % 8)) & 1)
                bad += bit != start;
            else
                toggles += bit != start;
        }
    }
    CHECK_EQ(bad, 0, "held chains keep their first bit");
    CHECK(toggles > 1000, "free chains toggle");
}

/* Start check */
static void test_config_check(void)
{
    printf("start check\n");
    CHECK_EQ(rlb_model_build(64, 512, 300, 4, 32, 64, 32, 4, 8, 4, 64), 0, "narrow build");

    configure(0, 1, 1, 0, 0, 0, 300, 1);
    CHECK_EQ(rlb_model_check_config(0), 0, "minimal configuration");
    configure(0, 1, 1, 0, 0, 0, 299, 1);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_SHIFT_LENGTH, "L below LONGEST_CHAIN");
    configure(0, 1, 1, 0, 0, 0, 512, 1);
    CHECK_EQ(rlb_model_check_config(0), 0, "L at MAX_CHAIN_LENGTH");
    configure(0, 1, 1, 0, 0, 0, 513, 1);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_SHIFT_LENGTH, "L above MAX_CHAIN_LENGTH");
    configure(0, 1, 1, 0, 0, 0, 300, 0);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_PATTERN_COUNT, "P zero");
    configure(0, 1, 1, 0, 0, 0, 300, 1 << 24);
    CHECK_EQ(rlb_model_check_config(0), 0, "P at 2^24");
    configure(0, 1, 1, 0, 0, 0, 300, (1 << 24) + 1);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_PATTERN_COUNT, "P above 2^24");
    configure(0, 0, 1, 0, 0, 0, 300, 1);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_SETTLE, "SETTLE zero");
    configure(0, 1, 0xF0, 0, 0, 0, 300, 1);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_DOMAINS, "only unbuilt domains");
    configure(0, 1, 0x18, 0, 0, 0, 300, 1);
    CHECK_EQ(rlb_model_check_config(0), 0, "one built domain among unbuilt ones");

    /* Reseed fields */
    rlb_model_set_config(0, 0, 0, 1, 0, 0, 1, 1, 0, 0, 0, 300, 1, 0, 2, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_RESEED, "RI zero");
    rlb_model_set_config(0, 0, 0, 1, 0, 0, 1, 1, 0, 0, 0, 300, 1, 4, 0, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_RESEED, "SC zero");
    rlb_model_set_config(0, 0, 0, 1, 0, 0, 1, 1, 0, 0, 0, 300, 1, 4, 5, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_RESEED, "SC above SEED_ENTRIES");
    rlb_model_set_config(0, 0, 0, 1, 0, 0, 1, 1, 0, 0, 0, 300, 1, 4, 4, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_check_config(0), 0, "SC at SEED_ENTRIES");
    rlb_model_set_config(0, 0, 0, 0, 0, 0, 1, 1, 0, 0, 0, 300, 1, 0, 0, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_check_config(0), 0, "reseed fields ignored when off");

    /* Zero seeds in use and beyond */
    rlb_model_set_seed(2, 0xFFFFFFFF00000000ULL);
    rlb_model_set_config(0, 0, 0, 1, 0, 0, 1, 1, 0, 0, 0, 300, 1, 4, 2, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_check_config(0), 0, "zero entry beyond SC");
    rlb_model_set_config(0, 0, 0, 1, 0, 0, 1, 1, 0, 0, 0, 300, 1, 4, 3, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_ZERO_SEED, "zero low bits within SC");
    rlb_model_set_config(0, 0, 0, 1, 0, 0, 1, 1, 0, 0, 0, 300, 1, 4, 6, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_RESEED, "invalid SC checks entry 0 only");
    rlb_model_set_config(0, 0, 0, 1, 0, 0, 1, 1, 0, 0, 0, 300, 1, 0, 3, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_RESEED | RLB_CFG_ZERO_SEED,
             "RI zero with a valid SC checks SC entries");
    rlb_model_set_seed(0, 0);
    configure(0, 1, 1, 0, 0, 0, 300, 1);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_ZERO_SEED, "entry 0 zero");
    rlb_model_reset_seeds();
    CHECK_EQ(rlb_model_get_seed(0), 0x0123456789ABCDEFULL, "seed 0 reset value");
    CHECK_EQ(rlb_model_get_seed(3), 0x0120456489A8CDECULL, "seed 3 reset value");
    CHECK_EQ(rlb_seed_reset_value(1, 32), 0x89AACDEE, "seed 1 reset value at 32 bits");

    /* Weights, mode and mask */
    rlb_model_set_config(0, 0, 0, 0, 0, 0, 1, 1, 0, 0, 0, 300, 1, 0, 0, 0xC000, 0, 0, 0);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_WEIGHT, "weight code 3 on group 7");
    rlb_model_set_config(0, 0, 0, 0, 0, 0, 1, 1, 0, 0, 0, 300, 1, 0, 0, 0, 0x3, 0, 0);
    CHECK_EQ(rlb_model_check_config(0), 0, "weight code 3 on unbuilt group 16");
    rlb_model_set_config(1, 0, 0, 0, 0, 0, 1, 1, 0, 0, 0, 300, 1, 0, 0, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_check_config(0), 0, "deterministic mode from APB");
    CHECK_EQ(rlb_model_check_config(1), RLB_CFG_MODE, "deterministic mode from sm_start");
    rlb_model_set_config(0, 0, 0, 0, 1, 0, 1, 1, 0, 0, 0, 300, 1, 0, 0, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_MASK, "mask enable with MI and MC zero");

    /* Every cause at once, through the register words */
    rlb_model_set_seed(0, 0);
    rlb_model_set_registers(0x301, 0xF000, 1, 0, 0, 0, 0xFFFF, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_check_config(1), 0x1FF, "every cause but the warm-up");
    rlb_model_set_warmup(65);
    CHECK_EQ(rlb_model_check_config(1), 0x3FF, "every cause");
}

/* Start check of the deterministic and masking fields */
static void test_config_topup(void)
{
    printf("start check of deterministic mode and masking\n");

    /* PRPG 32 and DECOMP 48 so that seed bits above DECOMP_WIDTH exist */
    CHECK_EQ(rlb_model_build(64, 512, 300, 4, 32, 48, 32, 4, 8, 4, 8), 0, "DECOMP 48 build");

    /* Zero seed in the bits of each mode */
    rlb_model_set_seed(0, 0x0000FFFF00000000ULL);
    configure(0, 1, 1, 0, 0, 0, 300, 1);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_ZERO_SEED, "LBIST seed zero in its 32 bits");
    rlb_model_set_config(1, 0, 0, 0, 0, 0, 1, 1, 0, 0, 0, 300, 1, 0, 0, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_check_config(0), 0, "deterministic seed nonzero in 48 bits");
    rlb_model_set_seed(0, 0x0001000000000000ULL);
    CHECK_EQ(rlb_model_get_seed(0), 0, "seed bit 48 dropped");
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_ZERO_SEED, "deterministic seed zero");
    rlb_model_reset_seeds();
    rlb_model_set_seed(3, 0x0000800000000000ULL);
    rlb_model_set_config(1, 0, 0, 1, 0, 0, 1, 1, 0, 0, 0, 300, 1, 1, 4, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_check_config(0), 0, "deterministic seed with only bit 47");
    rlb_model_set_config(0, 0, 0, 1, 0, 0, 1, 1, 0, 0, 0, 300, 1, 1, 4, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_ZERO_SEED, "same entry zero for LBIST");
    rlb_model_reset_seeds();

    /* Mask interval and count */
    rlb_model_set_config(0, 0, 0, 0, 1, 0, 1, 1, 0, 0, 0, 300, 1, 0, 0, 0, 0, 0, 0);
    rlb_model_set_mask_config(0, 1);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_MASK, "MI zero");
    rlb_model_set_mask_config(1, 0);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_MASK, "MC zero");
    rlb_model_set_mask_config(1, 9);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_MASK, "MC above MASK_ENTRIES");
    rlb_model_set_mask_config(0xFFFFFF, 8);
    CHECK_EQ(rlb_model_check_config(0), 0, "MC at MASK_ENTRIES");
    rlb_model_set_mask_config(0x1000000, 0x88);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_MASK, "fields cut to 24 and 7 bits");
    rlb_model_set_config(0, 0, 0, 0, 0, 0, 1, 1, 0, 0, 0, 300, 1, 0, 0, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_check_config(0), 0, "mask fields ignored when off");

    /* Warm-up: (W - 1) N against SETTLE + C, N 3, C 2 */
    rlb_model_set_config(1, 0, 0, 0, 0, 2, 10, 1, 1, 0, 0, 300, 1, 0, 0, 0, 0, 0, 0);
    rlb_model_set_warmup(5);
    CHECK_EQ(rlb_model_check_config(0), 0, "(W - 1) N 12 at SETTLE + C");
    rlb_model_set_warmup(6);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_WARMUP, "(W - 1) N 15 above 12");
    CHECK_EQ(rlb_model_check_config(1), RLB_CFG_WARMUP | RLB_CFG_MODE, "and from sm_start");
    rlb_model_set_config(0, 0, 0, 0, 0, 2, 10, 1, 1, 0, 0, 300, 1, 0, 0, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_check_config(0), 0, "warm-up ignored in LBIST mode");

    /* Staggered C counts the enabled built domains only: 3 * 2 + 2 * 4 = 14 */
    rlb_model_set_config(1, 0, 0, 0, 0, 0, 1, 0x7, 1, 1, 4, 300, 1, 0, 0, 0, 0, 0, 0);
    rlb_model_set_warmup(16);
    CHECK_EQ(rlb_model_check_config(0), 0, "W 16 with SETTLE 1 and C 14");
    rlb_model_set_warmup(17);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_WARMUP, "W 17 with SETTLE 1 and C 14");

    /* W up to DECOMP_WIDTH */
    rlb_model_set_config(1, 0, 0, 0, 0, 0, 255, 1, 3, 0, 0, 300, 1, 0, 0, 0, 0, 0, 0);
    rlb_model_set_warmup(48);
    CHECK_EQ(rlb_model_check_config(0), 0, "W at DECOMP_WIDTH");
    rlb_model_set_warmup(49);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_WARMUP, "W above DECOMP_WIDTH");
    rlb_model_set_warmup(0x80 | 1);
    CHECK_EQ(rlb_model_warmup(), 1, "WARMUP cut to 7 bits");
    rlb_model_set_config(1, 0, 0, 0, 0, 7, 1, 1, 0, 0, 0, 300, 1, 0, 0, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_check_config(0), 0, "W 1 fits with any N");
    rlb_model_set_warmup(0);
    CHECK_EQ(rlb_model_check_config(0), 0, "W 0");
}

/* Whole session against itself */
static uint64_t run_session(int flip_pulse, int flip_chain)
{
    uint32_t si[RLB_VECTOR_WORDS];
    uint32_t previous[RLB_MAX_CHAINS][RLB_VECTOR_WORDS];
    int phase, pulse, count = 0;

    rlb_model_start();
    while (rlb_model_next_load(si, &phase, &pulse)) {
        /* A CUT of 8-cell chains, unloading what was loaded 8 pulses ago */
        uint32_t *so = previous[count % 8];

        if (phase > 0) {
            if (count == flip_pulse)
                so[flip_chain / 32] ^= 1u << (flip_chain % 32);
            rlb_model_unload(so);
        }
        memcpy(so, si, sizeof si);
        count++;
    }
    return rlb_model_signature();
}

static void test_session(void)
{
    uint64_t golden;

    printf("session signatures\n");
    CHECK_EQ(rlb_model_build(64, 16, 8, 4, 32, 64, 32, 8, 8, 16, 64), 0, "short build");
    rlb_model_set_config(0, 1, 3, 1, 0, 3, 2, 0x81, 2, 1, 3, 8, 20, 3, 4, 0x2914, 0, 0xF0, 0);
    CHECK_EQ(rlb_model_check_config(0), 0, "session accepted");
    golden = run_session(-1, 0);
    printf("  signature 0x%08llx\n", (unsigned long long)golden);
    CHECK(golden != 0, "nonzero signature");
    CHECK_EQ(run_session(-1, 0), golden, "restart gives the same signature");
    CHECK(run_session(40, 13) != golden, "one flipped bit changes the signature");
    CHECK(run_session(20 * 8 + 7, 63) != golden, "a flip in the last pulse changes it");
    rlb_model_set_config(0, 1, 3, 1, 0, 3, 2, 0x81, 2, 1, 3, 8, 20, 3, 4, 0x2914, 0, 0xF0,
                         golden | 0xABCD00000000ULL);
    run_session(-1, 0);
    CHECK_EQ(rlb_model_expect_pass(0), 1, "pass with bits above MISR_WIDTH ignored");
    CHECK_EQ(rlb_model_expect_pass(1), 0, "fail with a missed sm_start");
}

/* Test draws */
static uint64_t draw_state = 0xC0FFEE;

static uint64_t draw(void)
{
    uint64_t z = (draw_state += 0x9E3779B97F4A7C15ULL);

    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
    return z ^ (z >> 31);
}

static int vector_bit(const uint32_t *vector, int i)
{
    return (vector[i / 32] >> (i % 32)) & 1;
}

static void build_large(void)
{
    CHECK_EQ(rlb_model_build(1024, 256, 256, 16, 64, 64, 64, 8, 32, 16, 64), 0, "large build");
}

/* Deterministic configuration: P patterns, L, N, RI and SC (reseed off at RI 0) */
static void configure_det(int poly, int shift_div, int settle, int length, int patterns,
                          int reseed_interval, int seed_count, int warmup)
{
    rlb_model_set_config(1, poly, 0, reseed_interval > 0, 0, shift_div, settle, 1, 0, 0, 0,
                         length, patterns, reseed_interval, seed_count, 0, 0, 0, 0);
    rlb_model_set_warmup((uint32_t)warmup);
}

/* Injectors, rows and ring steps by hand */
static void test_det_hand(void)
{
    uint64_t mask64 = rlb_poly(64, 0);

    printf("deterministic injectors, rows and steps\n");
    CHECK_EQ(rlb_inj_stage(0, 4, 64), 8, "inj(0) small");
    CHECK_EQ(rlb_inj_stage(3, 4, 64), 56, "inj(3) small");
    CHECK_EQ(rlb_inj_stage(0, 16, 64), 2, "inj(0) large");
    CHECK_EQ(rlb_inj_stage(15, 16, 64), 62, "inj(15) large");
    CHECK_EQ(rlb_inj_stage(0, 1, 64), 32, "one channel");
    CHECK_EQ(rlb_inj_stage(1, 3, 64), 32, "inj(1) of 3");
    CHECK_EQ(rlb_inj_stage(2, 3, 64), 53, "inj(2) of 3");
    CHECK_EQ(rlb_inj_stage(1, 32, 16), 0, "channels 0 and 1 share stage 0 at width 16");
    CHECK_EQ(rlb_inj_stage(31, 32, 16), 15, "inj(31) at width 16");

    /*
     * Small build: 7-tap rows over all 64 stages. NP = C(63, 6) = 67945521,
     * idx(r) = floor(r * NP / 128), offset r mod (64 - top):
     * row 1 idx 530824 gaps {0,3,5,14,18,26,30} offset 1,
     * row 2 idx 1061648 gaps {0,5,6,14,26,31,33} offset 2,
     * row 4 idx 2123297 gaps {0,4,13,18,21,32,37} offset 4.
     */
    build_small();
    CHECK_EQ(rlb_model_inj_stage(2), 40, "built inj(2)");
    CHECK_EQ(rlb_model_det_row(0), 0x7f, "det row 0");
    CHECK_EQ(rlb_model_det_row(1), 0x88088052ULL, "det row 1");
    CHECK_EQ(rlb_model_det_row(2), 0xA10010184ULL, "det row 2");
    CHECK_EQ(rlb_model_det_row(4), 0x21002420110ULL, "det row 4");
    for (int r = 0; r < 128; r++)
        CHECK_EQ(rlb_model_det_row(r), rlb_ps_row_for(64, 128, r), "det row over 64 stages");
    CHECK(rlb_model_det_row(2) != rlb_model_ps_row(2), "det and LBIST tables differ");

    /* Steps with and without injection */
    configure_det(0, 0, 1, 512, 1, 0, 0, 0);
    CHECK_EQ(rlb_model_det_step(1ULL << 63, 0), mask64, "ring feedback");
    CHECK_EQ(rlb_model_det_step(0, 0x1), 1ULL << 8, "channel 0 at stage 8");
    CHECK_EQ(rlb_model_det_step(0, 0xF), 0x0100010001000100ULL, "four channels");
    CHECK_EQ(rlb_model_det_step(0x80, 0x1), 0, "injection cancels the shifted bit");
    CHECK_EQ(rlb_model_det_step(0x5, 0x10), 0xA, "channel bits above NUM_CHANNELS ignored");
    configure_det(3, 0, 1, 512, 1, 0, 0, 0);
    CHECK_EQ(rlb_model_det_step(1ULL << 63, 0x2), rlb_poly(64, 3) ^ (1ULL << 24),
             "PRPG_POLY selects the ring polynomial");

    /* Fold build: DECOMP 17, so both tables are the same */
    build_fold();
    for (int r = 0; r < 200; r++)
        CHECK_EQ(rlb_model_det_row(r), rlb_model_ps_row(r), "equal tables at equal widths");
    CHECK_EQ(rlb_model_inj_stage(1), 0, "fold build inj(1)");
    CHECK_EQ(rlb_model_inj_stage(31), 16, "fold build inj(31)");
    configure_det(0, 0, 1, 17, 1, 0, 0, 0);
    CHECK_EQ(rlb_model_det_step(0, 0x3), 0, "channels sharing a stage cancel");
}

/* A load worked by hand: small build, W 1, L 2, seed 1 */
static void test_det_load_hand(void)
{
    const uint32_t channels[3] = {0x1, 0x0, 0x8};
    uint32_t si[2 * RLB_VECTOR_WORDS];
    uint64_t s2 = 0x204;
    uint64_t s3 = 0x408 | (1ULL << 56);

    printf("deterministic load by hand\n");
    build_small();
    configure_det(0, 0, 1, 512, 1, 0, 0, 1);

    /* s1 = 0x2 ^ e8, s2 = 0x204, s3 = 0x408 ^ e56; pulse k uses s(W + 1 + k) */
    CHECK_EQ(rlb_model_det_load(1, 1, 2, channels, 1, si), 0, "no zero state");
    CHECK_EQ(vector_bit(si, 0), 1, "chain 0 pulse 0: taps 0-6 see bit 2");
    CHECK_EQ(vector_bit(si + RLB_VECTOR_WORDS, 0), 1, "chain 0 pulse 1: bit 3");
    CHECK_EQ(vector_bit(si, 1), 1, "chain 1 pulse 0: tap 2");
    CHECK_EQ(vector_bit(si + RLB_VECTOR_WORDS, 1), 0, "chain 1 pulse 1");
    for (int i = 0; i < 64; i++) {
        CHECK_EQ(vector_bit(si, i), __builtin_parityll(rlb_ps_row_for(64, 128, 2 * i) & s2),
                 "pulse 0 from the hand state");
        CHECK_EQ(vector_bit(si + RLB_VECTOR_WORDS, i),
                 __builtin_parityll(rlb_ps_row_for(64, 128, 2 * i) & s3),
                 "pulse 1 from the hand state");
    }

    /* Seed 0x80 with channel 0 in step 1 gives zero: guarded to 1, or kept */
    {
        const uint32_t zeroing[2] = {0x1, 0x0};

        CHECK_EQ(rlb_model_det_load(0x80, 0, 2, zeroing, 1, si), 1, "one zero state");
        CHECK_EQ(vector_bit(si, 0), 1, "guarded state 1 seen by chain 0");
        CHECK_EQ(vector_bit(si + RLB_VECTOR_WORDS, 0), 1, "state 2 seen by chain 0");
        CHECK_EQ(rlb_model_det_load(0x80, 0, 2, zeroing, 0, si), 2, "unguarded stays zero");
        CHECK_EQ(si[0] | si[1] | si[RLB_VECTOR_WORDS] | si[RLB_VECTOR_WORDS + 1], 0,
                 "zero state loads zeros");
    }
}

/* Superposition of the map and its impulse responses */
static void test_det_map(void)
{
    enum { WARMUP = 5, LENGTH = 6, STEPS = WARMUP + LENGTH };
    static uint32_t a[LENGTH * RLB_VECTOR_WORDS], b[LENGTH * RLB_VECTOR_WORDS];
    static uint32_t sum[LENGTH * RLB_VECTOR_WORDS], column[LENGTH * RLB_VECTOR_WORDS];
    uint32_t va[STEPS], vb[STEPS], vs[STEPS];

    printf("linear map superposition\n");
    for (int which = 0; which < 2; which++) {
        int bad = 0;

        if (which == 0)
            build_small();
        else
            build_large();
        configure_det(which + 1, 0, 1, which ? 256 : 512, 1, 0, 0, WARMUP);
        CHECK_EQ(rlb_model_det_variables(WARMUP, LENGTH),
                 64 + (which ? 16 : 4) * STEPS, "variable count");

        for (int trial = 0; trial < 20; trial++) {
            uint64_t sa = draw(), sb = draw();
            uint32_t channel_mask = which ? 0xFFFF : 0xF;

            for (int n = 0; n < STEPS; n++) {
                va[n] = (uint32_t)draw() & channel_mask;
                vb[n] = (uint32_t)draw() & channel_mask;
                vs[n] = va[n] ^ vb[n];
            }
            rlb_model_det_load(sa, WARMUP, LENGTH, va, 0, a);
            rlb_model_det_load(sb, WARMUP, LENGTH, vb, 0, b);
            rlb_model_det_load(sa ^ sb, WARMUP, LENGTH, vs, 0, sum);
            for (int w = 0; w < LENGTH * RLB_VECTOR_WORDS; w++)
                bad += sum[w] != (a[w] ^ b[w]);

            /* The load is the sum of the columns of its variables */
            memset(sum, 0, sizeof sum);
            for (int v = 0; v < rlb_model_det_variables(WARMUP, LENGTH); v++) {
                int set = v < 64 ? (int)((sa >> v) & 1)
                                 : (int)((va[(v - 64) / (which ? 16 : 4)] >>
                                          ((v - 64) % (which ? 16 : 4))) & 1);

                if (!set)
                    continue;
                rlb_model_det_column(v, WARMUP, LENGTH, column);
                for (int w = 0; w < LENGTH * RLB_VECTOR_WORDS; w++)
                    sum[w] ^= column[w];
            }
            for (int w = 0; w < LENGTH * RLB_VECTOR_WORDS; w++)
                bad += sum[w] != a[w];
        }
        CHECK_EQ(bad, 0, which ? "superposition, large build" : "superposition, small build");
    }

    /* A channel bit of step n reaches no pulse before W + 1 + k = n */
    build_small();
    configure_det(0, 0, 1, 512, 1, 0, 0, WARMUP);
    rlb_model_det_column(64 + (WARMUP + 3 - 1) * 4 + 1, WARMUP, LENGTH, column);
    CHECK_EQ(column[0] | column[1] | column[RLB_VECTOR_WORDS] | column[RLB_VECTOR_WORDS + 1], 0,
             "causal column");

    /* It is e24 at pulse 2 and e25 at pulse 3 */
    for (int i = 0; i < 64; i++) {
        CHECK_EQ(vector_bit(column + 2 * RLB_VECTOR_WORDS, i),
                 (rlb_model_det_row(2 * i) >> 24) & 1, "column at pulse 2");
        CHECK_EQ(vector_bit(column + 3 * RLB_VECTOR_WORDS, i),
                 (rlb_model_det_row(2 * i) >> 25) & 1, "column at pulse 3");
    }
}

/* Session loads against separate pattern loads, with reseeding */
static void test_det_session(void)
{
    enum { WARMUP = 4, LENGTH = 8, PATTERNS = 5 };
    static uint32_t expected[LENGTH * RLB_VECTOR_WORDS];
    uint32_t si[RLB_VECTOR_WORDS];
    uint32_t direct[RLB_VECTOR_WORDS];
    uint32_t channels[WARMUP + LENGTH];
    int phase, pulse, count = 0, bad = 0;

    printf("deterministic session loads\n");
    CHECK_EQ(rlb_model_build(64, 16, 8, 4, 32, 64, 32, 8, 8, 16, 64), 0, "short build");
    rlb_model_set_seed(1, 0xDEADBEEF00000001ULL);
    configure_det(2, 1, 8, LENGTH, PATTERNS, 2, 2, WARMUP);
    CHECK_EQ(rlb_model_check_config(0), 0, "deterministic session accepted");
    for (int p = 0; p <= PATTERNS; p++)
        CHECK_EQ(rlb_model_det_seed_entry(p), (p / 2) % 2, "e(p) with RI 2, SC 2");
    for (int p = 0; p <= PATTERNS; p++)
        for (int n = 1; n <= WARMUP + LENGTH; n++)
            rlb_model_set_channels(p, n, (uint32_t)draw());
    CHECK_EQ(rlb_model_get_channels(3, 2) >> 4, 0, "stored words cut to the channels");
    CHECK_EQ(rlb_model_get_channels(3, 0), 0, "step 0 is not stored");
    CHECK_EQ(rlb_model_get_channels(3, WARMUP + LENGTH + 1), 0, "step past W + L");

    rlb_model_start();
    while (rlb_model_next_load(si, &phase, &pulse)) {
        if (pulse == 0) {
            for (int n = 1; n <= WARMUP + LENGTH; n++)
                channels[n - 1] = rlb_model_get_channels(phase, n);
            rlb_model_det_load(rlb_model_get_seed(rlb_model_det_seed_entry(phase)), WARMUP,
                               LENGTH, channels, 1, expected);
        }
        rlb_model_det_pulse(phase, pulse, direct);
        if ((memcmp(si, expected + pulse * RLB_VECTOR_WORDS, sizeof si) != 0 ||
             memcmp(si, direct, sizeof si) != 0) &&
            bad++ < 3)
            printf("  load mismatch at S%d pulse %d\n", phase, pulse);
        count++;
    }
    CHECK_EQ(bad, 0, "session loads follow the pattern loads");
    CHECK_EQ(count, (PATTERNS + 1) * LENGTH, "pulses in S0 to SP");
    CHECK_EQ(rlb_model_zero_guard(), 0, "no zero guard");

    /* Changing W clears the store */
    rlb_model_set_warmup(WARMUP + 1);
    CHECK_EQ(rlb_model_get_channels(0, 1), 0, "store cleared by a new W");

    /* Zero guard in a session: seed 0x80 and channel 0 in step 1 */
    rlb_model_set_seed(0, 0x80);
    configure_det(0, 0, 8, LENGTH, 1, 0, 0, 0);
    rlb_model_clear_channels();
    rlb_model_set_channels(0, 1, 0x1);
    rlb_model_start();
    rlb_model_next_load(si, &phase, &pulse);
    CHECK_EQ(rlb_model_zero_guard(), 1, "zero guard fired in deterministic mode");
    CHECK_EQ(rlb_model_prpg_state(), 1, "ring loaded with 1");
    CHECK_EQ(rlb_model_det_pulse(0, 3, si), 1, "direct pulse counts the zero state");
}

/* Sample schedule and deterministic timeline */
static void test_det_schedule(void)
{
    int pattern, step, bad = 0, slots = 0;
    int64_t end;

    printf("deterministic sample schedule\n");
    build_small();

    /* N 2, SETTLE 6, C 1, W 3, L 4, P 2, sync Y 10 */
    rlb_model_set_config(1, 0, 0, 0, 0, 1, 6, 1, 0, 0, 0, 4, 2, 0, 0, 0, 0, 0, 0);
    rlb_model_set_warmup(3);
    rlb_model_set_sync(10);
    CHECK_EQ(rlb_model_sync(), 10, "sync cycle");
    CHECK_EQ(rlb_model_period(), 19, "period");
    CHECK_EQ(rlb_model_first_pulse(0), 22, "F0 = Y + (W + 1) N + 4");
    CHECK_EQ(rlb_model_last_pulse(0), 28, "T0");
    CHECK_EQ(rlb_model_first_pulse(1), 41, "F1");
    CHECK_EQ(rlb_model_sample_cycle(0, 1), 12, "v[0][1] at Y + N");
    CHECK_EQ(rlb_model_sample_cycle(0, 4), 18, "v[0][W + 1] at F0 - 4");
    CHECK_EQ(rlb_model_sample_cycle(0, 7), 24, "v[0][W + L] at T0 - 4");
    CHECK_EQ(rlb_model_sample_cycle(1, 1), 31, "v[1][1] after T0");
    CHECK_EQ(rlb_model_end_cycle(), 66 + 3 + 2, "E = T2 + D + 2");

    /* Every slot once, at its own cycle, and nothing else */
    end = rlb_model_end_cycle();
    for (int64_t c = -2; c <= end + 5; c++) {
        if (!rlb_model_sample_slot(c, &pattern, &step))
            continue;
        slots++;
        if (rlb_model_sample_cycle(pattern, step) != c || step < 1 || step > 7 || pattern > 2)
            bad++;
    }
    CHECK_EQ(bad, 0, "sample slots map back to their cycles");
    CHECK_EQ(slots, 3 * 7, "W + L slots per pattern");
    CHECK_EQ(rlb_model_sample_slot(13, &pattern, &step), 0, "odd cycle between slots");
    CHECK_EQ(rlb_model_sample_slot(26, &pattern, &step), 0, "no sample after T0 - 4");
    CHECK(rlb_model_sample_slot(31, &pattern, &step) && pattern == 1 && step == 1, "slot 31");

    /* Timeline: scan_en high from B to F0, pulses from F0 */
    {
        int scan_en, clk_en, active, done, kind, phase, index;

        rlb_model_cycle(21, &scan_en, &clk_en, &active, &done, &kind, &phase, &index);
        CHECK(active && scan_en == 0xFF && kind == RLB_PULSE_NONE, "waiting before F0");
        rlb_model_cycle(22, &scan_en, &clk_en, &active, &done, &kind, &phase, &index);
        CHECK(kind == RLB_PULSE_SHIFT && phase == 0 && index == 0, "first pulse at F0");
        rlb_model_cycle(29, &scan_en, &clk_en, &active, &done, &kind, &phase, &index);
        CHECK(scan_en == 0xFE, "scan_en falls for domain 0 after T0");
    }

    /* Tightest warm-up, N 1, SETTLE 6, C 1, W 8: v[1][1] in T0 itself */
    CHECK_EQ(rlb_model_build(64, 16, 4, 4, 32, 64, 32, 8, 8, 16, 64), 0, "short build");
    rlb_model_set_config(1, 0, 0, 0, 0, 0, 6, 1, 0, 0, 0, 4, 2, 0, 0, 0, 0, 0, 0);
    rlb_model_set_warmup(8);
    CHECK_EQ(rlb_model_check_config(0), 0, "(W - 1) N = SETTLE + C accepted");
    CHECK_EQ(rlb_model_sample_cycle(1, 1), rlb_model_last_pulse(0), "v[1][1] in T0");
    CHECK(rlb_model_sample_cycle(0, 12) < rlb_model_sample_cycle(1, 1), "patterns do not overlap");
    CHECK_EQ(rlb_model_first_pulse(0), 1 + 9 + 4, "default Y 1");
    rlb_model_set_warmup(9);
    CHECK_EQ(rlb_model_check_config(0), RLB_CFG_WARMUP, "one step more is refused");

    /* LBIST mode keeps its own F0 and has no slots */
    rlb_model_set_config(0, 0, 0, 0, 0, 1, 6, 1, 0, 0, 0, 4, 2, 0, 0, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_first_pulse(0), 5, "LBIST F0 = N + 3");
    CHECK_EQ(rlb_model_sample_slot(12, &pattern, &step), 0, "no slots in LBIST mode");
}

/* Dense Gaussian elimination over M, as an independent verdict */
static int dense_solvable(uint64_t seed, int warmup, int length, const struct rlb_care_bit *care,
                          int count)
{
    int chains = rlb_model_num_chains();
    int channels = rlb_model_num_channels();
    int unknowns = channels * (warmup + length);
    int words = (unknowns + 1 + 63) / 64;
    uint64_t *matrix = calloc((size_t)count * (size_t)words, sizeof *matrix);
    uint32_t *column = malloc((size_t)length * RLB_VECTOR_WORDS * sizeof *column);
    uint32_t *seed_load = malloc((size_t)length * RLB_VECTOR_WORDS * sizeof *seed_load);
    uint32_t *zero = calloc((size_t)(warmup + length), sizeof *zero);
    int rank = 0, solvable = 1;

    /* Right-hand side: care value XOR the seed part of the load */
    rlb_model_det_load(seed, warmup, length, zero, 0, seed_load);
    for (int i = 0; i < count; i++) {
        int bit = care[i].value ^ vector_bit(seed_load + care[i].pulse * RLB_VECTOR_WORDS,
                                             care[i].chain);

        matrix[(long)i * words + unknowns / 64] |= (uint64_t)bit << (unknowns % 64);
    }
    for (int v = 0; v < unknowns; v++) {
        rlb_model_det_column(rlb_model_decomp_width() + v, warmup, length, column);
        for (int i = 0; i < count; i++)
            if (vector_bit(column + care[i].pulse * RLB_VECTOR_WORDS, care[i].chain))
                matrix[(long)i * words + v / 64] |= 1ULL << (v % 64);
    }
    (void)chains;

    for (int v = 0; v < unknowns && rank < count; v++) {
        int pivot = -1;

        for (int i = rank; i < count && pivot < 0; i++)
            if ((matrix[(long)i * words + v / 64] >> (v % 64)) & 1)
                pivot = i;
        if (pivot < 0)
            continue;
        for (int w = 0; w < words; w++) {
            uint64_t t = matrix[(long)pivot * words + w];

            matrix[(long)pivot * words + w] = matrix[(long)rank * words + w];
            matrix[(long)rank * words + w] = t;
        }
        for (int i = 0; i < count; i++)
            if (i != rank && ((matrix[(long)i * words + v / 64] >> (v % 64)) & 1))
                for (int w = 0; w < words; w++)
                    matrix[(long)i * words + w] ^= matrix[(long)rank * words + w];
        rank++;
    }
    for (int i = rank; i < count; i++)
        if ((matrix[(long)i * words + unknowns / 64] >> (unknowns % 64)) & 1)
            solvable = 0;
    free(matrix);
    free(column);
    free(seed_load);
    free(zero);
    return solvable;
}

static void random_cube(int chains, int length, int count, struct rlb_care_bit *care)
{
    static uint8_t taken[RLB_MAX_CHAINS * 64];

    memset(taken, 0, (size_t)chains * (size_t)length);
    for (int i = 0; i < count; i++) {
        int position;

        do
            position = (int)(draw() % (uint64_t)(chains * length));
        while (taken[position]);
        taken[position] = 1;
        care[i].chain = position % chains;
        care[i].pulse = position / chains;
        care[i].value = (int)(draw() & 1);
    }
}

/* Count care bits that a guarded load misses */
static int missed_care_bits(uint64_t seed, int warmup, int length, const uint32_t *channels,
                            const struct rlb_care_bit *care, int count, int *zeros)
{
    static uint32_t si[64 * RLB_VECTOR_WORDS];
    int missed = 0;

    *zeros = rlb_model_det_load(seed, warmup, length, channels, 1, si);
    for (int i = 0; i < count; i++)
        missed += vector_bit(si + care[i].pulse * RLB_VECTOR_WORDS, care[i].chain) !=
                  care[i].value;
    return missed;
}

/* Encoder: hand cases, round trips and verdicts against the dense solver */
static void test_encoder(void)
{
    struct rlb_care_bit care[1200];
    uint32_t channels[128];
    int zeros;

    printf("encoder hand cases\n");
    build_small();
    configure_det(0, 0, 1, 512, 1, 0, 0, 0);

    /* W 0, L 1, seed 1: s1 = 0x2 ^ injected stages */
    care[0] = (struct rlb_care_bit){0, 0, 1};
    CHECK_EQ(rlb_model_encode(1, 0, 1, care, 1, 1, 4, channels), RLB_ENCODE_OK,
             "chain 0 reads bit 1 of the seed step");
    care[0].value = 0;
    CHECK_EQ(rlb_model_encode(1, 0, 1, care, 1, 1, 4, channels), RLB_ENCODE_CONFLICT,
             "chain 0 sees no injector");
    /* Row 16 = 0x4010300081010000 taps stage 24 and no other injector or bit 1 */
    care[0] = (struct rlb_care_bit){8, 0, 1};
    CHECK_EQ(rlb_model_encode(1, 0, 1, care, 1, 5, 4, channels), RLB_ENCODE_OK,
             "chain 8 taps stage 24");
    CHECK_EQ((channels[0] >> 1) & 1, 1, "channel 1 carries the care bit");
    care[0].value = 0;
    CHECK_EQ(rlb_model_encode(1, 0, 1, care, 1, 5, 4, channels), RLB_ENCODE_OK,
             "chain 8 value 0");
    CHECK_EQ((channels[0] >> 1) & 1, 0, "channel 1 low");

    /* Row 4 = 0x21002420110 taps stage 8 only, so chain 2 follows channel 0 */
    care[0] = (struct rlb_care_bit){2, 0, 1};
    CHECK_EQ(rlb_model_encode(1, 0, 1, care, 1, 5, 4, channels), RLB_ENCODE_OK,
             "chain 2 taps stage 8");
    CHECK_EQ(channels[0] & 1, 1, "channel 0 carries the care bit");
    care[0].value = 0;
    CHECK_EQ(rlb_model_encode(1, 0, 1, care, 1, 5, 4, channels), RLB_ENCODE_OK,
             "chain 2 value 0");
    CHECK_EQ(channels[0] & 1, 0, "channel 0 low");

    /* Opposite values on one position, and arguments out of range */
    care[0] = (struct rlb_care_bit){7, 3, 1};
    care[1] = (struct rlb_care_bit){7, 3, 0};
    CHECK_EQ(rlb_model_encode(0x1234, 8, 4, care, 2, 1, 4, channels), RLB_ENCODE_CONFLICT,
             "opposite care bits");
    care[1] = (struct rlb_care_bit){64, 0, 0};
    CHECK_EQ(rlb_model_encode(0x1234, 8, 4, care, 2, 1, 4, channels), RLB_ENCODE_RANGE,
             "chain past NUM_CHAINS");
    care[1] = (struct rlb_care_bit){3, 4, 0};
    CHECK_EQ(rlb_model_encode(0x1234, 8, 4, care, 2, 1, 4, channels), RLB_ENCODE_RANGE,
             "pulse past L");
    care[1] = (struct rlb_care_bit){3, 1, 2};
    CHECK_EQ(rlb_model_encode(0x1234, 8, 4, care, 2, 1, 4, channels), RLB_ENCODE_RANGE,
             "value 2");
    CHECK_EQ(rlb_model_encode(0, 8, 4, care, 1, 1, 4, channels), RLB_ENCODE_RANGE, "zero seed");
    CHECK_EQ(rlb_model_encode(0x1234, 8, 4, care, 0, 1, 4, channels), RLB_ENCODE_OK,
             "empty cube");

    /* Every chain 0 at W 0, L 1 from seed 0x80 forces s1 = 0 */
    for (int i = 0; i < 64; i++)
        care[i] = (struct rlb_care_bit){i, 0, 0};
    CHECK_EQ(rlb_model_encode(0x80, 0, 1, care, 64, 1, 8, channels), RLB_ENCODE_ZERO,
             "only solution passes through zero");

    /* Same draw seed, same solution; another draw seed, another solution */
    {
        uint32_t first[16], again[16], other[16];

        random_cube(64, 8, 20, care);
        CHECK_EQ(rlb_model_encode(0x55, 8, 8, care, 20, 77, 4, first), RLB_ENCODE_OK, "cube");
        rlb_model_encode(0x55, 8, 8, care, 20, 77, 4, again);
        rlb_model_encode(0x55, 8, 8, care, 20, 78, 4, other);
        CHECK(memcmp(first, again, sizeof first) == 0, "repeatable draw");
        CHECK(memcmp(first, other, sizeof first) != 0, "free variables drawn");
    }

    printf("encoder round trips and dense verdicts\n");
    for (int which = 0; which < 2; which++) {
        int chains = which ? 1024 : 64;
        int num_channels = which ? 16 : 4;
        int warmup = which ? 3 : 13;
        const int lengths[] = {1, 2, 8, 16};
        int trips = 0, missed = 0, zero_loads = 0, disagree = 0, solved = 0, total = 0;

        if (which)
            build_large();
        else
            build_small();
        for (int li = 0; li < 4; li++) {
            int length = lengths[li];
            int count = (int)(0.9 * num_channels * (warmup + length));

            for (int cube = 0; cube < (which ? 12 : 40); cube++) {
                uint64_t seed = draw() | 1;
                int result;
                int dense;

                configure_det(cube % 4, 0, 1, which ? 256 : 512, 1, 0, 0, warmup);
                random_cube(chains, length, count, care);
                result = rlb_model_encode(seed, warmup, length, care, count, draw(), 16,
                                          channels);
                dense = dense_solvable(seed, warmup, length, care, count);
                total++;

                /* A zero-trajectory refusal is allowed only for a solvable cube */
                if (result == RLB_ENCODE_ZERO ? !dense : (result == RLB_ENCODE_OK) != dense)
                    disagree++;
                if (result != RLB_ENCODE_OK)
                    continue;
                solved++;
                trips++;
                missed += missed_care_bits(seed, warmup, length, channels, care, count, &zeros);
                zero_loads += zeros != 0;
            }
        }
        printf("  %s build: %d of %d cubes encoded at 90%% care bits\n",
               which ? "large" : "small", solved, total);
        CHECK(trips > 0, "round trips ran");
        CHECK_EQ(missed, 0, "every care bit reproduced");
        CHECK_EQ(zero_loads, 0, "no zero state in a solution");
        CHECK_EQ(disagree, 0, "encoder verdict equals the dense solver");
    }

    /* Fold build: 32 channels on 17 stages, so pairs of channels share one */
    {
        int missed = 0, zero_loads = 0, disagree = 0, solved = 0;

        build_fold();
        for (int cube = 0; cube < 30; cube++) {
            int count = 10 + cube;
            uint64_t seed = (draw() & 0x1FFFF) | 1;
            int result, dense;

            configure_det(cube % 4, 0, 1, 17, 1, 0, 0, 1);
            random_cube(100, 4, count, care);
            result = rlb_model_encode(seed, 1, 4, care, count, draw(), 16, channels);
            dense = dense_solvable(seed, 1, 4, care, count);
            if (result == RLB_ENCODE_ZERO ? !dense : (result == RLB_ENCODE_OK) != dense)
                disagree++;
            if (result != RLB_ENCODE_OK)
                continue;
            solved++;
            missed += missed_care_bits(seed, 1, 4, channels, care, count, &zeros);
            zero_loads += zeros != 0;
        }
        printf("  fold build: %d of 30 cubes encoded\n", solved);
        CHECK(solved > 0, "fold round trips ran");
        CHECK_EQ(missed, 0, "fold build care bits reproduced");
        CHECK_EQ(zero_loads, 0, "fold build without zero states");
        CHECK_EQ(disagree, 0, "fold build verdicts equal the dense solver");
    }
}

/* Cube interface and a whole encoded session */
static void test_encoded_session(void)
{
    enum { WARMUP = 6, LENGTH = 12, PATTERNS = 4 };
    static struct rlb_care_bit cubes[PATTERNS + 1][40];
    uint32_t si[RLB_VECTOR_WORDS];
    int phase, pulse, missed = 0, encoded = 0;

    printf("encoded deterministic session\n");
    CHECK_EQ(rlb_model_build(64, 16, 12, 4, 32, 64, 32, 8, 8, 16, 64), 0, "short build");
    rlb_model_set_seed(1, 0x0F0F0F0F0F0F0F0FULL);
    rlb_model_set_seed(2, 0x8000000000000000ULL);
    configure_det(1, 0, 8, LENGTH, PATTERNS, 1, 3, WARMUP);
    CHECK_EQ(rlb_model_check_config(0), 0, "session accepted");

    /* Encode one cube per pattern, drawing again after a refusal */
    for (int p = 0; p <= PATTERNS; p++) {
        int result = RLB_ENCODE_CONFLICT;

        for (int attempt = 0; attempt < 20 && result != RLB_ENCODE_OK; attempt++) {
            random_cube(64, LENGTH, 40, cubes[p]);
            rlb_model_cube_clear();
            for (int i = 0; i < 40; i++)
                CHECK_EQ(rlb_model_cube_add(cubes[p][i].chain, cubes[p][i].pulse,
                                            cubes[p][i].value),
                         i, "cube index");
            result = rlb_model_encode_pattern(p, 1000 + (uint64_t)p, 16);
            if (result != RLB_ENCODE_OK)
                printf("  pattern %d: cube refused with %d, drawing another\n", p, result);
        }
        encoded += result == RLB_ENCODE_OK;
        CHECK_EQ(rlb_model_cube_channels(WARMUP + 2), rlb_model_get_channels(p, WARMUP + 2),
                 "solution stored");
    }

    /* Run the session and compare every care bit */
    rlb_model_start();
    while (rlb_model_next_load(si, &phase, &pulse))
        for (int i = 0; i < 40; i++)
            if (cubes[phase][i].pulse == pulse)
                missed += vector_bit(si, cubes[phase][i].chain) != cubes[phase][i].value;
    CHECK_EQ(encoded, PATTERNS + 1, "every pattern encoded");
    CHECK_EQ(missed, 0, "session reproduces every care bit");
    CHECK_EQ(rlb_model_zero_guard(), 0, "no zero guard");
    CHECK_EQ(rlb_model_cube_channels(0), 0, "step 0 has no word");
}

/* Warm-up rule */
static void test_warmup_rule(void)
{
    printf("warm-up rule\n");
    CHECK_EQ(rlb_warmup_rule(64, 4, 512), 13, "small build");
    CHECK_EQ(rlb_warmup_rule(64, 16, 256), 3, "large build");
    CHECK_EQ(rlb_warmup_rule(64, 1, 1), 55, "one channel");
    CHECK_EQ(rlb_warmup_rule(64, 32, 8), 1, "32 channels");
    CHECK_EQ(rlb_warmup_rule(16, 32, 8), 0, "more channels than stages");
    CHECK_EQ(rlb_warmup_rule(48, 3, 8), 13, "48 stages, 3 channels");
}

/* Masks: m(p), word layout and gating */
static void test_masking(void)
{
    static const int mi2_mc3[] = {0, 0, 1, 1, 2, 2, 0};
    uint32_t so[RLB_VECTOR_WORDS];
    uint32_t all[RLB_VECTOR_WORDS];

    printf("masking\n");
    build_fold();

    /* Entries and words */
    rlb_model_set_mask_word(1, 3, 0xFFFFFFFF);
    CHECK_EQ(rlb_model_get_mask_word(1, 3), 0xF, "chains 96 to 99 only");
    rlb_model_set_mask_word(1, 4, 0xFFFFFFFF);
    CHECK_EQ(rlb_model_get_mask_word(1, 4), 0, "word past the chains");
    rlb_model_set_mask_word(64, 0, 1);
    CHECK_EQ(rlb_model_get_mask_word(64, 0), 0, "entry past MASK_ENTRIES");
    CHECK_EQ(rlb_model_get_mask_word(2, 0), 0, "cleared at build");

    /* m(p) = (p / MI) mod MC, and a reseed on the same boundary */
    rlb_model_set_config(0, 0, 0, 1, 1, 0, 1, 1, 0, 0, 0, 17, 6, 2, 3, 0, 0, 0, 0);
    rlb_model_set_mask_config(2, 3);
    CHECK_EQ(rlb_model_check_config(0), 0, "masking accepted");
    for (int p = 0; p <= 6; p++)
        CHECK_EQ(rlb_model_mask_entry(p), mi2_mc3[p], "m(p) with MI 2, MC 3");
    CHECK_EQ(rlb_model_reseed_entry(2), 1, "reseed at pattern 2");
    CHECK_EQ(rlb_model_mask_entry(2), 1, "mask change at pattern 2");
    rlb_model_set_config(0, 0, 0, 1, 0, 0, 1, 1, 0, 0, 0, 17, 6, 2, 3, 0, 0, 0, 0);
    CHECK_EQ(rlb_model_mask_entry(2), -1, "MASK_EN clear");

    /* Gating: entry 0 masks every chain, entry 1 none, entry 2 chain 5 */
    memset(all, 0xFF, sizeof all);
    rlb_model_set_mask(0, all);
    memset(so, 0, sizeof so);
    rlb_model_set_mask(1, so);
    so[0] = 1u << 5;
    rlb_model_set_mask(2, so);
    rlb_model_set_config(0, 0, 0, 0, 1, 0, 1, 1, 0, 0, 0, 17, 3, 0, 0, 0, 0, 0, 0);
    rlb_model_set_mask_config(1, 3);
    so[0] = (1u << 5) | (1u << 6);
    so[3] = 1u << 3;
    CHECK_EQ(rlb_model_compact_pattern(all, 0), 0, "every chain masked");
    CHECK_EQ(rlb_model_compact_pattern(so, 1), rlb_model_compact(so), "no chain masked");
    CHECK_EQ(rlb_model_compact_pattern(so, 2), (1u << 6) | (1u << 3), "chain 5 masked");
    CHECK_EQ(rlb_model_compact(so), (1u << 5) | (1u << 6) | (1u << 3), "compact ignores masks");

    /* Unloads of S1 to S3 take the masks of patterns 0 to 2 */
    rlb_model_start();
    for (int pulse = 0; pulse < 17; pulse++)
        CHECK_EQ(rlb_model_unload(all), 0, "S1 fully masked");
    CHECK_EQ(rlb_model_signature(), 0, "MISR takes nothing from masked chains");
    CHECK_EQ(rlb_model_unload(so), rlb_model_compact(so), "S2 unmasked");
    for (int pulse = 1; pulse < 17; pulse++)
        rlb_model_unload(all);
    CHECK_EQ(rlb_model_unload(so), (1u << 6) | (1u << 3), "S3 with chain 5 masked");
}

/* A masked chain carrying X never changes the signature */
static uint64_t masked_session(uint64_t x_seed, int flip_chain)
{
    uint32_t si[RLB_VECTOR_WORDS];
    uint32_t so[RLB_VECTOR_WORDS];
    int phase, pulse, count = 0;
    uint64_t x = x_seed;

    rlb_model_start();
    while (rlb_model_next_load(si, &phase, &pulse)) {
        if (phase > 0) {
            int entry = rlb_model_mask_entry(phase - 1);

            /* Random X on every chain that the pattern masks */
            memcpy(so, si, sizeof so);
            for (int w = 0; w < RLB_VECTOR_WORDS; w++) {
                x = x * 6364136223846793005ULL + 1442695040888963407ULL;
                so[w] = (so[w] & ~rlb_model_get_mask_word(entry, w)) |
                        ((uint32_t)(x >> 32) & rlb_model_get_mask_word(entry, w));
            }
            if (count == 30 && flip_chain >= 0)
                so[flip_chain / 32] ^= 1u << (flip_chain % 32);
            rlb_model_unload(so);
        }
        count++;
    }
    return rlb_model_signature();
}

static void test_masked_session(void)
{
    uint64_t reference;

    printf("masked X against the signature\n");
    CHECK_EQ(rlb_model_build(64, 16, 8, 4, 32, 64, 32, 8, 8, 16, 64), 0, "short build");
    for (int m = 0; m < 3; m++)
        for (int w = 0; w < 2; w++)
            rlb_model_set_mask_word(m, w, (uint32_t)draw());
    rlb_model_set_mask_word(1, 0, 0xFFFFFFFF);
    rlb_model_set_mask_word(1, 1, 0xFFFFFFFF);
    rlb_model_set_config(0, 0, 1, 1, 1, 0, 2, 1, 0, 0, 0, 8, 6, 2, 2, 0, 0, 0, 0);
    rlb_model_set_mask_config(2, 3);
    CHECK_EQ(rlb_model_check_config(0), 0, "masked session accepted");
    reference = masked_session(1, -1);
    CHECK_EQ(masked_session(2, -1), reference, "X values on masked chains");
    CHECK_EQ(masked_session(3, -1), reference, "other X values on masked chains");

    /* Pulse 30 is in S3, the unload of pattern 2 with entry 1 that masks all */
    CHECK_EQ(masked_session(1, 9), reference, "flip on a masked chain");

    /* An unmasked chain in the same pulse changes it */
    rlb_model_set_mask_word(1, 0, 0xFFFFFDFF);
    reference = masked_session(1, -1);
    CHECK(masked_session(1, 9) != reference, "flip on an unmasked chain");
}


/* Signature history snapshots against per-pattern signatures */
static int history_session(int exponent, int enabled, int patterns, uint64_t *after_pattern)
{
    uint32_t si[RLB_VECTOR_WORDS];
    uint32_t so[RLB_VECTOR_WORDS];
    int phase, pulse;
    long unloads = 0;

    rlb_model_set_config(0, 2, 1, 0, 0, 0, 1, 0x3, 0, 0, 0, 8, patterns, 0, 0, 0, 0, 0, 0);
    rlb_model_set_history((uint32_t)exponent | ((uint32_t)enabled << 8));
    rlb_model_start();
    while (rlb_model_next_load(si, &phase, &pulse)) {
        if (phase > 0) {
            for (int w = 0; w < RLB_VECTOR_WORDS; w++)
                so[w] = si[w] ^ (uint32_t)(0x9E3779B9u * (unsigned)(unloads + w));
            rlb_model_unload(so);
            unloads++;
            if (unloads % 8 == 0)
                after_pattern[unloads / 8 - 1] = rlb_model_signature();
        }
    }
    return rlb_model_hist_count();
}

static void test_history(void)
{
    static uint64_t after_pattern[200];
    uint64_t kept[RLB_HIST_ENTRIES];
    int exponents[] = {0, 1, 3};

    printf("signature history\n");
    CHECK_EQ(rlb_model_build(64, 16, 8, 4, 32, 64, 32, 8, 8, 16, 64), 0, "short build");
    for (int n = 0; n < 3; n++) {
        int k = exponents[n];
        int patterns = (64 << k) + 5 + n;
        int count = history_session(k, 1, patterns, after_pattern);
        int expected = 0;

        for (long p = 0; p < patterns; p++) {
            if ((p + 1) % (1L << k) != 0)
                continue;
            if (expected < RLB_HIST_ENTRIES) {
                CHECK_EQ(rlb_model_hist_entry(expected), after_pattern[p], "snapshot value");
                CHECK_EQ(rlb_model_hist_pattern(expected), p, "snapshot pattern");
                expected++;
            }
        }
        CHECK_EQ(count, RLB_HIST_ENTRIES, "64 snapshots kept");
        CHECK_EQ(rlb_model_hist_full(), 1, "full after entry 63");
        CHECK_EQ(rlb_model_hist_expected(patterns), RLB_HIST_ENTRIES, "expected count");
    }

    /* Fewer due patterns than entries, then a start that keeps the entries */
    CHECK_EQ(history_session(3, 1, 21, after_pattern), 2, "K 3 over 21 patterns");
    CHECK_EQ(rlb_model_hist_full(), 0, "not full");
    CHECK_EQ(rlb_model_hist_entry(1), after_pattern[15], "entry 1 is pattern 15");
    CHECK_EQ(rlb_model_hist_expected(21), 2, "expected count over 21 patterns");
    for (int h = 0; h < RLB_HIST_ENTRIES; h++)
        kept[h] = rlb_model_hist_entry(h);
    CHECK_EQ(history_session(0, 0, 5, after_pattern), 0, "no snapshot with HIST_EN clear");
    CHECK_EQ(rlb_model_hist_expected(5), 0, "expected count with HIST_EN clear");
    for (int h = 0; h < RLB_HIST_ENTRIES; h++)
        CHECK_EQ(rlb_model_hist_entry(h), kept[h], "entries kept over a session");
    CHECK_EQ(history_session(31, 1, 3, after_pattern), 0, "K 31 never due");
    CHECK_EQ(rlb_model_hist_due(0x7FFFFFFFL), 1, "K 31 due at pattern 2^31 - 1");
    rlb_model_set_history(0x100);
    CHECK_EQ(rlb_model_hist_due(0), 1, "K 0 due at every pattern");
    rlb_model_hist_clear();
    CHECK_EQ(rlb_model_hist_count(), 0, "clear");
}

/* Session control, stepped cycle by cycle over a list of requests */
struct ctrl_request {
    int64_t cycle;
    unsigned kind;
};

static const struct ctrl_request *ctrl_requests;
static int ctrl_request_count;
static int64_t ctrl_next;

static void ctrl_begin(const struct ctrl_request *requests, int count)
{
    rlb_model_ctrl_reset();
    ctrl_requests = requests;
    ctrl_request_count = count;
    ctrl_next = 0;
}

/* Step up to and including a cycle, and return the outcome of its arbitration */
static unsigned ctrl_to(int64_t cycle)
{
    unsigned outcome = 0;

    while (ctrl_next <= cycle) {
        unsigned requests = 0;

        for (int n = 0; n < ctrl_request_count; n++)
            if (ctrl_requests[n].cycle == ctrl_next - 1)
                requests |= ctrl_requests[n].kind;
        outcome = rlb_model_ctrl_cycle(ctrl_next, requests);
        ctrl_next++;
    }
    return outcome;
}

static void ctrl_expect(int64_t cycle, uint32_t status, uint32_t events, const char *what)
{
    uint32_t seen_status;
    uint32_t seen_events;

    ctrl_to(cycle);
    seen_status = rlb_model_ctrl_status();
    seen_events = rlb_model_ctrl_events();
    if (seen_status != status || seen_events != events)
        printf("  %s in cycle %lld: STATUS 0x%03x events 0x%02x, expected 0x%03x 0x%02x\n", what,
               (long long)cycle, seen_status, seen_events, status, events);
    CHECK(seen_status == status && seen_events == events, what);
}

#define ST_BUSY RLB_STATUS_BUSY
#define ST_DONE RLB_STATUS_DONE
#define ST_PASS RLB_STATUS_PASS
#define ST_FAIL RLB_STATUS_FAIL
#define ST_ABORTED RLB_STATUS_ABORTED
#define ST_CFG_ERR RLB_STATUS_CFG_ERR
#define ST_SM RLB_STATUS_SM_SESSION
#define ST_MATCH RLB_STATUS_SIG_MATCH
#define ST_MISSED RLB_STATUS_SM_MISSED
#define EV_DONE RLB_IRQ_DONE
#define EV_FAIL RLB_IRQ_FAIL
#define EV_ABORT RLB_IRQ_ABORT
#define EV_CFG RLB_IRQ_CFG_ERR
#define EV_IGNORED RLB_IRQ_START_IGNORED

/*
 * Small build, P = 1, L = 512, N = 1, SETTLE 2, one simultaneous pulse: F0 =
 * B + 4, a period of 512 + 2 + 1 + 4 = 519, T1 = B + 4 + 519 + 511 = B + 1034
 * and E = T1 + D + 2 = B + 1039 with D = 3. A start requested in 100 is
 * arbitrated in 101, busy from 102 with B = 104 and E = 1143.
 */
#define CASE_LENGTH 1039

/* Accept the start of R = request, ending in E = R + 4 + CASE_LENGTH */
static void ctrl_accept(int64_t request, int match)
{
    ctrl_to(request + 2);
    rlb_model_ctrl_check(0, request + 4 + CASE_LENGTH);
    rlb_model_ctrl_set_match(match);
}

static void test_control_missed_abort(void)
{
    /* sm_start missed in R + 46, APB abort in R + 72, APB start in R + 80 */
    static const struct ctrl_request requests[] = {
        {100, RLB_REQ_APB_START}, {146, RLB_REQ_SM_START}, {172, RLB_REQ_ABORT},
        {180, RLB_REQ_APB_START}};

    build_small();
    configure(0, 2, 0xFF, 0, 0, 0, 512, 1);
    CHECK_EQ(rlb_model_end_cycle(), CASE_LENGTH, "E - B of P = 1, L = 512");

    ctrl_begin(requests, 4);
    CHECK_EQ(ctrl_to(101), RLB_ARB_START, "APB start wins in 101");
    ctrl_expect(101, 0, 0, "missed abort");
    ctrl_accept(100, 1);
    ctrl_expect(102, ST_BUSY, 0, "missed abort");
    CHECK_EQ(ctrl_to(147), RLB_ARB_IGNORED | RLB_ARB_SM_MISSED, "sm_start ignored in 147");
    ctrl_expect(148, ST_BUSY | ST_MISSED, EV_IGNORED, "missed abort");
    CHECK_EQ(ctrl_to(173), RLB_ARB_ABORT, "abort acts in 173");
    ctrl_expect(173, ST_BUSY | ST_MISSED, 0, "missed abort");

    /* The missed sm_start is the claim, so done and fail rise in Q + 2 = 174 */
    ctrl_expect(174, ST_DONE | ST_FAIL | ST_ABORTED | ST_MISSED, EV_DONE | EV_FAIL | EV_ABORT,
                "missed abort");
    CHECK_EQ(rlb_model_ctrl_claim(), 1, "missed sm_start claims the session");
    ctrl_expect(180, ST_DONE | ST_FAIL | ST_ABORTED | ST_MISSED, 0, "missed abort");

    /* The second session is a later rise of done */
    CHECK_EQ(ctrl_to(181), RLB_ARB_START, "second APB start wins in 181");
    ctrl_accept(180, 1);
    ctrl_expect(182, ST_BUSY, 0, "second session");
    ctrl_expect(1222, ST_BUSY, 0, "second session");
    ctrl_expect(1223, ST_DONE | ST_PASS | ST_MATCH, EV_DONE, "second session");
}

static void test_control_ties(void)
{
    /* APB abort decided in the cycle in which sm_start rises, while busy */
    static const struct ctrl_request tie[] = {
        {100, RLB_REQ_APB_START}, {146, RLB_REQ_SM_START}, {146, RLB_REQ_ABORT}};

    /* CTRL.ABORT into a session that sm_start started, and the same after an APB start */
    static const struct ctrl_request sm_session[] = {{100, RLB_REQ_SM_START}, {172, RLB_REQ_ABORT}};
    static const struct ctrl_request apb_session[] = {{100, RLB_REQ_APB_START}, {172, RLB_REQ_ABORT}};

    /* Starts that meet while idle */
    static const struct ctrl_request idle[] = {
        {100, RLB_REQ_SM_START}, {100, RLB_REQ_ABORT}, {1200, RLB_REQ_SM_START},
        {1200, RLB_REQ_APB_START}};

    ctrl_begin(tie, 3);
    ctrl_accept(100, 1);
    CHECK_EQ(ctrl_to(147), RLB_ARB_ABORT | RLB_ARB_IGNORED | RLB_ARB_SM_MISSED,
             "abort and sm_start arbitrated together");
    ctrl_expect(147, ST_BUSY, 0, "tie");
    ctrl_expect(148, ST_DONE | ST_FAIL | ST_ABORTED | ST_MISSED,
                EV_DONE | EV_FAIL | EV_ABORT | EV_IGNORED, "tie");

    ctrl_begin(sm_session, 2);
    CHECK_EQ(ctrl_to(101), RLB_ARB_START | RLB_ARB_FROM_SM, "sm_start wins in 101");
    ctrl_accept(100, 1);
    ctrl_expect(102, ST_BUSY | ST_SM, 0, "sm session abort");
    ctrl_expect(173, ST_BUSY | ST_SM, 0, "sm session abort");
    ctrl_expect(174, ST_DONE | ST_FAIL | ST_ABORTED | ST_SM, EV_DONE | EV_FAIL | EV_ABORT,
                "sm session abort");

    ctrl_begin(apb_session, 2);
    ctrl_accept(100, 1);
    ctrl_expect(174, ST_ABORTED, EV_ABORT, "APB session abort");
    CHECK_EQ(rlb_model_ctrl_claim(), 0, "APB session has no claim");

    ctrl_begin(idle, 4);
    CHECK_EQ(ctrl_to(101), RLB_ARB_IDLE_ABORT | RLB_ARB_START | RLB_ARB_FROM_SM,
             "idle abort beside sm_start");
    ctrl_accept(100, 1);
    ctrl_expect(102, ST_BUSY | ST_SM, 0, "idle abort");
    ctrl_expect(1143, ST_DONE | ST_PASS | ST_MATCH | ST_SM, EV_DONE, "idle abort");
    CHECK_EQ(ctrl_to(1201), RLB_ARB_START | RLB_ARB_FROM_SM | RLB_ARB_IGNORED,
             "sm_start beats the APB start while idle");
    ctrl_expect(1202, ST_BUSY | ST_SM, EV_IGNORED, "tie while idle");
}

static void test_control_end(void)
{
    /* Aborts arbitrated in E - 1 and E = 1143 */
    static const struct ctrl_request apb_last[] = {{100, RLB_REQ_APB_START}, {1141, RLB_REQ_ABORT}};
    static const struct ctrl_request sm_last[] = {{100, RLB_REQ_SM_START}, {1141, RLB_REQ_ABORT}};
    static const struct ctrl_request sm_after[] = {{100, RLB_REQ_SM_START}, {1142, RLB_REQ_ABORT}};

    /* sm_start arbitrated in E - 1, in E, and in Q + 2 of an abort */
    static const struct ctrl_request missed_last[] = {
        {100, RLB_REQ_APB_START}, {1141, RLB_REQ_SM_START}};
    static const struct ctrl_request served_at_end[] = {
        {100, RLB_REQ_APB_START}, {1142, RLB_REQ_SM_START}};
    static const struct ctrl_request after_abort[] = {
        {100, RLB_REQ_APB_START}, {172, RLB_REQ_ABORT}, {173, RLB_REQ_SM_START}};

    ctrl_begin(apb_last, 2);
    ctrl_accept(100, 1);
    CHECK_EQ(ctrl_to(1142), RLB_ARB_ABORT, "abort acts in E - 1");
    ctrl_expect(1143, ST_ABORTED, EV_ABORT, "APB session, abort in E - 1");

    ctrl_begin(sm_last, 2);
    ctrl_accept(100, 1);
    ctrl_expect(1143, ST_DONE | ST_FAIL | ST_ABORTED | ST_SM, EV_DONE | EV_FAIL | EV_ABORT,
                "sm session, abort in E - 1");

    ctrl_begin(sm_after, 2);
    ctrl_accept(100, 1);
    CHECK_EQ(ctrl_to(1143), RLB_ARB_IDLE_ABORT, "abort in E finds the block idle");
    ctrl_expect(1143, ST_DONE | ST_PASS | ST_MATCH | ST_SM, EV_DONE, "sm session, abort in E");

    ctrl_begin(missed_last, 2);
    ctrl_accept(100, 1);
    CHECK_EQ(ctrl_to(1142), RLB_ARB_IGNORED | RLB_ARB_SM_MISSED, "sm_start in E - 1 ignored");
    ctrl_expect(1143, ST_DONE | ST_FAIL | ST_MATCH | ST_MISSED, EV_DONE | EV_FAIL | EV_IGNORED,
                "sm_start missed in E - 1");

    ctrl_begin(served_at_end, 2);
    ctrl_accept(100, 1);
    CHECK_EQ(ctrl_to(1143), RLB_ARB_START | RLB_ARB_FROM_SM, "sm_start in E served");
    ctrl_expect(1143, ST_DONE | ST_PASS | ST_MATCH, EV_DONE, "sm_start in E");
    ctrl_expect(1144, ST_BUSY | ST_SM, 0, "sm_start in E");

    ctrl_begin(after_abort, 3);
    ctrl_accept(100, 1);
    CHECK_EQ(ctrl_to(174), RLB_ARB_START | RLB_ARB_FROM_SM, "sm_start in Q + 2 served");
    ctrl_expect(174, ST_ABORTED, EV_ABORT, "sm_start in Q + 2");
    ctrl_expect(175, ST_BUSY | ST_SM, 0, "sm_start in Q + 2");
}

/* Start refused with SETTLE 0 (bit 2), B = R + 4 = 104 */
static void ctrl_refuse(int64_t request)
{
    ctrl_to(request + 2);
    rlb_model_ctrl_check(RLB_CFG_SETTLE, -1);
}

static void test_control_refused(void)
{
    static const struct ctrl_request sm_r2[] = {{100, RLB_REQ_SM_START}, {101, RLB_REQ_ABORT}};
    static const struct ctrl_request sm_r3[] = {{100, RLB_REQ_SM_START}, {102, RLB_REQ_ABORT}};
    static const struct ctrl_request apb_r2[] = {{100, RLB_REQ_APB_START}, {101, RLB_REQ_ABORT}};
    static const struct ctrl_request apb_r3[] = {{100, RLB_REQ_APB_START}, {102, RLB_REQ_ABORT}};
    static const struct ctrl_request apb_missed[] = {
        {100, RLB_REQ_APB_START}, {101, RLB_REQ_SM_START}};

    /* Abort arbitrated in R + 2: B = Q + 3, nothing of the refusal shows */
    ctrl_begin(sm_r2, 2);
    ctrl_refuse(100);
    ctrl_expect(103, ST_DONE | ST_FAIL | ST_ABORTED | ST_SM, EV_DONE | EV_FAIL | EV_ABORT,
                "sm refusal, abort in R + 2");
    ctrl_expect(104, ST_DONE | ST_FAIL | ST_ABORTED | ST_SM, 0, "sm refusal, abort in R + 2");
    CHECK_EQ(rlb_model_ctrl_cfg_error(), 0, "CFG_ERROR after an abort in R + 2");

    /* Abort arbitrated in R + 3: B = Q + 2 still shows the causes */
    ctrl_begin(sm_r3, 2);
    ctrl_refuse(100);
    ctrl_expect(103, ST_BUSY | ST_SM, 0, "sm refusal, abort in R + 3");
    ctrl_expect(104, ST_DONE | ST_FAIL | ST_ABORTED | ST_CFG_ERR | ST_SM,
                EV_DONE | EV_FAIL | EV_ABORT | EV_CFG, "sm refusal, abort in R + 3");
    CHECK_EQ(rlb_model_ctrl_cfg_error(), RLB_CFG_SETTLE, "CFG_ERROR after an abort in R + 3");

    ctrl_begin(apb_r2, 2);
    ctrl_refuse(100);
    ctrl_expect(103, ST_ABORTED, EV_ABORT, "APB refusal, abort in R + 2");
    ctrl_expect(104, ST_ABORTED, 0, "APB refusal, abort in R + 2");

    ctrl_begin(apb_r3, 2);
    ctrl_refuse(100);
    ctrl_expect(104, ST_ABORTED | ST_CFG_ERR, EV_ABORT | EV_CFG, "APB refusal, abort in R + 3");
    CHECK_EQ(rlb_model_ctrl_cfg_error(), RLB_CFG_SETTLE, "CFG_ERROR of an APB refusal");

    /* sm_start ignored in the busy window of a refusal */
    ctrl_begin(apb_missed, 2);
    ctrl_refuse(100);
    ctrl_expect(103, ST_BUSY | ST_MISSED, EV_IGNORED, "sm_start missed by a refusal");
    ctrl_expect(104, ST_DONE | ST_FAIL | ST_CFG_ERR | ST_MISSED, EV_DONE | EV_FAIL | EV_CFG,
                "sm_start missed by a refusal");
}

static void test_control(void)
{
    printf("session control\n");
    test_control_missed_abort();
    test_control_ties();
    test_control_end();
    test_control_refused();
}

int main(void)
{
    test_galois();
    test_binomial();
    test_ps_hand();
    test_ps_enumeration();
    test_fold();
    test_timeline();
    test_reseed();
    test_loads();
    test_weighting();
    test_hold();
    test_config_check();
    test_config_topup();
    test_session();
    test_det_hand();
    test_det_load_hand();
    test_det_map();
    test_det_session();
    test_det_schedule();
    test_encoder();
    test_encoded_session();
    test_warmup_rule();
    test_masking();
    test_masked_session();
    test_history();
    test_control();

    if (failures) {
        printf("TEST FAILED model: %d mismatches, first: %s\n", failures, first_failure);
        return 1;
    }
    printf("TEST PASSED model\n");
    return 0;
}
