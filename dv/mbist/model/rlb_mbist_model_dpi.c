/* SRAM BIST reference model DPI-C layer */
#include "svdpi.h"

#include "rlb_mbist_model.h"

/* Build */
int mbm_dpi_build(int num_mems)
{
    return mbm_build(num_mems);
}

int mbm_dpi_mem(int m, int rows, int col_mux, int data_width, int spare_rows, int spare_ios,
                int read_latency)
{
    return mbm_mem(m, rows, col_mux, data_width, spare_rows, spare_ios, read_latency);
}

int mbm_dpi_max_rl(void)
{
    return mbm_max_rl();
}

int mbm_dpi_read_latency(int m)
{
    return mbm_read_latency(m);
}

int mbm_dpi_num_bit_bg(void)
{
    return mbm_num_bit_bg();
}

int mbm_dpi_background_reset(void)
{
    return (int)mbm_background_reset();
}

int mbm_dpi_algo_reset(int e)
{
    return (int)mbm_algo_reset(e);
}

/* Contents and faults */
void mbm_dpi_fill(int seed)
{
    mbm_fill((uint32_t)seed);
}

int mbm_dpi_fault(int m, int kind, int victim_row, int victim_col, int victim_bit, int aggressor_row,
                  int aggressor_col, int aggressor_bit, int value, long long param)
{
    return mbm_fault(m, kind, victim_row, victim_col, victim_bit, aggressor_row, aggressor_col,
                     aggressor_bit, value, (int64_t)param);
}

void mbm_dpi_clear_faults(int m)
{
    mbm_clear_faults(m);
}

int mbm_dpi_cell(int m, int side, int row, int col, int bit_index)
{
    return mbm_cell(m, side, row, col, bit_index);
}

void mbm_dpi_set_cell(int m, int side, int row, int col, int bit_index, int value)
{
    mbm_set_cell(m, side, row, col, bit_index, value);
}

int mbm_dpi_compare_sides(int m)
{
    return mbm_compare_sides(m);
}

/* DUT side */
long long mbm_dpi_dut_cycle(int m, long long cycle, int test_en, int ce, int we, int addr,
                            long long wdata, int row_en, int row_addr0, int row_addr1, int io_en,
                            int io_index0, int io_index1)
{
    return (long long)mbm_dut_cycle(m, (int64_t)cycle, test_en, ce, we, (uint32_t)addr,
                                    (uint64_t)wdata, row_en, (uint32_t)row_addr0,
                                    (uint32_t)row_addr1, io_en, (uint32_t)io_index0,
                                    (uint32_t)io_index1);
}

int mbm_dpi_dut_errors(void)
{
    return mbm_dut_errors();
}

/* Registers */
void mbm_dpi_set_cfg(int session_cfg, int background, int pause_cycles)
{
    mbm_set_cfg((uint32_t)session_cfg, (uint32_t)background, (uint32_t)pause_cycles);
}

void mbm_dpi_set_algo(int e, int word)
{
    mbm_set_algo(e, (uint32_t)word);
}

void mbm_dpi_set_repair(int m, int row0, int row1, int io)
{
    mbm_set_repair(m, (uint32_t)row0, (uint32_t)row1, (uint32_t)io);
}

int mbm_dpi_cfg_check(void)
{
    return (int)mbm_cfg_check();
}

/* Session prediction */
int mbm_dpi_predict(long long r_cycle, int from_sm, long long abort_q)
{
    return (int)mbm_predict((int64_t)r_cycle, from_sm, (int64_t)abort_q);
}

int mbm_dpi_reset_at(long long cycle)
{
    return mbm_reset_at((int64_t)cycle);
}

void mbm_dpi_note_sm_missed(long long request_cycle)
{
    mbm_note_sm_missed((int64_t)request_cycle);
}

/* Expected values per cycle */
int mbm_dpi_expect(int m, long long cycle, int *test_en, int *ce, int *we, int *addr,
                   long long *wdata, int *row_en, int *row_addr0, int *row_addr1, int *io_en,
                   int *io_index0, int *io_index1)
{
    uint32_t a, r0, r1, i0, i1;
    uint64_t w;
    int result = mbm_expect(m, (int64_t)cycle, test_en, ce, we, &a, &w, row_en, &r0, &r1, io_en,
                            &i0, &i1);

    *addr = (int)a;
    *wdata = (long long)w;
    *row_addr0 = (int)r0;
    *row_addr1 = (int)r1;
    *io_index0 = (int)i0;
    *io_index1 = (int)i1;
    return result;
}

long long mbm_dpi_expect_read(int m, long long cycle)
{
    return (long long)mbm_expect_read(m, (int64_t)cycle);
}

int mbm_dpi_expect_top(long long cycle, int *bist_active, int *done, int *pass, int *fail)
{
    return mbm_expect_top((int64_t)cycle, bist_active, done, pass, fail);
}

int mbm_dpi_status_at(long long cycle)
{
    return (int)mbm_status_at((int64_t)cycle);
}

int mbm_dpi_irq_events(long long cycle)
{
    return (int)mbm_irq_events((int64_t)cycle);
}

int mbm_dpi_mem_fails_at(int m, long long cycle)
{
    return (int)mbm_mem_fails_at(m, (int64_t)cycle);
}

int mbm_dpi_log_count_at(long long cycle)
{
    return mbm_log_count_at((int64_t)cycle);
}

int mbm_dpi_log_dropped_at(long long cycle)
{
    return (int)mbm_log_dropped_at((int64_t)cycle);
}

/* Session results */
long long mbm_dpi_begin_cycle(void)
{
    return (long long)mbm_begin_cycle();
}

long long mbm_dpi_end_cycle(void)
{
    return (long long)mbm_end_cycle();
}

int mbm_dpi_aborted(void)
{
    return mbm_aborted();
}

int mbm_dpi_pass(void)
{
    return mbm_pass();
}

int mbm_dpi_fail(void)
{
    return mbm_fail();
}

int mbm_dpi_status(void)
{
    return (int)mbm_status();
}

int mbm_dpi_cfg_error(void)
{
    return (int)mbm_cfg_error();
}

int mbm_dpi_mem_status(int m)
{
    return (int)mbm_mem_status(m);
}

int mbm_dpi_mem_fails(int m)
{
    return (int)mbm_mem_fails(m);
}

int mbm_dpi_log_count(void)
{
    return mbm_log_count();
}

int mbm_dpi_log_entry(int i, int *head0, int *head1, int *mask_lo, int *mask_hi)
{
    uint32_t h0, h1, lo, hi;
    int result = mbm_log_entry(i, &h0, &h1, &lo, &hi);

    *head0 = (int)h0;
    *head1 = (int)h1;
    *mask_lo = (int)lo;
    *mask_hi = (int)hi;
    return result;
}

int mbm_dpi_log_dropped(void)
{
    return (int)mbm_log_dropped();
}

int mbm_dpi_repair_word(int m, int k)
{
    return (int)mbm_repair_word(m, k);
}

/* Passes and fail events */
int mbm_dpi_pass_count(void)
{
    return mbm_pass_count();
}

int mbm_dpi_pass_info(int i, long long *first_cycle, long long *first_slot, long long *last_slot,
                      long long *slots, int *mems, int *kind, int *round)
{
    int64_t p, first, last, count;
    int result = mbm_pass_info(i, &p, &first, &last, &count, mems, kind, round);

    *first_cycle = (long long)p;
    *first_slot = (long long)first;
    *last_slot = (long long)last;
    *slots = (long long)count;
    return result;
}

int mbm_dpi_event_count(void)
{
    return mbm_event_count();
}

int mbm_dpi_event(int i, long long *cycle, int *m, long long *mask, int *row, int *col, int *tags,
                  int *logged)
{
    int64_t c;
    uint64_t bits;
    uint32_t t;
    int result = mbm_event(i, &c, m, &bits, row, col, &t, logged);

    *cycle = (long long)c;
    *mask = (long long)bits;
    *tags = (int)t;
    return result;
}

/* Repair analysis and the independent search */
void mbm_dpi_fails_clear(void)
{
    mbm_fails_clear();
}

void mbm_dpi_fails_add(int row, long long mask)
{
    mbm_fails_add(row, (uint64_t)mask);
}

int mbm_dpi_analyze_map(int spare_rows, int spare_ios, int good_rows, int good_ios, int *rows_used,
                        int *ios_used)
{
    return mbm_analyze_map(spare_rows, spare_ios, good_rows, good_ios, rows_used, ios_used);
}

int mbm_dpi_search_map(int good_rows, int good_ios)
{
    return mbm_search_map(good_rows, good_ios);
}

/* Model errors */
int mbm_dpi_model_errors(void)
{
    return mbm_model_errors();
}

const char *mbm_dpi_error_text(void)
{
    return mbm_error_text();
}
