/* Rancocas SRAM BIST reference model */
#ifndef RLB_MBIST_MODEL_H
#define RLB_MBIST_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Build limits */
#define MBM_MAX_MEMS 8
#define MBM_MAX_ROWS 4096
#define MBM_MAX_SPARES 2
#define MBM_ALGO_ENTRIES 16
#define MBM_LOG_ENTRIES 16
#define MBM_NUM_BACKGROUNDS 10

/* Model sides of a memory */
#define MBM_SIDE_DUT 0
#define MBM_SIDE_MODEL 1

/*
 * Fault kinds. A cell is (row, column, bit) of the physical array: rows at or
 * above ROWS are spare rows and bits at or above DW are spare IOs. Coupling
 * faults take the aggressor cell, and param is the aggressor transition
 * (0 rising, 1 falling) or, for state coupling, the aggressor state. Address
 * decoder faults use row and column only.
 */
#define MBM_FAULT_STUCK 0       /* victim always holds value */
#define MBM_FAULT_TRANSITION 1  /* victim cannot change to value */
#define MBM_FAULT_AD_NONE 2     /* victim word reaches no cell, reads all value */
#define MBM_FAULT_AD_ALSO 3     /* aggressor word also reaches victim word, reads AND (value 0) or OR (1) */
#define MBM_FAULT_AD_SHARE 4    /* victim word reaches the aggressor word instead of its own */
#define MBM_FAULT_INVERSION 5   /* aggressor transition param inverts the victim */
#define MBM_FAULT_IDEMPOTENT 6  /* aggressor transition param sets the victim to value */
#define MBM_FAULT_STATE 7       /* victim held at value while the aggressor holds param */
#define MBM_FAULT_READ_DISTURB 8 /* read of the victim sets it to value; returns the old value if param is 1 */
#define MBM_FAULT_RETENTION 9   /* victim falls to value after param idle cycles since its last write */
#define MBM_NUM_FAULT_KINDS 10

/* Pass kinds */
#define MBM_PASS_GO_NO_GO 0
#define MBM_PASS_ANALYSIS 1
#define MBM_PASS_RETEST 2

/* Final states as MEM_STATUS shows them */
#define MBM_STATE_NOT_TESTED 0
#define MBM_STATE_CLEAN 1
#define MBM_STATE_REPAIRED 2
#define MBM_STATE_UNREPAIRABLE 3
#define MBM_STATE_RETEST_FAILED 4
#define MBM_STATE_FAILED 5

/* CFG_ERROR bits */
#define MBM_CFG_MEM_SELECT (1u << 0)
#define MBM_CFG_ALGO_LENGTH (1u << 1)
#define MBM_CFG_BACKGROUND (1u << 2)
#define MBM_CFG_PAUSE (1u << 3)
#define MBM_CFG_NO_READ (1u << 4)

/* STATUS bits */
#define MBM_STATUS_BUSY (1u << 0)
#define MBM_STATUS_DONE (1u << 1)
#define MBM_STATUS_PASS (1u << 2)
#define MBM_STATUS_FAIL (1u << 3)
#define MBM_STATUS_ABORTED (1u << 4)
#define MBM_STATUS_CFG_ERR (1u << 5)
#define MBM_STATUS_SM_SESSION (1u << 6)
#define MBM_STATUS_SM_MISSED (1u << 7)

/* IRQ_STATUS bits */
#define MBM_IRQ_DONE (1u << 0)
#define MBM_IRQ_FAIL (1u << 1)
#define MBM_IRQ_ABORT (1u << 2)
#define MBM_IRQ_CFG_ERR (1u << 3)
#define MBM_IRQ_START_IGNORED (1u << 4)
#define MBM_IRQ_LOG_DROP (1u << 5)

/* Reset values */
#define MBM_SESSION_CFG_RESET(num_mems) ((6u << 16) | ((1u << (num_mems)) - 1u))
uint32_t mbm_background_reset(void);           /* BACKGROUND after rst_n for the build */
uint32_t mbm_algo_reset(int e);                 /* ALGO[e] after rst_n (March C-) */

/* Build */
int mbm_build(int num_mems);                    /* new build, registers at reset, no memories; 0 or -1 */
int mbm_mem(int m, int rows, int col_mux, int data_width, int spare_rows, int spare_ios,
            int read_latency);                  /* describe memory m, both sides zero, no faults; 0 or -1 */
int mbm_num_mems(void);                         /* NUM_MEMS */
int mbm_max_rl(void);                           /* MAX_RL */
int mbm_read_latency(int m);                    /* RL of memory m */
int mbm_num_bit_bg(void);                       /* NUM_BIT_BG */
int mbm_row_width(void);                        /* ROW_WIDTH */
int mbm_addr_width(void);                       /* ADDR_WIDTH */
int mbm_data_width(void);                       /* DATA_WIDTH */
int mbm_io_width(void);                         /* IO_WIDTH */

/* Contents and faults, both sides alike */
void mbm_fill(uint32_t seed);                   /* same pseudo-random cells on both sides, write times 0 */
int mbm_fault(int m, int kind, int victim_row, int victim_col, int victim_bit, int aggressor_row,
              int aggressor_col, int aggressor_bit, int value, int64_t param); /* fault index or -1 */
void mbm_clear_faults(int m);                   /* remove every fault of memory m */
int mbm_cell(int m, int side, int row, int col, int bit); /* stored cell value (stuck cells show the stuck value) */
void mbm_set_cell(int m, int side, int row, int col, int bit, int value); /* poke one cell */
int mbm_compare_sides(int m);                   /* cells that differ between the two sides */

/* DUT side: pins of memory m in one cycle, returns mem_rdata in that cycle */
uint64_t mbm_dut_cycle(int m, int64_t cycle, int test_en, int ce, int we, uint32_t addr, uint64_t wdata,
                       int row_en, uint32_t row_addr0, uint32_t row_addr1, int io_en, uint32_t io_index0,
                       uint32_t io_index1);
int mbm_dut_errors(void);                       /* DUT-side accesses outside the memory or out of order */

/* Register values as software wrote them, APB words */
void mbm_set_cfg(uint32_t session_cfg, uint32_t background, uint32_t pause_cycles); /* after every mbm_mem */
void mbm_set_algo(int e, uint32_t word);        /* ALGO[e] */
void mbm_set_repair(int m, uint32_t row0, uint32_t row1, uint32_t io); /* repair registers of memory m */
uint32_t mbm_cfg_check(void);                   /* CFG_ERROR that the current registers would give */

/* Session prediction */
uint32_t mbm_predict(int64_t r_cycle, int from_sm, int64_t abort_q); /* once per session, drives the model side; CFG_ERROR */
int mbm_reset_at(int64_t cycle);                /* rst_n low in this cycle of the session: replay up to it, no results; 0 or -1 */
void mbm_note_sm_missed(int64_t request_cycle); /* sm_start of this request cycle ignored, busy or lost to an abort */

/* Expected pins of memory m in a cycle at or after R; 0, or -1 before R or without a session */
int mbm_expect(int m, int64_t cycle, int *test_en, int *ce, int *we, uint32_t *addr, uint64_t *wdata,
               int *row_en, uint32_t *row_addr0, uint32_t *row_addr1, int *io_en, uint32_t *io_index0,
               uint32_t *io_index1);
uint64_t mbm_expect_read(int m, int64_t cycle);  /* word that a read issued in this cycle must return, 0 without one */
int mbm_expect_top(int64_t cycle, int *bist_active, int *done, int *pass, int *fail); /* block ports in a cycle */
uint32_t mbm_status_at(int64_t cycle);          /* STATUS in a cycle at or after R + 2 */
uint32_t mbm_irq_events(int64_t cycle);         /* IRQ_STATUS bits whose event becomes visible in this cycle */
uint32_t mbm_mem_fails_at(int m, int64_t cycle); /* MEM_FAILS[m] in a cycle */
int mbm_log_count_at(int64_t cycle);            /* LOG_COUNT in a cycle, no pops */
uint32_t mbm_log_dropped_at(int64_t cycle);     /* LOG_DROPPED in a cycle */

/* Session results */
int64_t mbm_begin_cycle(void);                  /* B */
int64_t mbm_end_cycle(void);                    /* E, or Q + 3 + MAX_RL after an abort */
int mbm_aborted(void);                          /* the abort acted */
int mbm_pass(void);                             /* pass port after the session */
int mbm_fail(void);                             /* fail port after the session */
uint32_t mbm_status(void);                      /* STATUS after the session */
uint32_t mbm_cfg_error(void);                   /* CFG_ERROR after the session */
uint32_t mbm_mem_status(int m);                 /* MEM_STATUS[m] after the session */
uint32_t mbm_mem_fails(int m);                  /* MEM_FAILS[m] after the session */
int mbm_log_count(void);                        /* LOG_COUNT after the session */
int mbm_log_entry(int i, uint32_t *head0, uint32_t *head1, uint32_t *mask_lo, uint32_t *mask_hi); /* entry i, 0 the head */
uint32_t mbm_log_dropped(void);                 /* LOG_DROPPED after the session */
uint32_t mbm_repair_word(int m, int k);         /* REPAIR_ROW[m][0], REPAIR_ROW[m][1], REPAIR_IO[m] for k 0, 1, 2 */

/* Passes of the session */
int mbm_pass_count(void);                       /* passes that ran or started */
int mbm_pass_info(int i, int64_t *first_cycle, int64_t *first_slot, int64_t *last_slot, int64_t *slots,
                  int *mems, int *kind, int *round); /* P, P + 2, Z, SLOTS, memory bits, kind, round */

/* Fail events of the session, in read order */
int mbm_event_count(void);                      /* fail events that count */
int mbm_event(int i, int64_t *cycle, int *m, uint64_t *mask, int *row, int *col, uint32_t *tags,
              int *logged);                     /* read cycle, memory, mask, place, LOG_HEAD0 tags, taken */

/* Repair analysis and the independent search */
void mbm_fails_clear(void);                     /* empty the fail map */
void mbm_fails_add(int row, uint64_t mask);     /* add a fail event in read order */
int mbm_analyze_map(int spare_rows, int spare_ios, int good_rows, int good_ios, int *rows_used,
                    int *ios_used);             /* analyzers over the map: spares of the solution or -1 */
int mbm_search_map(int good_rows, int good_ios); /* fewest spares that repair the map, or -1 */

/* Model errors */
int mbm_model_errors(void);                     /* analysis disagreements and other model faults */
const char *mbm_error_text(void);               /* last model error */

#ifdef __cplusplus
}
#endif

#endif
