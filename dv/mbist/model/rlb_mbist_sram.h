/* SRAM BIST faulty memory model */
#ifndef RLB_MBIST_SRAM_H
#define RLB_MBIST_SRAM_H

#include <stdint.h>

#include "rlb_mbist_model.h"

#define MBM_MAX_FAULTS 64
#define MBM_WORD_CELLS 64
#define MBM_PIPE_DEPTH 4
#define MBM_HISTORY 4

/* Cell flags shared by both sides */
#define MBM_CELL_STUCK 0x01
#define MBM_CELL_STUCK_ONE 0x02
#define MBM_CELL_FAULT 0x04

typedef struct {
    int row_en;
    uint32_t row_addr[2];
    int io_en;
    uint32_t io_index[2];
} mbm_pins_t;

typedef struct {
    int kind;
    int victim_row, victim_col, victim_bit;
    int aggressor_row, aggressor_col, aggressor_bit;
    int value;
    int64_t param;
    int victim;    /* cell, or physical word of an address decoder fault */
    int aggressor;
} mbm_fault_t;

/* One copy of a memory with its port state */
typedef struct {
    uint8_t *cells;
    int64_t fault_time[MBM_MAX_FAULTS];
    int64_t pipe_due[MBM_PIPE_DEPTH];
    uint64_t pipe_data[MBM_PIPE_DEPTH];
    uint64_t rdata;
    int64_t hist_cycle[MBM_HISTORY];
    mbm_pins_t hist_pins[MBM_HISTORY];
    int hist_count;
    int64_t last_cycle;
} mbm_side_t;

typedef struct {
    int rows, col_mux, dw, sr, si, rl;
    int words, rb, cb, ib;
    int word_bits, phys_words;
    uint64_t dw_mask;
    uint8_t *flags;
    mbm_fault_t faults[MBM_MAX_FAULTS];
    int num_faults;
    mbm_side_t side[2];
} mbm_sram_t;

int mbm_sram_init(mbm_sram_t *mem, int rows, int col_mux, int data_width, int spare_rows,
                  int spare_ios, int read_latency);
void mbm_sram_free(mbm_sram_t *mem);
int mbm_sram_cell_ok(const mbm_sram_t *mem, int row, int col, int bit);
int mbm_sram_cell(const mbm_sram_t *mem, int row, int col, int bit);
int mbm_sram_get(const mbm_sram_t *mem, int side, int cell);
void mbm_sram_poke(mbm_sram_t *mem, int side, int cell, int value);
int mbm_sram_add_fault(mbm_sram_t *mem, const mbm_fault_t *fault);
void mbm_sram_clear_faults(mbm_sram_t *mem);
uint64_t mbm_sram_access(mbm_sram_t *mem, int side, int64_t cycle, int write, uint32_t addr,
                         uint64_t wdata, const mbm_pins_t *pins);
void mbm_sram_fill(mbm_sram_t *mem, uint32_t seed);
int mbm_sram_compare(const mbm_sram_t *mem);

#endif
