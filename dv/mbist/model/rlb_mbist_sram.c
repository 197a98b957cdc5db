/* SRAM BIST faulty memory model */
#include <stdlib.h>
#include <string.h>

#include "rlb_mbist_sram.h"

static int ceil_log2(int v)
{
    int bits = 0;

    while ((1 << bits) < v)
        bits++;
    return bits;
}

int mbm_sram_init(mbm_sram_t *mem, int rows, int col_mux, int data_width, int spare_rows,
                  int spare_ios, int read_latency)
{
    size_t cells;

    mbm_sram_free(mem);
    mem->rows = rows;
    mem->col_mux = col_mux;
    mem->dw = data_width;
    mem->sr = spare_rows;
    mem->si = spare_ios;
    mem->rl = read_latency;
    mem->words = rows * col_mux;
    mem->rb = ceil_log2(rows);
    mem->cb = ceil_log2(col_mux);
    mem->ib = ceil_log2(data_width);
    mem->word_bits = data_width + spare_ios;
    mem->phys_words = (rows + spare_rows) * col_mux;
    mem->dw_mask = data_width == 64 ? ~0ull : (1ull << data_width) - 1;
    cells = (size_t)mem->phys_words * mem->word_bits;
    mem->flags = calloc(cells, 1);
    for (int s = 0; s < 2; s++) {
        mem->side[s].cells = calloc(cells, 1);
        mem->side[s].hist_count = 0;
        mem->side[s].rdata = 0;
        mem->side[s].last_cycle = INT64_MIN;
        for (int p = 0; p < MBM_PIPE_DEPTH; p++)
            mem->side[s].pipe_due[p] = -1;
    }
    return (mem->flags && mem->side[0].cells && mem->side[1].cells) ? 0 : -1;
}

void mbm_sram_free(mbm_sram_t *mem)
{
    free(mem->flags);
    free(mem->side[0].cells);
    free(mem->side[1].cells);
    memset(mem, 0, sizeof(*mem));
}

static int cell_index(const mbm_sram_t *mem, int row, int col, int bit)
{
    return (row * mem->col_mux + col) * mem->word_bits + bit;
}

int mbm_sram_cell_ok(const mbm_sram_t *mem, int row, int col, int bit)
{
    return row >= 0 && row < mem->rows + mem->sr && col >= 0 && col < mem->col_mux && bit >= 0 &&
           bit < mem->word_bits;
}

/* Stored value, with a stuck cell showing its stuck value */
int mbm_sram_get(const mbm_sram_t *mem, int side, int cell)
{
    uint8_t flags = mem->flags[cell];

    if (flags & MBM_CELL_STUCK)
        return (flags & MBM_CELL_STUCK_ONE) ? 1 : 0;
    return mem->side[side].cells[cell];
}

void mbm_sram_poke(mbm_sram_t *mem, int side, int cell, int value)
{
    mem->side[side].cells[cell] = (uint8_t)(value & 1);
}

int mbm_sram_add_fault(mbm_sram_t *mem, const mbm_fault_t *fault)
{
    mbm_fault_t f = *fault;

    if (mem->num_faults >= MBM_MAX_FAULTS || f.kind < 0 || f.kind >= MBM_NUM_FAULT_KINDS)
        return -1;
    if (f.kind == MBM_FAULT_AD_NONE || f.kind == MBM_FAULT_AD_ALSO ||
        f.kind == MBM_FAULT_AD_SHARE) {
        if (!mbm_sram_cell_ok(mem, f.victim_row, f.victim_col, 0))
            return -1;
        f.victim = f.victim_row * mem->col_mux + f.victim_col;
        if (f.kind != MBM_FAULT_AD_NONE) {
            if (!mbm_sram_cell_ok(mem, f.aggressor_row, f.aggressor_col, 0))
                return -1;
            f.aggressor = f.aggressor_row * mem->col_mux + f.aggressor_col;
        }
    } else {
        if (!mbm_sram_cell_ok(mem, f.victim_row, f.victim_col, f.victim_bit))
            return -1;
        f.victim = cell_index(mem, f.victim_row, f.victim_col, f.victim_bit);
        if (f.kind == MBM_FAULT_INVERSION || f.kind == MBM_FAULT_IDEMPOTENT ||
            f.kind == MBM_FAULT_STATE) {
            if (!mbm_sram_cell_ok(mem, f.aggressor_row, f.aggressor_col, f.aggressor_bit))
                return -1;
            f.aggressor = cell_index(mem, f.aggressor_row, f.aggressor_col, f.aggressor_bit);
            if (f.aggressor == f.victim)
                return -1;
            mem->flags[f.aggressor] |= MBM_CELL_FAULT;
        }
        if (f.kind == MBM_FAULT_STUCK)
            mem->flags[f.victim] |= MBM_CELL_STUCK | (f.value ? MBM_CELL_STUCK_ONE : 0);
        else
            mem->flags[f.victim] |= MBM_CELL_FAULT;
    }
    f.value &= 1;
    mem->side[0].fault_time[mem->num_faults] = 0;
    mem->side[1].fault_time[mem->num_faults] = 0;
    mem->faults[mem->num_faults] = f;
    return mem->num_faults++;
}

void mbm_sram_clear_faults(mbm_sram_t *mem)
{
    size_t cells = (size_t)mem->phys_words * mem->word_bits;

    mem->num_faults = 0;
    memset(mem->flags, 0, cells);
}

/*
 * Cell changes of one access. Coupling acts once on the changes of the access
 * itself and a victim change does not couple further, so that a ring of
 * coupling faults cannot loop.
 */
typedef struct {
    int count;
    int cell[MBM_WORD_CELLS * 3];
    uint8_t old[MBM_WORD_CELLS * 3];
} changes_t;

/* Store one cell, honouring stuck and transition faults */
static void store_cell(mbm_sram_t *mem, int side, int cell, int value, changes_t *changes)
{
    uint8_t *cells = mem->side[side].cells;
    int old;

    if (mem->flags[cell] & MBM_CELL_STUCK)
        return;
    old = cells[cell];
    if (old == value)
        return;
    if (mem->flags[cell] & MBM_CELL_FAULT) {
        for (int n = 0; n < mem->num_faults; n++) {
            const mbm_fault_t *f = &mem->faults[n];

            if (f->kind == MBM_FAULT_TRANSITION && f->victim == cell && f->value == value)
                return;
        }
    }
    cells[cell] = (uint8_t)value;
    if (changes && changes->count < MBM_WORD_CELLS * 3) {
        changes->cell[changes->count] = cell;
        changes->old[changes->count++] = (uint8_t)old;
    }
}

/* Apply coupling to the victims of the changes of one access */
static void apply_coupling(mbm_sram_t *mem, int side, const changes_t *changes)
{
    for (int n = 0; n < mem->num_faults; n++) {
        const mbm_fault_t *f = &mem->faults[n];

        if (f->kind == MBM_FAULT_INVERSION || f->kind == MBM_FAULT_IDEMPOTENT) {
            for (int c = 0; c < changes->count; c++) {
                int rose = changes->old[c] == 0;

                if (changes->cell[c] != f->aggressor || rose != (f->param == 0))
                    continue;
                if (f->kind == MBM_FAULT_INVERSION)
                    store_cell(mem, side, f->victim, !mbm_sram_get(mem, side, f->victim), NULL);
                else
                    store_cell(mem, side, f->victim, f->value, NULL);
            }
        }
    }

    /* Hold state-coupled victims after every change */
    for (int n = 0; n < mem->num_faults; n++) {
        const mbm_fault_t *f = &mem->faults[n];

        if (f->kind == MBM_FAULT_STATE &&
            mbm_sram_get(mem, side, f->aggressor) == (int)(f->param & 1))
            store_cell(mem, side, f->victim, f->value, NULL);
    }
}

/* Read one cell: retention decay first, then read disturb */
static int read_cell(mbm_sram_t *mem, int side, int cell, int64_t cycle, changes_t *changes)
{
    int value = mbm_sram_get(mem, side, cell);
    int result = value;

    if (!(mem->flags[cell] & MBM_CELL_FAULT))
        return value;
    for (int n = 0; n < mem->num_faults; n++) {
        const mbm_fault_t *f = &mem->faults[n];

        if (f->kind == MBM_FAULT_RETENTION && f->victim == cell && value != f->value &&
            cycle - mem->side[side].fault_time[n] > f->param) {
            store_cell(mem, side, cell, f->value, changes);
            value = result = mbm_sram_get(mem, side, cell);
        }
    }
    for (int n = 0; n < mem->num_faults; n++) {
        const mbm_fault_t *f = &mem->faults[n];

        if (f->kind == MBM_FAULT_READ_DISTURB && f->victim == cell && value != f->value) {
            store_cell(mem, side, cell, f->value, changes);
            result = f->param ? value : mbm_sram_get(mem, side, cell);
            value = mbm_sram_get(mem, side, cell);
        }
    }
    return result;
}

/* Note the write time of retention victims */
static void note_write(mbm_sram_t *mem, int side, int cell, int64_t cycle)
{
    for (int n = 0; n < mem->num_faults; n++) {
        const mbm_fault_t *f = &mem->faults[n];

        if (f->kind == MBM_FAULT_RETENTION && f->victim == cell)
            mem->side[side].fault_time[n] = cycle;
    }
}

static void write_word(mbm_sram_t *mem, int side, int word, const int *bit_map, uint64_t data,
                       int64_t cycle, changes_t *changes)
{
    for (int i = 0; i < mem->dw; i++) {
        int cell = word * mem->word_bits + bit_map[i];

        if (mem->flags[cell] & MBM_CELL_FAULT)
            note_write(mem, side, cell, cycle);
        store_cell(mem, side, cell, (int)((data >> i) & 1), changes);
    }
}

static uint64_t read_word(mbm_sram_t *mem, int side, int word, const int *bit_map, int64_t cycle,
                          changes_t *changes)
{
    uint64_t data = 0;

    for (int i = 0; i < mem->dw; i++) {
        int cell = word * mem->word_bits + bit_map[i];

        data |= (uint64_t)read_cell(mem, side, cell, cycle, changes) << i;
    }
    return data;
}

uint64_t mbm_sram_access(mbm_sram_t *mem, int side, int64_t cycle, int write, uint32_t addr,
                         uint64_t wdata, const mbm_pins_t *pins)
{
    int bit_map[64];
    int row = (int)(addr / (uint32_t)mem->col_mux);
    int col = (int)(addr % (uint32_t)mem->col_mux);
    int prow = row;
    int word;
    uint64_t data;
    changes_t changes;

    changes.count = 0;

    /* Map the row and the bits through the repair */
    for (int s = 0; s < mem->sr; s++) {
        if (((pins->row_en >> s) & 1) && pins->row_addr[s] == (uint32_t)row) {
            prow = mem->rows + s;
            break;
        }
    }
    for (int i = 0; i < mem->dw; i++) {
        bit_map[i] = i;
        for (int s = 0; s < mem->si; s++) {
            if (((pins->io_en >> s) & 1) && pins->io_index[s] == (uint32_t)i) {
                bit_map[i] = mem->dw + s;
                break;
            }
        }
    }
    word = prow * mem->col_mux + col;

    /* Apply the address decoder faults of the physical word */
    for (int n = 0; n < mem->num_faults; n++) {
        const mbm_fault_t *f = &mem->faults[n];

        if (f->kind == MBM_FAULT_AD_NONE && f->victim == word)
            return write ? 0 : (f->value ? mem->dw_mask : 0);
    }
    for (int n = 0; n < mem->num_faults; n++) {
        const mbm_fault_t *f = &mem->faults[n];

        if (f->kind == MBM_FAULT_AD_SHARE && f->victim == word) {
            word = f->aggressor;
            break;
        }
    }

    /* Access the word and every word that its decoder also reaches */
    if (write) {
        write_word(mem, side, word, bit_map, wdata, cycle, &changes);
        for (int n = 0; n < mem->num_faults; n++) {
            const mbm_fault_t *f = &mem->faults[n];

            if (f->kind == MBM_FAULT_AD_ALSO && f->aggressor == word)
                write_word(mem, side, f->victim, bit_map, wdata, cycle, &changes);
        }
        data = 0;
    } else {
        data = read_word(mem, side, word, bit_map, cycle, &changes);
        for (int n = 0; n < mem->num_faults; n++) {
            const mbm_fault_t *f = &mem->faults[n];
            uint64_t other;

            if (f->kind != MBM_FAULT_AD_ALSO || f->aggressor != word)
                continue;
            other = read_word(mem, side, f->victim, bit_map, cycle, &changes);
            data = f->value ? (data | other) : (data & other);
        }
    }
    if (changes.count)
        apply_coupling(mem, side, &changes);
    return data;
}

void mbm_sram_fill(mbm_sram_t *mem, uint32_t seed)
{
    size_t cells = (size_t)mem->phys_words * mem->word_bits;
    uint64_t state = ((uint64_t)seed << 1) | 1;

    /* Draw each cell from a xorshift sequence shared by both sides */
    for (size_t c = 0; c < cells; c++) {
        uint8_t value;

        state ^= state << 13;
        state ^= state >> 7;
        state ^= state << 17;
        value = (uint8_t)((state >> 32) & 1);
        mem->side[0].cells[c] = value;
        mem->side[1].cells[c] = value;
    }
    for (int n = 0; n < mem->num_faults; n++) {
        mem->side[0].fault_time[n] = 0;
        mem->side[1].fault_time[n] = 0;
    }

    /* Settle the state-coupled victims */
    for (int s = 0; s < 2; s++) {
        changes_t none;

        none.count = 0;
        apply_coupling(mem, s, &none);
    }
}

int mbm_sram_compare(const mbm_sram_t *mem)
{
    size_t cells = (size_t)mem->phys_words * mem->word_bits;
    int differ = 0;

    for (size_t c = 0; c < cells; c++) {
        if (mbm_sram_get(mem, 0, (int)c) != mbm_sram_get(mem, 1, (int)c))
            differ++;
    }
    return differ;
}

int mbm_sram_cell(const mbm_sram_t *mem, int row, int col, int bit)
{
    return cell_index(mem, row, col, bit);
}
