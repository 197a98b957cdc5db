/* SRAM BIST reference model self-test */
#include <inttypes.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rlb_mbist_model.h"

static int failures;
static int checks;

#define CHECK(cond, ...)                                                                           \
    do {                                                                                           \
        checks++;                                                                                  \
        if (!(cond)) {                                                                             \
            failures++;                                                                            \
            printf("  FAIL %s:%d: ", __FILE__, __LINE__);                                          \
            printf(__VA_ARGS__);                                                                   \
            printf("\n");                                                                          \
        }                                                                                          \
    } while (0)

static uint32_t random_state = 12345;

static uint32_t next_random(void)
{
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
}

static void build_soc(void)
{
    mbm_build(4);
    mbm_mem(0, 256, 4, 32, 2, 2, 1);
    mbm_mem(1, 128, 4, 64, 2, 2, 2);
    mbm_mem(2, 256, 8, 39, 2, 1, 1);
    mbm_mem(3, 64, 1, 16, 1, 0, 1);
}

static void build_small(void)
{
    mbm_build(1);
    mbm_mem(0, 64, 4, 32, 1, 1, 1);
}

static uint32_t session_cfg(int select, int analysis, int serial, int fast_row, int length)
{
    return (uint32_t)select | ((uint32_t)analysis << 8) | ((uint32_t)serial << 9) |
           ((uint32_t)fast_row << 10) | ((uint32_t)length << 16);
}

/*
 * Drive the DUT side with the expected pins of every cycle of the session, as
 * a correct block would, and check that it makes exactly the model's fail
 * events and leaves both sides alike.
 */
static void drive_dut(int64_t r, const char *name)
{
    int64_t end = mbm_end_cycle() + 4;
    int num_mems = mbm_num_mems();
    int64_t due_cycle[8][4];
    uint64_t due_expect[8][4];
    int found = 0;
    int mismatches = 0;
    int total = mbm_event_count();

    memset(due_cycle, 0xFF, sizeof(due_cycle));
    for (int64_t t = r; t <= end; t++) {
        for (int m = 0; m < num_mems; m++) {
            int test_en, ce, we, row_en, io_en;
            uint32_t addr, r0, r1, i0, i1;
            uint64_t wdata, rdata;

            mbm_expect(m, t, &test_en, &ce, &we, &addr, &wdata, &row_en, &r0, &r1, &io_en, &i0,
                       &i1);
            rdata = mbm_dut_cycle(m, t, test_en, ce, we, addr, wdata, row_en, r0, r1, io_en, i0,
                                  i1);

            /* Compare the read that is due in this cycle */
            for (int p = 0; p < 4; p++) {
                int64_t issued = due_cycle[m][p];

                if (issued < 0 || t != issued + mbm_read_latency(m))
                    continue;
                due_cycle[m][p] = -1;
                if (rdata != due_expect[m][p]) {
                    int matched = 0;

                    for (int n = 0; n < total && !matched; n++) {
                        int64_t cycle;
                        int mem, row, col, logged;
                        uint64_t mask;
                        uint32_t tags;

                        mbm_event(n, &cycle, &mem, &mask, &row, &col, &tags, &logged);
                        matched = cycle == issued && mem == m && mask == (rdata ^ due_expect[m][p]);
                    }
                    if (matched)
                        found++;
                    else if (!mbm_aborted())
                        mismatches++;
                }
            }
            if (ce && !we) {
                for (int p = 0; p < 4; p++) {
                    if (due_cycle[m][p] < 0) {
                        due_cycle[m][p] = t;
                        due_expect[m][p] = mbm_expect_read(m, t);
                        break;
                    }
                }
            }
        }
    }
    CHECK(mismatches == 0, "%s: %d DUT-side fails that the model did not predict", name,
          mismatches);
    CHECK(found == total, "%s: DUT side found %d of %d model fail events", name, found, total);
    for (int m = 0; m < num_mems; m++)
        CHECK(mbm_compare_sides(m) == 0, "%s: memory %d sides differ in %d cells", name, m,
              mbm_compare_sides(m));
    CHECK(mbm_dut_errors() == 0, "%s: %d DUT-side access errors", name, mbm_dut_errors());
    CHECK(mbm_model_errors() == 0, "%s: model error %s", name, mbm_error_text());
}

static void test_march_c_minus(void)
{
    /* Hand-coded March C- elements: down, operations, write bits, invert bits */
    static const struct {
        uint32_t word;
        int down, ops, write, invert;
    } table[6] = {
        {0x00010000u, 0, 1, 0x1, 0x0}, {0x000C0004u, 0, 2, 0x2, 0x2}, {0x00060004u, 0, 2, 0x2, 0x1},
        {0x000C0006u, 1, 2, 0x2, 0x2}, {0x00060006u, 1, 2, 0x2, 0x1}, {0x00000000u, 0, 1, 0x0, 0x0},
    };

    printf("[test] March C- reset table\n");
    for (int e = 0; e < 16; e++) {
        uint32_t word = mbm_algo_reset(e);
        uint32_t expect = e < 6 ? table[e].word : 0;
        int write = 0, invert = 0;

        CHECK(word == expect, "ALGO[%d] resets to %08x, expected %08x", e, word, expect);
        if (e >= 6)
            continue;
        for (int k = 0; k < 8; k++) {
            write |= (int)((word >> (16 + 2 * k)) & 1) << k;
            invert |= (int)((word >> (17 + 2 * k)) & 1) << k;
        }
        CHECK((word & 1) == 0, "ALGO[%d] is a pause", e);
        CHECK((int)((word >> 1) & 1) == table[e].down, "ALGO[%d] direction", e);
        CHECK((int)((word >> 2) & 7) + 1 == table[e].ops, "ALGO[%d] operations", e);
        CHECK(write == table[e].write && invert == table[e].invert, "ALGO[%d] operation bits", e);
    }
}

/* Check one pass against hand-worked P, Z and SLOTS */
static void check_pass(int i, int64_t p, int64_t slots, int mems, int kind, int round)
{
    int64_t first, first_slot, last, count;
    int got_mems, got_kind, got_round;

    if (mbm_pass_info(i, &first, &first_slot, &last, &count, &got_mems, &got_kind, &got_round)) {
        CHECK(0, "pass %d missing", i);
        return;
    }
    CHECK(first == p, "pass %d begins in %" PRId64 ", expected %" PRId64, i, first, p);
    CHECK(count == slots, "pass %d has %" PRId64 " slots, expected %" PRId64, i, count, slots);
    CHECK(first_slot == p + 2 && last == p + 1 + slots, "pass %d slot cycles", i);
    CHECK(got_mems == mems && got_kind == kind && got_round == round,
          "pass %d memories %x kind %d round %d", i, got_mems, got_kind, got_round);
}

static void test_timeline(void)
{
    int test_en, ce, we, row_en, io_en, active, done, pass, fail;
    uint32_t addr, r0, r1, i0, i1;
    uint64_t wdata;

    /* Small build, reset configuration: 6 backgrounds x 10 operations x 256 words */
    printf("[test] small build timeline\n");
    build_small();
    mbm_fill(1);
    CHECK(mbm_predict(100, 1, -1) == 0, "reset configuration refused");
    CHECK(mbm_pass_count() == 1, "passes %d", mbm_pass_count());
    check_pass(0, 104, 15360, 1, MBM_PASS_GO_NO_GO, 0);
    CHECK(mbm_end_cycle() == 15472, "E %" PRId64, mbm_end_cycle());
    mbm_expect(0, 103, &test_en, &ce, &we, &addr, &wdata, &row_en, &r0, &r1, &io_en, &i0, &i1);
    CHECK(test_en == 0, "mem_test_en before P");
    mbm_expect(0, 104, &test_en, &ce, &we, &addr, &wdata, &row_en, &r0, &r1, &io_en, &i0, &i1);
    CHECK(test_en == 1 && ce == 0, "cycle P");
    mbm_expect(0, 106, &test_en, &ce, &we, &addr, &wdata, &row_en, &r0, &r1, &io_en, &i0, &i1);
    CHECK(ce == 1 && we == 1 && addr == 0 && wdata == 0, "first slot w0 at address 0");
    mbm_expect(0, 15471, &test_en, &ce, &we, &addr, &wdata, &row_en, &r0, &r1, &io_en, &i0, &i1);
    CHECK(test_en == 1 && ce == 0, "mem_test_en through Z + MAX_RL + 5");
    mbm_expect(0, 15472, &test_en, &ce, &we, &addr, &wdata, &row_en, &r0, &r1, &io_en, &i0, &i1);
    CHECK(test_en == 0, "mem_test_en low in E");
    mbm_expect_top(15471, &active, &done, &pass, &fail);
    CHECK(active && !done, "bist_active before E");
    mbm_expect_top(15472, &active, &done, &pass, &fail);
    CHECK(!active && done && pass && !fail, "done and pass in E");
    CHECK(mbm_status() == (MBM_STATUS_DONE | MBM_STATUS_PASS | MBM_STATUS_SM_SESSION),
          "STATUS %02x", mbm_status());
    CHECK(mbm_irq_events(15472) == MBM_IRQ_DONE, "IRQ events in E");
    drive_dut(100, "small build");

    /* SoC build, parallel: 7 backgrounds x 10 operations x 2,048 words */
    printf("[test] SoC build parallel timeline\n");
    build_soc();
    mbm_fill(2);
    CHECK(mbm_predict(0, 0, -1) == 0, "reset configuration refused");
    check_pass(0, 4, 143360, 0xF, MBM_PASS_GO_NO_GO, 0);
    CHECK(mbm_end_cycle() == 143373, "E %" PRId64, mbm_end_cycle());
    mbm_expect(3, 6 + 64, &test_en, &ce, &we, &addr, &wdata, &row_en, &r0, &r1, &io_en, &i0, &i1);
    CHECK(test_en == 1 && ce == 0, "memory 3 idles beyond its 64 words");
    mbm_expect(2, 6 + 2047, &test_en, &ce, &we, &addr, &wdata, &row_en, &r0, &r1, &io_en, &i0, &i1);
    CHECK(ce == 1 && addr == 2047, "memory 2 writes its last word in slot 2047");
    drive_dut(0, "SoC parallel");

    /* SoC build, serial: one pass per memory, each SLOTS + 9 cycles */
    printf("[test] SoC build serial timeline\n");
    mbm_set_cfg(session_cfg(0xF, 0, 1, 0, 6), mbm_background_reset(), 0);
    CHECK(mbm_predict(200000, 0, -1) == 0, "serial configuration refused");
    CHECK(mbm_pass_count() == 4, "passes %d", mbm_pass_count());
    check_pass(0, 200004, 71680, 1, MBM_PASS_GO_NO_GO, 0);
    check_pass(1, 271693, 35840, 2, MBM_PASS_GO_NO_GO, 0);
    check_pass(2, 307542, 143360, 4, MBM_PASS_GO_NO_GO, 0);
    check_pass(3, 450911, 4480, 8, MBM_PASS_GO_NO_GO, 0);
    CHECK(mbm_end_cycle() == 455400, "E %" PRId64, mbm_end_cycle());
    mbm_expect(0, 271692, &test_en, &ce, &we, &addr, &wdata, &row_en, &r0, &r1, &io_en, &i0, &i1);
    CHECK(test_en == 1, "memory 0 holds mem_test_en to Z + MAX_RL + 5");
    mbm_expect(0, 271693, &test_en, &ce, &we, &addr, &wdata, &row_en, &r0, &r1, &io_en, &i0, &i1);
    CHECK(test_en == 0, "memory 0 drops mem_test_en at the next P");
    mbm_expect(1, 271693, &test_en, &ce, &we, &addr, &wdata, &row_en, &r0, &r1, &io_en, &i0, &i1);
    CHECK(test_en == 1, "memory 1 raises mem_test_en at its P");
    drive_dut(200000, "SoC serial");
}

static void test_backgrounds(void)
{
    /* Hand-worked words of a 4 x 2 x 8 memory, index (background, row, column) */
    static const uint64_t expect[7][4][2] = {
        {{0x00, 0x00}, {0x00, 0x00}, {0x00, 0x00}, {0x00, 0x00}},
        {{0xAA, 0x55}, {0x55, 0xAA}, {0xAA, 0x55}, {0x55, 0xAA}},
        {{0x00, 0x00}, {0xFF, 0xFF}, {0x00, 0x00}, {0xFF, 0xFF}},
        {{0xAA, 0x55}, {0xAA, 0x55}, {0xAA, 0x55}, {0xAA, 0x55}},
        {{0xAA, 0xAA}, {0xAA, 0xAA}, {0xAA, 0xAA}, {0xAA, 0xAA}},
        {{0xCC, 0xCC}, {0xCC, 0xCC}, {0xCC, 0xCC}, {0xCC, 0xCC}},
        {{0xF0, 0xF0}, {0xF0, 0xF0}, {0xF0, 0xF0}, {0xF0, 0xF0}},
    };
    static const uint64_t narrow[7][2] = {{0x0, 0x0}, {0xA, 0x5}, {0x0, 0xF}, {0xA, 0xA},
                                          {0xA, 0xA}, {0xC, 0xC}, {0x0, 0x0}};

    printf("[test] background bit values\n");
    mbm_build(2);
    mbm_mem(0, 4, 2, 8, 0, 0, 1);
    mbm_mem(1, 2, 1, 4, 0, 0, 1);
    CHECK(mbm_num_bit_bg() == 3, "NUM_BIT_BG %d", mbm_num_bit_bg());
    mbm_set_algo(0, 0x00010000u);
    mbm_set_cfg(session_cfg(3, 0, 0, 0, 1), 0x70F, 0);
    CHECK(mbm_predict(10, 0, -1) == 0, "background configuration refused");
    check_pass(0, 14, 56, 3, MBM_PASS_GO_NO_GO, 0);
    for (int b = 0; b < 7; b++) {
        for (int j = 0; j < 8; j++) {
            int test_en, ce, we, row_en, io_en;
            uint32_t addr, r0, r1, i0, i1;
            uint64_t wdata;
            int64_t cycle = 16 + 8 * b + j;

            mbm_expect(0, cycle, &test_en, &ce, &we, &addr, &wdata, &row_en, &r0, &r1, &io_en, &i0,
                       &i1);
            CHECK(ce && we && addr == (uint32_t)j && wdata == expect[b][j / 2][j % 2],
                  "background %d word %d: %02" PRIx64, b, j, wdata);
            mbm_expect(1, cycle, &test_en, &ce, &we, &addr, &wdata, &row_en, &r0, &r1, &io_en, &i0,
                       &i1);
            if (j < 2)
                CHECK(ce && wdata == narrow[b][j],
                      "4-bit memory background %d word %d: %" PRIx64, b, j, wdata);
            else
                CHECK(!ce && test_en, "4-bit memory idles at step %d", j);
        }
    }
}

static void test_address_orders(void)
{
    static const uint32_t expect[4][6] = {
        {0, 1, 2, 3, 4, 5}, /* up, fast column */
        {0, 2, 4, 1, 3, 5}, /* up, fast row */
        {5, 4, 3, 2, 1, 0}, /* down, fast column */
        {5, 3, 1, 4, 2, 0}, /* down, fast row */
    };

    printf("[test] address orders of a 3 x 2 memory\n");
    for (int c = 0; c < 4; c++) {
        int down = c >> 1;
        int fast_row = c & 1;

        mbm_build(1);
        mbm_mem(0, 3, 2, 4, 0, 0, 1);
        mbm_set_algo(0, down ? 0x00010002u : 0x00010000u);
        mbm_set_cfg(session_cfg(1, 0, 0, fast_row, 1), 1, 0);
        CHECK(mbm_predict(0, 0, -1) == 0, "order configuration refused");
        for (int j = 0; j < 6; j++) {
            int test_en, ce, we, row_en, io_en;
            uint32_t addr, r0, r1, i0, i1;
            uint64_t wdata;

            mbm_expect(0, 6 + j, &test_en, &ce, &we, &addr, &wdata, &row_en, &r0, &r1, &io_en, &i0,
                       &i1);
            CHECK(ce && addr == expect[c][j], "down %d fast row %d step %d: address %u", down,
                  fast_row, j, addr);
        }
    }
}

static void test_cfg_error(void)
{
    int active, done, pass, fail;

    printf("[test] configuration check\n");
    build_soc();
    mbm_set_algo(2, 0x1);
    mbm_set_cfg(session_cfg(0x10, 0, 0, 0, 17), 0xFFFF0000u, 0);
    CHECK(mbm_cfg_check() == 0xF, "CFG_ERROR %x", mbm_cfg_check());
    CHECK(mbm_predict(50, 1, -1) == 0xF, "refused start");
    mbm_expect_top(54, &active, &done, &pass, &fail);
    CHECK(!active && done && fail && !pass, "refused start raises done and fail in B");
    CHECK(mbm_status_at(53) == (MBM_STATUS_BUSY | MBM_STATUS_SM_SESSION), "STATUS before B");
    CHECK(mbm_irq_events(54) == (MBM_IRQ_DONE | MBM_IRQ_FAIL | MBM_IRQ_CFG_ERR), "IRQ in B");
    mbm_set_cfg(session_cfg(0x1, 0, 0, 0, 2), 0x1, 0);
    CHECK(mbm_cfg_check() == 0, "pause entry 2 beyond ALGO_LENGTH");
    mbm_set_cfg(session_cfg(0x1, 0, 0, 0, 3), 0x1, 0);
    CHECK(mbm_cfg_check() == MBM_CFG_PAUSE, "pause entry 2 with zero PAUSE_CYCLES");

    /* A repair session needs a read among its elements */
    mbm_set_algo(0, 0x00010000u);
    mbm_set_algo(1, 0x00050004u);
    mbm_set_cfg(session_cfg(0x1, 1, 0, 0, 2), 0x1, 0);
    CHECK(mbm_cfg_check() == MBM_CFG_NO_READ, "repair session of writes only");
    mbm_set_cfg(session_cfg(0x1, 0, 0, 0, 2), 0x1, 0);
    CHECK(mbm_cfg_check() == 0, "go/no-go session of writes only");
    mbm_set_algo(1, 0x00010004u);
    mbm_set_cfg(session_cfg(0x1, 1, 0, 0, 2), 0x1, 0);
    CHECK(mbm_cfg_check() == 0, "read as the second operation of element 1");
}

/* Memory 2 of the SoC build with one stuck cell and faulty spare rows */
static void test_faulty_spares(void)
{
    uint32_t status;

    printf("[test] faulty spare row 0 (memory 2, one stuck cell)\n");
    build_soc();
    mbm_fill(7);
    mbm_fault(2, MBM_FAULT_STUCK, 10, 3, 5, 0, 0, 0, 1, 0);
    mbm_fault(2, MBM_FAULT_STUCK, 256, 3, 7, 0, 0, 0, 1, 0);
    mbm_set_cfg(session_cfg(0x4, 1, 0, 0, 6), mbm_background_reset(), 0);
    CHECK(mbm_predict(0, 0, -1) == 0, "repair configuration refused");
    CHECK(mbm_pass_count() == 4, "passes %d", mbm_pass_count());
    check_pass(0, 4, 143360, 4, MBM_PASS_ANALYSIS, 0);
    check_pass(1, 143373, 143360, 4, MBM_PASS_RETEST, 0);
    check_pass(2, 286742, 143360, 4, MBM_PASS_ANALYSIS, 1);
    check_pass(3, 430111, 143360, 4, MBM_PASS_RETEST, 1);
    status = mbm_mem_status(2);
    CHECK(status == 0x1012, "MEM_STATUS %x, expected REPAIRED with spare row 1, row 0 bad", status);
    CHECK(mbm_repair_word(2, 0) == 0 && mbm_repair_word(2, 1) == 0x8000000Au &&
              mbm_repair_word(2, 2) == 0,
          "repair registers %x %x %x", mbm_repair_word(2, 0), mbm_repair_word(2, 1),
          mbm_repair_word(2, 2));
    CHECK(mbm_pass() && mbm_mem_status(0) == 0, "pass, memory 0 not tested");
    {
        int test_en, ce, we, row_en, io_en;
        uint32_t addr, r0, r1, i0, i1;
        uint64_t wdata;
        int64_t e = mbm_end_cycle();

        CHECK(e == 430111 + 143369, "E %" PRId64, e);
        mbm_expect(2, e, &test_en, &ce, &we, &addr, &wdata, &row_en, &r0, &r1, &io_en, &i0, &i1);
        CHECK(!test_en && row_en == 2 && r1 == 10, "committed repair on the pins in E");
        mbm_expect(2, e + 1, &test_en, &ce, &we, &addr, &wdata, &row_en, &r0, &r1, &io_en, &i0,
                   &i1);
        CHECK(row_en == 2 && r1 == 10, "committed repair on the pins in E + 1");
        mbm_expect(2, 143373 + 5, &test_en, &ce, &we, &addr, &wdata, &row_en, &r0, &r1, &io_en,
                   &i0, &i1);
        CHECK(test_en && row_en == 1 && r0 == 10, "round 0 solution on the pins in the retest");
        mbm_expect(2, 286742, &test_en, &ce, &we, &addr, &wdata, &row_en, &r0, &r1, &io_en, &i0,
                   &i1);
        CHECK(test_en && row_en == 0, "repair off in the round 1 analysis pass");
    }
    drive_dut(0, "faulty spare row 0");

    printf("[test] both spare rows faulty (memory 2)\n");
    build_soc();
    mbm_fill(8);
    mbm_fault(2, MBM_FAULT_STUCK, 10, 3, 5, 0, 0, 0, 1, 0);
    mbm_fault(2, MBM_FAULT_STUCK, 256, 3, 7, 0, 0, 0, 1, 0);
    mbm_fault(2, MBM_FAULT_STUCK, 257, 3, 0, 0, 0, 0, 0, 0);
    mbm_set_cfg(session_cfg(0x4, 1, 0, 0, 6), 0x1, 0);
    CHECK(mbm_predict(0, 0, -1) == 0, "repair configuration refused");
    CHECK(mbm_pass_count() == 6, "passes %d", mbm_pass_count());
    status = mbm_mem_status(2);
    CHECK(status == 0x3102, "MEM_STATUS %x, expected REPAIRED with the IO, both rows bad", status);
    CHECK(mbm_repair_word(2, 2) == 0x85, "REPAIR_IO %x", mbm_repair_word(2, 2));
    drive_dut(0, "both spare rows faulty");
}

/* Parallel repair session, memories ending in different rounds and states */
static void test_parallel_repair(void)
{
    printf("[test] parallel repair session on the SoC build\n");
    build_soc();
    mbm_fill(9);
    mbm_fault(1, MBM_FAULT_STUCK, 100, 2, 60, 0, 0, 0, 0, 0);
    mbm_fault(2, MBM_FAULT_STUCK, 10, 3, 5, 0, 0, 0, 1, 0);
    mbm_fault(2, MBM_FAULT_STUCK, 256, 3, 7, 0, 0, 0, 1, 0);
    mbm_fault(3, MBM_FAULT_STUCK, 4, 0, 1, 0, 0, 0, 1, 0);
    mbm_fault(3, MBM_FAULT_STUCK, 9, 0, 2, 0, 0, 0, 1, 0);
    mbm_set_cfg(session_cfg(0xF, 1, 0, 1, 6), mbm_background_reset(), 0);
    CHECK(mbm_predict(0, 0, -1) == 0, "repair configuration refused");
    CHECK(mbm_pass_count() == 4, "passes %d", mbm_pass_count());
    check_pass(0, 4, 143360, 0xF, MBM_PASS_ANALYSIS, 0);
    check_pass(1, 143373, 143360, 0x6, MBM_PASS_RETEST, 0);
    check_pass(2, 286742, 143360, 0x4, MBM_PASS_ANALYSIS, 1);
    check_pass(3, 430111, 143360, 0x4, MBM_PASS_RETEST, 1);
    CHECK(mbm_mem_status(0) == MBM_STATE_CLEAN, "memory 0: %x", mbm_mem_status(0));
    CHECK(mbm_mem_status(1) == 0x12 && mbm_repair_word(1, 0) == 0x80000064u,
          "memory 1: %x %x", mbm_mem_status(1), mbm_repair_word(1, 0));
    CHECK(mbm_mem_status(2) == 0x1012, "memory 2: %x", mbm_mem_status(2));
    CHECK(mbm_mem_status(3) == MBM_STATE_UNREPAIRABLE, "memory 3: %x", mbm_mem_status(3));
    CHECK(mbm_fail() && mbm_irq_events(mbm_end_cycle()) == (MBM_IRQ_DONE | MBM_IRQ_FAIL),
          "session fails on memory 3");
    drive_dut(0, "parallel repair");
}

/* Restart after an abort that leaves a write-resistant cell at 1 */
static void test_abort_restart(void)
{
    uint32_t head0, head1, lo, hi;
    int64_t q;
    int test_en, ce, we, row_en, io_en, active, done, pass, fail;
    uint32_t addr, r0, r1, i0, i1;
    uint64_t wdata;

    printf("[test] abort and restart with a cell that cannot fall\n");
    for (int run = 0; run < 2; run++) {
        build_small();
        mbm_fill(3);
        mbm_set_cell(0, MBM_SIDE_DUT, 40, 0, 0, 0);
        mbm_set_cell(0, MBM_SIDE_MODEL, 40, 0, 0, 0);
        mbm_fault(0, MBM_FAULT_STUCK, 2, 0, 3, 0, 0, 0, 0, 0);
        mbm_fault(0, MBM_FAULT_TRANSITION, 40, 0, 0, 0, 0, 0, 0, 0);
        mbm_set_repair(0, 0, 0, 0);
        mbm_set_cfg(session_cfg(1, 1, 0, 0, 6), 0x1, 0);
        if (run == 0) {
            /* Uninterrupted: row 2 fails first, in element 2 */
            mbm_predict(0, 0, -1);
            drive_dut(0, "uninterrupted");
            mbm_log_entry(0, &head0, &head1, &lo, &hi);
            CHECK(((head0 >> 12) & 0xF) == 2 && (head1 & 0xFFF) == 2 && lo == 0x8,
                  "uninterrupted first entry %08x %08x %08x", head0, head1, lo);
            CHECK(mbm_mem_status(0) == 0x0112, "uninterrupted MEM_STATUS %x", mbm_mem_status(0));
            CHECK(mbm_repair_word(0, 0) == 0x80000002u && mbm_repair_word(0, 2) == 0x80,
                  "uninterrupted repair %x %x", mbm_repair_word(0, 0), mbm_repair_word(0, 2));
            continue;
        }

        /* Abort in element 2 of the first background */
        q = 4 + 2 + 768 + 100;
        mbm_predict(0, 0, q);
        drive_dut(0, "aborted");
        CHECK(mbm_aborted() && mbm_end_cycle() == q + 4, "abort end %" PRId64, mbm_end_cycle());
        mbm_expect(0, q + 3, &test_en, &ce, &we, &addr, &wdata, &row_en, &r0, &r1, &io_en, &i0,
                   &i1);
        CHECK(test_en && !ce, "mem_test_en held, no access in Q + 3");
        mbm_expect(0, q + 4, &test_en, &ce, &we, &addr, &wdata, &row_en, &r0, &r1, &io_en, &i0,
                   &i1);
        CHECK(!test_en, "mem_test_en low in Q + 3 + MAX_RL");
        mbm_expect_top(q + 4, &active, &done, &pass, &fail);
        CHECK(!active && !done && !pass && !fail, "no result after an APB session's abort");
        CHECK(mbm_status() == MBM_STATUS_ABORTED, "STATUS %x", mbm_status());
        CHECK(mbm_irq_events(q + 4) == MBM_IRQ_ABORT, "IRQ in Q + 3 + MAX_RL");
        CHECK(mbm_mem_status(0) == 0 && mbm_repair_word(0, 0) == 0, "nothing committed");
        CHECK(mbm_mem_fails(0) > 0 && mbm_event_count() == (int)mbm_mem_fails(0), "fails kept");
        for (int n = 0; n < mbm_event_count(); n++) {
            int64_t cycle;
            int m, row, col, logged;
            uint64_t mask;
            uint32_t tags;

            mbm_event(n, &cycle, &m, &mask, &row, &col, &tags, &logged);
            CHECK(cycle <= q - 1, "fail event of a read in %" PRId64 " after Q - RL", cycle);
        }
        CHECK(mbm_cell(0, MBM_SIDE_MODEL, 40, 0, 0) == 1, "row 40 bit 0 left at 1");

        /* Restart: row 40 now fails first, in element 1 */
        mbm_predict(q + 10, 0, -1);
        drive_dut(q + 10, "restarted");
        mbm_log_entry(0, &head0, &head1, &lo, &hi);
        CHECK(((head0 >> 12) & 0xF) == 1 && (head1 & 0xFFF) == 40 && lo == 0x1,
              "restarted first entry %08x %08x %08x", head0, head1, lo);
        CHECK(mbm_mem_status(0) == 0x0112, "restarted MEM_STATUS %x", mbm_mem_status(0));
        CHECK(mbm_repair_word(0, 0) == 0x80000028u && mbm_repair_word(0, 2) == 0x83,
              "restarted repair %x %x", mbm_repair_word(0, 0), mbm_repair_word(0, 2));
    }
}

static void test_word_fails(void)
{
    printf("[test] multi-bit word fails beyond the spare IOs\n");
    build_small();
    mbm_fill(4);
    mbm_fault(0, MBM_FAULT_STUCK, 5, 1, 1, 0, 0, 0, 1, 0);
    mbm_fault(0, MBM_FAULT_STUCK, 5, 1, 2, 0, 0, 0, 1, 0);
    mbm_fault(0, MBM_FAULT_STUCK, 5, 1, 9, 0, 0, 0, 0, 0);
    mbm_set_cfg(session_cfg(1, 1, 0, 0, 6), 0x1, 0);
    mbm_predict(0, 0, -1);
    CHECK(mbm_mem_status(0) == 0x0012, "three bits in one word: MEM_STATUS %x", mbm_mem_status(0));
    CHECK(mbm_repair_word(0, 0) == 0x80000005u, "spare row on row 5: %x", mbm_repair_word(0, 0));
    drive_dut(0, "one word");

    build_small();
    mbm_fill(5);
    mbm_set_repair(0, 0x80000011u, 0, 0x83);
    mbm_set_cfg(session_cfg(1, 1, 0, 0, 6), 0x1, 0);
    mbm_fault(0, MBM_FAULT_STUCK, 5, 1, 1, 0, 0, 0, 1, 0);
    mbm_fault(0, MBM_FAULT_STUCK, 5, 1, 2, 0, 0, 0, 1, 0);
    mbm_fault(0, MBM_FAULT_STUCK, 9, 2, 3, 0, 0, 0, 1, 0);
    mbm_fault(0, MBM_FAULT_STUCK, 9, 2, 4, 0, 0, 0, 1, 0);
    mbm_predict(0, 0, -1);
    CHECK(mbm_mem_status(0) == MBM_STATE_UNREPAIRABLE, "two rows of two bits: MEM_STATUS %x",
          mbm_mem_status(0));
    CHECK(mbm_fail() && mbm_repair_word(0, 0) == 0x80000011u && mbm_repair_word(0, 2) == 0x83,
          "fail, registers kept");
    drive_dut(0, "two words");
}

/* Go/no-go March C- on the small build with one fault of each kind */
static void test_detection(void)
{
    static const struct {
        const char *name;
        int kind, vrow, vcol, vbit, arow, acol, abit, value;
        int64_t param;
    } faults[] = {
        {"stuck-at 0", MBM_FAULT_STUCK, 7, 1, 4, 0, 0, 0, 0, 0},
        {"transition up", MBM_FAULT_TRANSITION, 7, 1, 4, 0, 0, 0, 1, 0},
        {"decoder, no cell", MBM_FAULT_AD_NONE, 9, 2, 0, 0, 0, 0, 0, 0},
        {"decoder, also reaches", MBM_FAULT_AD_ALSO, 9, 2, 0, 3, 1, 0, 0, 0},
        {"decoder, shared cell", MBM_FAULT_AD_SHARE, 9, 2, 0, 3, 1, 0, 0, 0},
        {"inversion coupling, words", MBM_FAULT_INVERSION, 12, 0, 6, 30, 3, 9, 0, 0},
        {"idempotent coupling, falling", MBM_FAULT_IDEMPOTENT, 30, 3, 9, 12, 0, 6, 1, 1},
        {"state coupling, words", MBM_FAULT_STATE, 12, 0, 6, 30, 3, 9, 1, 0},
        {"read disturb", MBM_FAULT_READ_DISTURB, 20, 2, 17, 0, 0, 0, 1, 0},
        {"stuck-at 1 in the spare IO", MBM_FAULT_STUCK, 5, 0, 32, 0, 0, 0, 1, 0},
    };
    int count = (int)(sizeof(faults) / sizeof(faults[0]));

    printf("[test] detection by go/no-go March C-\n");
    for (int n = 0; n < count; n++) {
        int spare = faults[n].vbit >= 32;

        build_small();
        mbm_fill((uint32_t)(20 + n));
        if (spare)
            mbm_set_repair(0, 0, 0, 0x80 | 3);
        CHECK(mbm_fault(0, faults[n].kind, faults[n].vrow, faults[n].vcol, faults[n].vbit,
                        faults[n].arow, faults[n].acol, faults[n].abit, faults[n].value,
                        faults[n].param) >= 0,
              "%s not accepted", faults[n].name);
        mbm_predict(0, 0, -1);
        CHECK(mbm_mem_status(0) == MBM_STATE_FAILED && mbm_fail(), "%s missed", faults[n].name);
        drive_dut(0, faults[n].name);
    }

    /* Intra-word state coupling at distance 2 needs a bit-index background */
    printf("[test] intra-word state coupling, 64-bit memory\n");
    for (int with_index = 0; with_index < 2; with_index++) {
        build_soc();
        mbm_fill(30);
        mbm_fault(1, MBM_FAULT_STATE, 17, 2, 2, 17, 2, 0, 1, 1);
        mbm_set_cfg(session_cfg(0x2, 0, 0, 0, 6), with_index ? 0x3F01 : 0xF, 0);
        mbm_predict(0, 0, -1);
        CHECK(mbm_mem_status(1) == (uint32_t)(with_index ? MBM_STATE_FAILED : MBM_STATE_CLEAN),
              "bit-index backgrounds %d: MEM_STATUS %x", with_index, mbm_mem_status(1));
        drive_dut(0, "intra-word coupling");
    }

    /* Retention at the edge: 265 idle cycles between the w0 and the r0 */
    for (int hold = 265; hold <= 266; hold++) {
        build_small();
        mbm_fill(32);
        mbm_fault(0, MBM_FAULT_RETENTION, 33, 1, 8, 0, 0, 0, 1, hold);
        mbm_set_algo(0, 0x00010000u);
        mbm_set_algo(1, 0x1);
        mbm_set_algo(2, 0x00000000u);
        mbm_set_cfg(session_cfg(1, 0, 0, 0, 3), 0x1, 10);
        mbm_predict(0, 0, -1);
        CHECK(mbm_mem_status(0) == (uint32_t)(hold == 265 ? MBM_STATE_FAILED : MBM_STATE_CLEAN),
              "hold %d: MEM_STATUS %x", hold, mbm_mem_status(0));
    }

    /* Retention: detected only when the pause outlasts the hold time */
    printf("[test] retention with pause elements\n");
    for (int pause = 0; pause < 2; pause++) {
        build_small();
        mbm_fill(31);
        mbm_fault(0, MBM_FAULT_RETENTION, 33, 1, 8, 0, 0, 0, 1, 2000);
        mbm_set_algo(0, 0x00010000u);
        mbm_set_algo(1, 0x1);
        mbm_set_algo(2, 0x00000000u);
        mbm_set_cfg(session_cfg(1, 0, 0, 0, 3), 0x1, pause ? 3000 : 10);
        mbm_predict(0, 0, -1);
        check_pass(0, 4, 256 + (pause ? 3000 : 10) + 256, 1, MBM_PASS_GO_NO_GO, 0);
        CHECK(mbm_mem_status(0) == (uint32_t)(pause ? MBM_STATE_FAILED : MBM_STATE_CLEAN),
              "pause %d: MEM_STATUS %x", pause, mbm_mem_status(0));
        drive_dut(0, "retention");
    }
}

/* Repair pins reach the DUT-side array exactly two cycles late */
static void test_repair_delay(void)
{
    printf("[test] DUT-side repair two cycles late\n");
    build_small();
    mbm_fill(40);
    for (int i = 0; i < 32; i++) {
        mbm_set_cell(0, MBM_SIDE_DUT, 5, 0, i, 0);
        mbm_set_cell(0, MBM_SIDE_DUT, 64, 0, i, 0);
        mbm_set_cell(0, MBM_SIDE_DUT, 64, 1, i, 0);
    }
    for (int64_t t = 0; t < 20; t++) {
        int row_en = t >= 10;
        int we = t == 11 || t == 12;
        uint64_t data = t == 11 ? 0x1111u : 0x2222u;
        uint32_t addr = t == 11 ? 5 * 4 + 0 : 5 * 4 + 1;

        mbm_dut_cycle(0, t, 1, we, we, addr, data, row_en, 5, 0, 0, 0, 0);
    }
    CHECK(mbm_cell(0, MBM_SIDE_DUT, 5, 0, 0) == 1 && mbm_cell(0, MBM_SIDE_DUT, 5, 0, 4) == 1 &&
              mbm_cell(0, MBM_SIDE_DUT, 5, 0, 1) == 0,
          "write one cycle after the change reaches the array row");
    CHECK(mbm_cell(0, MBM_SIDE_DUT, 64, 0, 0) == 0 && mbm_cell(0, MBM_SIDE_DUT, 64, 0, 4) == 0,
          "write one cycle after the change misses the spare row");
    CHECK(mbm_cell(0, MBM_SIDE_DUT, 64, 1, 1) == 1 && mbm_cell(0, MBM_SIDE_DUT, 64, 1, 5) == 1 &&
              mbm_cell(0, MBM_SIDE_DUT, 64, 1, 0) == 0,
          "write two cycles after the change reaches the spare row");
}

/* Same-cycle fails on every memory of the SoC build */
static void test_log_arbitration(void)
{
    uint32_t head0[2], head1, lo, hi;
    uint32_t total = 0;
    int64_t read_cycle = 4 + 2 + 2048;

    printf("[test] fail log with same-cycle fails on four memories\n");
    build_soc();
    mbm_fill(41);
    for (int m = 0; m < 4; m++)
        mbm_fault(m, MBM_FAULT_STUCK, 0, 0, 0, 0, 0, 0, 1, 0);
    CHECK(mbm_predict(0, 0, -1) == 0, "reset configuration refused");
    mbm_log_entry(0, &head0[0], &head1, &lo, &hi);
    mbm_log_entry(1, &head0[1], &head1, &lo, &hi);
    CHECK((head0[0] & 7) == 0 && (head0[1] & 7) == 1, "log takes memory 0, then memory 1 of RL 2");
    CHECK(mbm_log_count_at(read_cycle + 3) == 0 && mbm_log_count_at(read_cycle + 4) == 1 &&
              mbm_log_count_at(read_cycle + 5) == 2,
          "log visible in s + RL + 3");
    CHECK(mbm_log_dropped_at(read_cycle + 4) == 2, "memories 2 and 3 dropped");
    CHECK(mbm_irq_events(read_cycle + 4) == MBM_IRQ_LOG_DROP, "LOG_DROP in s + RL + 3");
    for (int m = 0; m < 4; m++)
        total += mbm_mem_fails(m);
    CHECK(mbm_log_count() == 16 && total == 16 + mbm_log_dropped(), "log identity");
    drive_dut(0, "log arbitration");
}

/* Aborts at the edges of a session */
static void test_abort_edges(void)
{
    int active, done, pass, fail, test_en, ce, we, row_en, io_en;
    uint32_t addr, r0, r1, i0, i1;
    uint64_t wdata;
    int64_t e;

    printf("[test] aborts arbitrated in R + 3, E - 1 and E\n");
    build_small();
    mbm_fill(42);
    mbm_predict(0, 1, 2);
    CHECK(mbm_aborted() && mbm_end_cycle() == 6, "abort in R + 3 ends in Q + 3 + MAX_RL");
    mbm_expect_top(4, &active, &done, &pass, &fail);
    mbm_expect(0, 4, &test_en, &ce, &we, &addr, &wdata, &row_en, &r0, &r1, &io_en, &i0, &i1);
    CHECK(!active && test_en, "test mode but no session begins in B");
    CHECK(mbm_status_at(5) == (MBM_STATUS_BUSY | MBM_STATUS_SM_SESSION) &&
              mbm_status_at(6) == (MBM_STATUS_ABORTED | MBM_STATUS_SM_SESSION |
                                   MBM_STATUS_DONE | MBM_STATUS_FAIL),
          "STATUS around the abort end");
    CHECK(mbm_irq_events(6) == (MBM_IRQ_ABORT | MBM_IRQ_DONE | MBM_IRQ_FAIL),
          "sm_start session aborted in R + 3: IRQ %x", mbm_irq_events(6));

    mbm_set_cfg(session_cfg(0, 0, 0, 0, 6), 0x1, 0);
    CHECK(mbm_predict(100, 0, 101) == MBM_CFG_MEM_SELECT, "refused start");
    CHECK(mbm_irq_events(104) == 0 && mbm_status_at(104) == MBM_STATUS_BUSY &&
              mbm_cfg_error() == 0,
          "refused start aborted in R + 2 leaves CFG_ERR clear in B");
    CHECK(mbm_end_cycle() == 105 && !mbm_fail(), "refused APB start aborted: no done");

    /* A failing read in Q - RL counts and one in Q does not */
    for (int64_t q = 790; q <= 791; q++) {
        int found = 0;

        build_small();
        mbm_fill(43);
        mbm_fault(0, MBM_FAULT_STUCK, 2, 0, 3, 0, 0, 0, 0, 0);
        mbm_set_cfg(session_cfg(1, 0, 0, 0, 6), 0x1, 0);
        mbm_predict(0, 0, q);
        for (int n = 0; n < mbm_event_count(); n++) {
            int64_t cycle;
            int m, row, col, logged;
            uint64_t mask;
            uint32_t tags;

            mbm_event(n, &cycle, &m, &mask, &row, &col, &tags, &logged);
            found |= cycle == 790;
        }
        CHECK(found == (q == 791), "abort in %" PRId64 ": read of cycle 790 counted %d", q, found);
    }

    mbm_clear_faults(0);
    mbm_set_cfg(session_cfg(1, 0, 0, 0, 6), 0x1, 0);
    mbm_predict(1000, 0, -1);
    e = mbm_end_cycle();
    mbm_predict(e + 100, 0, (e + 100 - 1000) + e - 2);
    CHECK(mbm_aborted() && !mbm_fail() && !mbm_pass(), "abort in E - 1 acts");
    mbm_predict(2 * e, 0, (2 * e - 1000) + e - 1);
    CHECK(!mbm_aborted() && mbm_pass(), "abort in E finds the block idle");
}

/* Check the result ports in the last drain cycle and the first idle one */
static void check_abort_end(int64_t end, int claimed, const char *name)
{
    int active, done, pass, fail;

    mbm_expect_top(end - 1, &active, &done, &pass, &fail);
    CHECK(!done && !pass && !fail, "%s: result before Q + 3 + MAX_RL", name);
    mbm_expect_top(end, &active, &done, &pass, &fail);
    CHECK(!active && done == claimed && !pass && fail == claimed,
          "%s: done/pass/fail %d%d%d in Q + 3 + MAX_RL", name, done, pass, fail);
    CHECK(mbm_end_cycle() == end && mbm_aborted(), "%s: end %" PRId64, name, mbm_end_cycle());
    CHECK(mbm_fail() == claimed && !mbm_pass(), "%s: fail %d pass %d after the session", name,
          mbm_fail(), mbm_pass());
}

/* Aborted sessions with and without a claim of the safety manager */
static void test_abort_claims(void)
{
    const uint32_t claim = MBM_STATUS_DONE | MBM_STATUS_FAIL;
    const uint32_t irq_claim = MBM_IRQ_ABORT | MBM_IRQ_DONE | MBM_IRQ_FAIL;
    int64_t r, e;

    printf("[test] aborts of sessions that the safety manager claims\n");
    build_small();
    mbm_fill(45);

    /* APB session, abort requested in 200 and drained to 204, no claim */
    mbm_predict(0, 0, 200);
    check_abort_end(204, 0, "APB session");
    CHECK(mbm_status_at(204) == MBM_STATUS_ABORTED && mbm_irq_events(204) == MBM_IRQ_ABORT,
          "APB session: STATUS %x IRQ %x", mbm_status_at(204), mbm_irq_events(204));

    /* sm_start requested in 100 while busy: SM_MISSED from 102 */
    mbm_predict(1000, 0, 1200);
    mbm_note_sm_missed(1100);
    check_abort_end(1204, 1, "missed sm_start");
    CHECK(mbm_status_at(1101) == MBM_STATUS_BUSY &&
              mbm_status_at(1102) == (MBM_STATUS_BUSY | MBM_STATUS_SM_MISSED) &&
              mbm_irq_events(1102) == MBM_IRQ_START_IGNORED,
          "missed sm_start: STATUS %x %x", mbm_status_at(1101), mbm_status_at(1102));
    CHECK(mbm_status_at(1204) == (MBM_STATUS_ABORTED | MBM_STATUS_SM_MISSED | claim) &&
              mbm_irq_events(1204) == irq_claim,
          "missed sm_start: STATUS %x IRQ %x", mbm_status_at(1204), mbm_irq_events(1204));

    /* sm_start that loses to the abort in the same arbitration cycle */
    mbm_predict(2000, 0, 2200);
    mbm_note_sm_missed(2200);
    check_abort_end(2204, 1, "sm_start in Q");
    CHECK(mbm_status_at(2201) == MBM_STATUS_BUSY &&
              mbm_status_at(2202) == (MBM_STATUS_BUSY | MBM_STATUS_SM_MISSED),
          "sm_start in Q: STATUS %x %x", mbm_status_at(2201), mbm_status_at(2202));

    /* sm_start arbitrated in the last drain cycle, Q + 2 + MAX_RL */
    mbm_predict(3000, 0, 3200);
    mbm_note_sm_missed(3202);
    check_abort_end(3204, 1, "sm_start in the drain");
    CHECK(mbm_status_at(3203) == MBM_STATUS_BUSY &&
              mbm_status_at(3204) == (MBM_STATUS_ABORTED | MBM_STATUS_SM_MISSED | claim) &&
              mbm_irq_events(3204) == (irq_claim | MBM_IRQ_START_IGNORED),
          "sm_start in the drain: STATUS %x %x IRQ %x", mbm_status_at(3203),
          mbm_status_at(3204), mbm_irq_events(3204));

    /* Session started by sm_start, aborted in mid-pass */
    mbm_predict(4000, 1, 4200);
    check_abort_end(4204, 1, "sm_start session");
    CHECK(mbm_status_at(4204) == (MBM_STATUS_ABORTED | MBM_STATUS_SM_SESSION | claim),
          "sm_start session: STATUS %x", mbm_status_at(4204));

    /* sm_start session aborted in E - 1: no done in E, done two cycles later */
    mbm_predict(5000, 1, -1);
    e = mbm_end_cycle() - 5000;
    r = 5000 + e + 100;
    mbm_predict(r, 1, r + e - 2);
    check_abort_end(r + e + 2, 1, "sm_start session aborted in E - 1");
    CHECK(mbm_status_at(r + e) == (MBM_STATUS_BUSY | MBM_STATUS_SM_SESSION) &&
              mbm_irq_events(r + e) == 0,
          "abort in E - 1: STATUS %x in E", mbm_status_at(r + e));

    /* Refused sm_start aborted in R + 2: CFG_ERR clear, done and fail after the drain */
    mbm_set_cfg(session_cfg(0, 0, 0, 0, 6), 0x1, 0);
    r = 6 * e;
    mbm_predict(r, 1, r + 1);
    check_abort_end(r + 5, 1, "refused sm_start aborted in R + 2");
    CHECK(mbm_status_at(r + 4) == (MBM_STATUS_BUSY | MBM_STATUS_SM_SESSION) &&
              mbm_irq_events(r + 4) == 0 && mbm_cfg_error() == 0,
          "refused sm_start aborted in R + 2: STATUS %x in B", mbm_status_at(r + 4));
    CHECK(mbm_status_at(r + 5) == (MBM_STATUS_ABORTED | MBM_STATUS_SM_SESSION | claim) &&
              mbm_irq_events(r + 5) == irq_claim,
          "refused sm_start aborted in R + 2: STATUS %x IRQ %x", mbm_status_at(r + 5),
          mbm_irq_events(r + 5));

    /* Refused APB start, sm_start arbitrated in R + 2, abort in R + 3 */
    r = 7 * e;
    mbm_predict(r, 0, r + 2);
    mbm_note_sm_missed(r + 1);
    check_abort_end(r + 6, 1, "refused APB start with a missed sm_start");
    CHECK(mbm_status_at(r + 3) == (MBM_STATUS_BUSY | MBM_STATUS_SM_MISSED) &&
              mbm_status_at(r + 6) == (MBM_STATUS_ABORTED | MBM_STATUS_SM_MISSED | claim) &&
              mbm_cfg_error() == 0,
          "refused APB start: STATUS %x %x", mbm_status_at(r + 3), mbm_status_at(r + 6));

    /* Accepted APB start aborted in R + 3 stays without a result */
    mbm_set_cfg(session_cfg(1, 0, 0, 0, 6), 0x1, 0);
    r = 8 * e;
    mbm_predict(r, 0, r + 2);
    check_abort_end(r + 6, 0, "APB start aborted in R + 3");
}

/* rst_n in mid-session, then a full session from the contents it left */
static void test_reset(void)
{
    int active, done, pass, fail, test_en, ce, we, row_en, io_en;
    uint32_t addr, r0, r1, i0, i1;
    uint64_t wdata;

    printf("[test] rst_n in mid-session, then a new session\n");
    build_small();
    mbm_fill(44);
    mbm_fault(0, MBM_FAULT_TRANSITION, 40, 0, 0, 0, 0, 0, 0, 0);
    mbm_set_cfg(session_cfg(1, 1, 0, 0, 6), 0x1, 0);
    mbm_predict(0, 0, -1);
    CHECK(mbm_mem_status(0) == 0x12, "MEM_STATUS before the reset %x", mbm_mem_status(0));
    CHECK(mbm_reset_at(1000) == 0 && mbm_end_cycle() == 1001, "reset replay");
    mbm_expect(0, 1000, &test_en, &ce, &we, &addr, &wdata, &row_en, &r0, &r1, &io_en, &i0, &i1);
    CHECK(test_en && ce, "schedule up to the reset cycle");
    mbm_expect(0, 1001, &test_en, &ce, &we, &addr, &wdata, &row_en, &r0, &r1, &io_en, &i0, &i1);
    mbm_expect_top(1001, &active, &done, &pass, &fail);
    CHECK(!test_en && !ce && !active && !done && mbm_status() == 0, "idle after the reset");
    CHECK(mbm_mem_status(0) == 0 && mbm_repair_word(0, 0) == 0 && mbm_log_count() == 0,
          "no results after the reset");
    drive_dut(0, "reset");
    mbm_predict(1100, 0, -1);
    CHECK(mbm_mem_status(0) == 0x12 && mbm_repair_word(0, 0) == 0x80000028u,
          "session after the reset repairs row 40: %x %x", mbm_mem_status(0),
          mbm_repair_word(0, 0));
    drive_dut(1100, "after reset");
}

static void test_random_maps(void)
{
    int maps = 0;
    int repairable = 0;

    printf("[test] analyzers against the search on random fail maps\n");
    for (int sr = 0; sr <= 2; sr++) {
        for (int si = 0; si <= 2; si++) {
            for (int n = 0; n < 500; n++) {
                int good_rows = sr - (int)(next_random() % (sr + 1)) * (n & 1);
                int good_ios = si - (int)(next_random() % (si + 1)) * ((n >> 1) & 1);
                int events = 1 + (int)(next_random() % 8);
                int width = 4 + (int)(next_random() % 61);
                int rows_used, ios_used;

                mbm_fails_clear();
                for (int k = 0; k < events; k++) {
                    uint64_t mask = 0;
                    int bits = 1 + (int)(next_random() % 3);

                    for (int b = 0; b < bits; b++)
                        mask |= 1ull << (next_random() % (uint32_t)width);
                    mbm_fails_add((int)(next_random() % 6), mask);
                }
                if (mbm_analyze_map(sr, si, good_rows, good_ios, &rows_used, &ios_used) >= 0)
                    repairable++;
                maps++;
            }
        }
    }
    CHECK(mbm_model_errors() == 0, "%d disagreements, last: %s", mbm_model_errors(),
          mbm_error_text());
    printf("  %d maps, %d repairable\n", maps, repairable);
}

int main(void)
{
    test_march_c_minus();
    test_timeline();
    test_backgrounds();
    test_address_orders();
    test_cfg_error();
    test_faulty_spares();
    test_parallel_repair();
    test_abort_restart();
    test_word_fails();
    test_detection();
    test_repair_delay();
    test_log_arbitration();
    test_abort_edges();
    test_abort_claims();
    test_reset();
    test_random_maps();
    printf("%d checks, %d failed\n", checks, failures);
    printf("%s\n", failures ? "FAIL" : "PASS");
    return failures ? 1 : 0;
}
