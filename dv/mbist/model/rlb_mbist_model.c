/* SRAM BIST session predictor */
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "rlb_mbist_model.h"
#include "rlb_mbist_repair.h"
#include "rlb_mbist_sram.h"

#define MAX_PASSES 128
#define MAX_NOTES 64
#define NO_LIMIT INT64_MAX

typedef struct {
    int64_t first;
    int64_t last;
    int64_t next;
    int64_t slots;
    int64_t background_slots;
    int64_t element_start[MBM_ALGO_ENTRIES + 1];
    int64_t wmax;
    int mems;
    int kind;
    int round;
    mbm_pins_t pins[MBM_MAX_MEMS];
} pass_t;

typedef struct {
    int64_t cycle;
    int64_t visible;
    uint64_t mask;
    int m;
    int row;
    int col;
    uint32_t tags;
    int pass;
    int logged;
} event_t;

/* Slot of a pass decoded into background, element, step and operation */
typedef struct {
    int background;
    int element;
    int64_t step;
    int op;
    int pause;
} slot_t;

static struct {
    int num_mems;
    mbm_sram_t mem[MBM_MAX_MEMS];

    /* Registers as written */
    uint32_t session_cfg;
    uint32_t background;
    uint32_t pause_cycles;
    uint32_t algo[MBM_ALGO_ENTRIES];
    uint32_t repair[MBM_MAX_MEMS][3];

    /* Shadow of the session */
    int have_session;
    int64_t r;
    int from_sm;
    int64_t q;
    int accepted;
    int completed;
    int aborted;
    int early_abort;
    int early_mems;
    uint32_t cfg_error;
    int64_t b;
    int64_t e;
    int64_t abort_end;
    int mem_select;
    int analysis;
    int serial;
    int fast_row;
    int algo_length;
    int backgrounds[MBM_NUM_BACKGROUNDS];
    int num_backgrounds;
    uint32_t pause;
    uint32_t elements[MBM_ALGO_ENTRIES];
    uint32_t repair_before[MBM_MAX_MEMS][3];
    uint32_t repair_after[MBM_MAX_MEMS][3];

    /* Model side at the start, kept to replay the session up to an rst_n */
    int64_t reset_cycle;
    int64_t abort_request;
    uint8_t *snapshot[MBM_MAX_MEMS];
    int64_t snapshot_time[MBM_MAX_MEMS][MBM_MAX_FAULTS];

    /* Passes, events and results */
    pass_t passes[MAX_PASSES];
    int num_passes;
    event_t *events;
    int num_events;
    int event_capacity;
    int state[MBM_MAX_MEMS];
    int bad_rows[MBM_MAX_MEMS];
    int bad_ios[MBM_MAX_MEMS];
    int rows_used[MBM_MAX_MEMS];
    int ios_used[MBM_MAX_MEMS];
    uint32_t fails[MBM_MAX_MEMS];
    int log[MBM_LOG_ENTRIES];
    int log_count;
    uint32_t dropped;
    int64_t missed[MAX_NOTES];
    int num_missed;

    /* Fail map of the analysis calls */
    mbm_fail_t *map;
    int map_count;
    int map_capacity;

    int errors;
    int dut_errors;
    char error_text[256];
} g;

static void model_error(const char *format, ...)
{
    va_list args;

    g.errors++;
    va_start(args, format);
    vsnprintf(g.error_text, sizeof(g.error_text), format, args);
    va_end(args);
    fprintf(stderr, "mbist model error: %s\n", g.error_text);
}

static int ceil_log2(int v)
{
    int bits = 0;

    while ((1 << bits) < v)
        bits++;
    return bits;
}

static int valid_mem(int m)
{
    return m >= 0 && m < g.num_mems && g.mem[m].flags != NULL;
}

/* Build constants */
int mbm_num_mems(void)
{
    return g.num_mems;
}

int mbm_max_rl(void)
{
    int result = 1;

    for (int m = 0; m < g.num_mems; m++) {
        if (g.mem[m].rl > result)
            result = g.mem[m].rl;
    }
    return result;
}

int mbm_read_latency(int m)
{
    return valid_mem(m) ? g.mem[m].rl : 0;
}

int mbm_data_width(void)
{
    int result = 4;

    for (int m = 0; m < g.num_mems; m++) {
        if (g.mem[m].dw > result)
            result = g.mem[m].dw;
    }
    return result;
}

int mbm_num_bit_bg(void)
{
    return ceil_log2(mbm_data_width());
}

int mbm_io_width(void)
{
    int bits = ceil_log2(mbm_data_width());

    return bits < 1 ? 1 : bits;
}

int mbm_row_width(void)
{
    int result = 1;

    for (int m = 0; m < g.num_mems; m++) {
        if (g.mem[m].rb > result)
            result = g.mem[m].rb;
    }
    return result;
}

int mbm_addr_width(void)
{
    int result = 1;

    for (int m = 0; m < g.num_mems; m++) {
        if (g.mem[m].rb + g.mem[m].cb > result)
            result = g.mem[m].rb + g.mem[m].cb;
    }
    return result;
}

uint32_t mbm_background_reset(void)
{
    return 1u | (((1u << mbm_num_bit_bg()) - 1u) << 8);
}

uint32_t mbm_algo_reset(int e)
{
    static const uint32_t march_c_minus[6] = {0x00010000u, 0x000C0004u, 0x00060004u,
                                              0x000C0006u, 0x00060006u, 0x00000000u};

    return (e >= 0 && e < 6) ? march_c_minus[e] : 0;
}

int mbm_build(int num_mems)
{
    for (int m = 0; m < MBM_MAX_MEMS; m++) {
        mbm_sram_free(&g.mem[m]);
        free(g.snapshot[m]);
    }
    free(g.events);
    free(g.map);
    memset(&g, 0, sizeof(g));
    if (num_mems < 1 || num_mems > MBM_MAX_MEMS)
        return -1;
    g.num_mems = num_mems;
    g.session_cfg = MBM_SESSION_CFG_RESET(num_mems);
    for (int e = 0; e < MBM_ALGO_ENTRIES; e++)
        g.algo[e] = mbm_algo_reset(e);
    return 0;
}

int mbm_mem(int m, int rows, int col_mux, int data_width, int spare_rows, int spare_ios,
            int read_latency)
{
    if (m < 0 || m >= g.num_mems || rows < 2 || rows > MBM_MAX_ROWS ||
        (col_mux != 1 && col_mux != 2 && col_mux != 4 && col_mux != 8) || data_width < 4 ||
        data_width > 64 || spare_rows < 0 || spare_rows > 2 || spare_ios < 0 || spare_ios > 2 ||
        read_latency < 1 || read_latency > 2)
        return -1;
    if (mbm_sram_init(&g.mem[m], rows, col_mux, data_width, spare_rows, spare_ios, read_latency))
        return -1;
    memset(g.repair[m], 0, sizeof(g.repair[m]));

    /* Background reset follows the widest memory of the build */
    g.background = mbm_background_reset();
    return 0;
}

/* Contents and faults */
void mbm_fill(uint32_t seed)
{
    for (int m = 0; m < g.num_mems; m++) {
        if (valid_mem(m))
            mbm_sram_fill(&g.mem[m], seed * 8u + (uint32_t)m);
    }
}

int mbm_fault(int m, int kind, int victim_row, int victim_col, int victim_bit, int aggressor_row,
              int aggressor_col, int aggressor_bit, int value, int64_t param)
{
    mbm_fault_t f;

    if (!valid_mem(m))
        return -1;
    memset(&f, 0, sizeof(f));
    f.kind = kind;
    f.victim_row = victim_row;
    f.victim_col = victim_col;
    f.victim_bit = victim_bit;
    f.aggressor_row = aggressor_row;
    f.aggressor_col = aggressor_col;
    f.aggressor_bit = aggressor_bit;
    f.value = value;
    f.param = param;
    return mbm_sram_add_fault(&g.mem[m], &f);
}

void mbm_clear_faults(int m)
{
    if (valid_mem(m))
        mbm_sram_clear_faults(&g.mem[m]);
}

int mbm_cell(int m, int side, int row, int col, int bit)
{
    if (!valid_mem(m) || side < 0 || side > 1 || !mbm_sram_cell_ok(&g.mem[m], row, col, bit))
        return -1;
    return mbm_sram_get(&g.mem[m], side, mbm_sram_cell(&g.mem[m], row, col, bit));
}

void mbm_set_cell(int m, int side, int row, int col, int bit, int value)
{
    if (!valid_mem(m) || side < 0 || side > 1 || !mbm_sram_cell_ok(&g.mem[m], row, col, bit))
        return;
    mbm_sram_poke(&g.mem[m], side, mbm_sram_cell(&g.mem[m], row, col, bit), value);
}

int mbm_compare_sides(int m)
{
    return valid_mem(m) ? mbm_sram_compare(&g.mem[m]) : -1;
}

/* DUT side */
uint64_t mbm_dut_cycle(int m, int64_t cycle, int test_en, int ce, int we, uint32_t addr,
                       uint64_t wdata, int row_en, uint32_t row_addr0, uint32_t row_addr1, int io_en,
                       uint32_t io_index0, uint32_t io_index1)
{
    mbm_sram_t *mem;
    mbm_side_t *side;
    mbm_pins_t now;
    const mbm_pins_t *applied = NULL;
    uint64_t rdata;

    if (!valid_mem(m)) {
        g.dut_errors++;
        return 0;
    }
    mem = &g.mem[m];
    side = &mem->side[MBM_SIDE_DUT];
    if (cycle <= side->last_cycle)
        g.dut_errors++;
    side->last_cycle = cycle;

    /* Keep the pins of the last cycles */
    now.row_en = row_en & 3;
    now.row_addr[0] = row_addr0;
    now.row_addr[1] = row_addr1;
    now.io_en = io_en & 3;
    now.io_index[0] = io_index0;
    now.io_index[1] = io_index1;
    memmove(&side->hist_cycle[1], &side->hist_cycle[0], sizeof(int64_t) * (MBM_HISTORY - 1));
    memmove(&side->hist_pins[1], &side->hist_pins[0], sizeof(mbm_pins_t) * (MBM_HISTORY - 1));
    side->hist_cycle[0] = cycle;
    side->hist_pins[0] = now;
    if (side->hist_count < MBM_HISTORY)
        side->hist_count++;

    /* Apply the pins of two cycles back; before that history, the oldest known */
    for (int h = 0; h < side->hist_count; h++) {
        applied = &side->hist_pins[h];
        if (side->hist_cycle[h] <= cycle - 2)
            break;
    }

    /* Return the read that is due */
    rdata = side->rdata;
    for (int p = 0; p < MBM_PIPE_DEPTH; p++) {
        if (side->pipe_due[p] == cycle) {
            rdata = side->pipe_data[p];
            side->pipe_due[p] = -1;
        } else if (side->pipe_due[p] >= 0 && side->pipe_due[p] < cycle) {
            side->pipe_due[p] = -1;
        }
    }
    side->rdata = rdata;

    /* Access the array */
    if (test_en && ce) {
        if (addr >= (uint32_t)mem->words) {
            g.dut_errors++;
        } else if (we) {
            mbm_sram_access(mem, MBM_SIDE_DUT, cycle, 1, addr, wdata & mem->dw_mask, applied);
        } else {
            uint64_t data = mbm_sram_access(mem, MBM_SIDE_DUT, cycle, 0, addr, 0, applied);
            int p;

            for (p = 0; p < MBM_PIPE_DEPTH && side->pipe_due[p] >= 0; p++)
                ;
            if (p < MBM_PIPE_DEPTH) {
                side->pipe_due[p] = cycle + mem->rl;
                side->pipe_data[p] = data;
            }
        }
    }
    return rdata;
}

int mbm_dut_errors(void)
{
    return g.dut_errors;
}

/* Registers */
void mbm_set_cfg(uint32_t session_cfg, uint32_t background, uint32_t pause_cycles)
{
    g.session_cfg = session_cfg & 0x001F07FFu;
    g.background = background & (0xFu | (((1u << mbm_num_bit_bg()) - 1u) << 8));
    g.pause_cycles = pause_cycles;
}

void mbm_set_algo(int e, uint32_t word)
{
    if (e >= 0 && e < MBM_ALGO_ENTRIES)
        g.algo[e] = word & 0xFFFF001Fu;
}

/* Keep only the implemented bits of a repair register */
static uint32_t repair_mask(int m, int k)
{
    const mbm_sram_t *mem = &g.mem[m];
    uint32_t index = (1u << mem->ib) - 1u;
    uint32_t mask = 0;

    if (k < 2)
        return k < mem->sr ? (0x80000000u | ((1u << mem->rb) - 1u)) : 0;
    if (mem->si > 0)
        mask |= 0x80u | index;
    if (mem->si > 1)
        mask |= 0x8000u | (index << 8);
    return mask;
}

void mbm_set_repair(int m, uint32_t row0, uint32_t row1, uint32_t io)
{
    if (!valid_mem(m))
        return;
    g.repair[m][0] = row0 & repair_mask(m, 0);
    g.repair[m][1] = row1 & repair_mask(m, 1);
    g.repair[m][2] = io & repair_mask(m, 2);
}

uint32_t mbm_cfg_check(void)
{
    uint32_t result = 0;
    int select = (int)(g.session_cfg & 0xFF);
    int length = (int)((g.session_cfg >> 16) & 0x1F);
    int used = length > MBM_ALGO_ENTRIES ? MBM_ALGO_ENTRIES : length;

    if (select == 0 || (select >> g.num_mems) != 0)
        result |= MBM_CFG_MEM_SELECT;
    if (length == 0 || length > MBM_ALGO_ENTRIES)
        result |= MBM_CFG_ALGO_LENGTH;
    if ((g.background & (0xFu | (((1u << mbm_num_bit_bg()) - 1u) << 8))) == 0)
        result |= MBM_CFG_BACKGROUND;
    if (g.pause_cycles == 0) {
        for (int e = 0; e < used; e++) {
            if (g.algo[e] & 1)
                result |= MBM_CFG_PAUSE;
        }
    }

    /* A repair session must read, or it would end every memory clean */
    if ((g.session_cfg >> 8) & 1) {
        int reads = 0;

        for (int e = 0; e < used; e++) {
            int ops = (int)((g.algo[e] >> 2) & 7) + 1;

            if (g.algo[e] & 1)
                continue;
            for (int k = 0; k < ops; k++) {
                if (!((g.algo[e] >> (16 + 2 * k)) & 1))
                    reads = 1;
            }
        }
        if (!reads)
            result |= MBM_CFG_NO_READ;
    }
    return result;
}

static void pins_from_registers(int m, const uint32_t words[3], mbm_pins_t *pins)
{
    const mbm_sram_t *mem = &g.mem[m];

    memset(pins, 0, sizeof(*pins));
    for (int s = 0; s < 2; s++) {
        uint32_t row = words[s] & repair_mask(m, s);
        uint32_t io = (words[2] >> (8 * s)) & 0xFFu;

        pins->row_en |= (int)((row >> 31) & 1) << s;
        pins->row_addr[s] = row & 0xFFFu;
        if (s < mem->si) {
            pins->io_en |= (int)((io >> 7) & 1) << s;
            pins->io_index[s] = io & ((1u << mem->ib) - 1u);
        }
    }
}

static void registers_from_pins(int m, const mbm_pins_t *pins, uint32_t words[3])
{
    words[0] = (pins->row_en & 1) ? (0x80000000u | pins->row_addr[0]) : 0;
    words[1] = (pins->row_en & 2) ? (0x80000000u | pins->row_addr[1]) : 0;
    words[2] = ((pins->io_en & 1) ? (0x80u | pins->io_index[0]) : 0) |
               ((pins->io_en & 2) ? (0x8000u | (pins->io_index[1] << 8)) : 0);
    for (int k = 0; k < 3; k++)
        words[k] &= repair_mask(m, k);
}

/* Background and address order */
static uint64_t background_word(const mbm_sram_t *mem, int background, int row, int col)
{
    static const uint64_t bit_index[6] = {0xAAAAAAAAAAAAAAAAull, 0xCCCCCCCCCCCCCCCCull,
                                          0xF0F0F0F0F0F0F0F0ull, 0xFF00FF00FF00FF00ull,
                                          0xFFFF0000FFFF0000ull, 0xFFFFFFFF00000000ull};
    uint64_t odd = bit_index[0];
    uint64_t word;

    switch (background) {
    case 0:
        word = 0;
        break;
    case 1:
        word = ((row ^ col) & 1) ? ~odd : odd;
        break;
    case 2:
        word = (row & 1) ? ~0ull : 0;
        break;
    case 3:
        word = (col & 1) ? ~odd : odd;
        break;
    default:
        word = bit_index[background - 4];
        break;
    }
    return word & mem->dw_mask;
}

static void word_place(const mbm_sram_t *mem, int down, int fast_row, int64_t step, int *row,
                       int *col)
{
    int index = down ? mem->words - 1 - (int)step : (int)step;

    if (fast_row) {
        *row = index % mem->rows;
        *col = index / mem->rows;
    } else {
        *row = index / mem->col_mux;
        *col = index % mem->col_mux;
    }
}

static void decode_slot(const pass_t *pass, int64_t n, slot_t *slot)
{
    int64_t within = n % pass->background_slots;
    int e = 0;

    slot->background = g.backgrounds[n / pass->background_slots];
    while (e + 1 < g.algo_length && pass->element_start[e + 1] <= within)
        e++;
    slot->element = e;
    within -= pass->element_start[e];
    if (g.elements[e] & 1) {
        slot->pause = 1;
        slot->step = 0;
        slot->op = 0;
    } else {
        int ops = (int)((g.elements[e] >> 2) & 7) + 1;

        slot->pause = 0;
        slot->step = within / ops;
        slot->op = (int)(within % ops);
    }
}

/* Events */
static void add_event(int64_t cycle, int m, uint64_t mask, int row, int col, uint32_t tags,
                      int pass)
{
    event_t *ev;

    if (g.num_events == g.event_capacity) {
        g.event_capacity = g.event_capacity ? 2 * g.event_capacity : 1024;
        g.events = realloc(g.events, sizeof(event_t) * (size_t)g.event_capacity);
    }
    ev = &g.events[g.num_events++];
    ev->cycle = cycle;
    ev->visible = cycle + g.mem[m].rl + 3;
    ev->mask = mask;
    ev->m = m;
    ev->row = row;
    ev->col = col;
    ev->tags = tags;
    ev->pass = pass;
    ev->logged = 0;
}

/* Lay out a pass and drive its accesses into the model side */
static int run_pass(int mems, int kind, int round, const mbm_pins_t pins[MBM_MAX_MEMS])
{
    pass_t *pass;
    int index = g.num_passes;
    int64_t first = index ? g.passes[index - 1].next : g.b;
    int64_t access_limit = g.q >= 0 ? g.q + 2 : NO_LIMIT;

    if (g.reset_cycle >= 0 && g.reset_cycle < access_limit)
        access_limit = g.reset_cycle;
    int64_t n = 0;

    if (first > access_limit)
        return -1;
    if (index >= MAX_PASSES) {
        model_error("more than %d passes", MAX_PASSES);
        return -1;
    }
    pass = &g.passes[g.num_passes++];
    memset(pass, 0, sizeof(*pass));
    pass->first = first;
    pass->mems = mems;
    pass->kind = kind;
    pass->round = round;
    for (int m = 0; m < g.num_mems; m++) {
        if ((mems >> m) & 1) {
            pass->pins[m] = pins[m];
            if (g.mem[m].words > pass->wmax)
                pass->wmax = g.mem[m].words;
        }
    }

    /* Count the slots */
    for (int e = 0; e < g.algo_length; e++) {
        pass->element_start[e] = pass->background_slots;
        if (g.elements[e] & 1)
            pass->background_slots += g.pause;
        else
            pass->background_slots += (int64_t)(((g.elements[e] >> 2) & 7) + 1) * pass->wmax;
    }
    pass->element_start[g.algo_length] = pass->background_slots;
    pass->slots = pass->background_slots * g.num_backgrounds;
    pass->last = first + 1 + pass->slots;
    pass->next = pass->last + mbm_max_rl() + 6;

    /* Issue every operation of the pass */
    for (int b = 0; b < g.num_backgrounds; b++) {
        for (int e = 0; e < g.algo_length; e++) {
            uint32_t element = g.elements[e];
            int ops = (int)((element >> 2) & 7) + 1;
            int down = (int)((element >> 1) & 1);

            if (element & 1) {
                n += g.pause;
                continue;
            }
            for (int64_t j = 0; j < pass->wmax; j++) {
                for (int k = 0; k < ops; k++, n++) {
                    int64_t cycle = first + 2 + n;
                    int write = (int)((element >> (16 + 2 * k)) & 1);
                    int invert = (int)((element >> (17 + 2 * k)) & 1);

                    if (cycle > access_limit)
                        return index;
                    for (int m = 0; m < g.num_mems; m++) {
                        mbm_sram_t *mem = &g.mem[m];
                        int row, col;
                        uint64_t data;

                        if (!((mems >> m) & 1) || j >= mem->words)
                            continue;
                        word_place(mem, down, g.fast_row, j, &row, &col);
                        data = background_word(mem, g.backgrounds[b], row, col);
                        if (invert)
                            data ^= mem->dw_mask;
                        if (write) {
                            mbm_sram_access(mem, MBM_SIDE_MODEL, cycle, 1,
                                            (uint32_t)(row * mem->col_mux + col), data, &pins[m]);
                        } else {
                            uint64_t got = mbm_sram_access(mem, MBM_SIDE_MODEL, cycle, 0,
                                                           (uint32_t)(row * mem->col_mux + col), 0,
                                                           &pins[m]);
                            uint64_t diff = (got ^ data) & mem->dw_mask;

                            if (diff && (g.q < 0 || cycle <= g.q - mem->rl)) {
                                uint32_t tags = (uint32_t)m | ((kind == MBM_PASS_RETEST) << 3) |
                                                ((uint32_t)round << 4) |
                                                ((uint32_t)g.backgrounds[b] << 8) |
                                                ((uint32_t)e << 12) | ((uint32_t)k << 16);

                                add_event(cycle, m, diff, row, col, tags, index);
                            }
                        }
                    }
                }
            }
        }
    }
    return index;
}

/* Fail map of memory m in one pass */
static int pass_fails(int pass, int m, mbm_fail_t **fails)
{
    int count = 0;

    *fails = malloc(sizeof(mbm_fail_t) * (size_t)(g.num_events + 1));
    for (int n = 0; n < g.num_events; n++) {
        if (g.events[n].pass == pass && g.events[n].m == m) {
            (*fails)[count].row = g.events[n].row;
            (*fails)[count++].mask = g.events[n].mask;
        }
    }
    return count;
}

/* Analyze a memory, check against the search and map onto good spares; 1 with a solution */
static int analyze_mem(int m, int pass, int round, mbm_pins_t *solution)
{
    const mbm_sram_t *mem = &g.mem[m];
    mbm_fail_t *fails;
    mbm_solution_t alloc;
    int count = pass_fails(pass, m, &fails);
    int good_rows[2], good_ios[2];
    int num_good_rows = 0, num_good_ios = 0;
    int spares, best;

    for (int s = 0; s < mem->sr; s++) {
        if (!((g.bad_rows[m] >> s) & 1))
            good_rows[num_good_rows++] = s;
    }
    for (int s = 0; s < mem->si; s++) {
        if (!((g.bad_ios[m] >> s) & 1))
            good_ios[num_good_ios++] = s;
    }
    spares = mbm_repair_analyze(mem->sr, mem->si, num_good_rows, num_good_ios, fails, count,
                                &alloc);
    best = mbm_repair_search(num_good_rows, num_good_ios, fails, count);
    if (spares != best)
        model_error("memory %d round %d: analyzers give %d spares, search gives %d", m, round,
                    spares, best);
    if (spares >= 0 && !mbm_repair_covers(&alloc, fails, count))
        model_error("memory %d round %d: solution misses a fail", m, round);
    free(fails);
    if (spares < 0)
        return 0;

    /* Give the k-th allocated row to the k-th good spare row */
    memset(solution, 0, sizeof(*solution));
    for (int k = 0; k < alloc.rows; k++) {
        solution->row_en |= 1 << good_rows[k];
        solution->row_addr[good_rows[k]] = (uint32_t)alloc.row[k];
    }
    for (int k = 0; k < alloc.ios; k++) {
        solution->io_en |= 1 << good_ios[k];
        solution->io_index[good_ios[k]] = (uint32_t)alloc.io[k];
    }
    return 1;
}

/* Mark the spares that served a retest fail; 1 when a new one was marked */
static int mark_bad(int m, int pass, const mbm_pins_t *pins)
{
    const mbm_sram_t *mem = &g.mem[m];
    int rows_before = g.bad_rows[m];
    int ios_before = g.bad_ios[m];

    for (int n = 0; n < g.num_events; n++) {
        const event_t *ev = &g.events[n];
        uint64_t unserved = 0;

        if (ev->pass != pass || ev->m != m)
            continue;
        for (int i = 0; i < mem->dw; i++) {
            int served = -1;

            if (!((ev->mask >> i) & 1))
                continue;
            for (int s = 0; s < mem->si && served < 0; s++) {
                if (((pins->io_en >> s) & 1) && pins->io_index[s] == (uint32_t)i)
                    served = s;
            }
            if (served >= 0)
                g.bad_ios[m] |= 1 << served;
            else
                unserved |= 1ull << i;
        }
        if (unserved) {
            for (int s = 0; s < mem->sr; s++) {
                if (((pins->row_en >> s) & 1) && pins->row_addr[s] == (uint32_t)ev->row) {
                    g.bad_rows[m] |= 1 << s;
                    break;
                }
            }
        }
    }
    return g.bad_rows[m] != rows_before || g.bad_ios[m] != ios_before;
}

static int has_fails(int pass, int m)
{
    for (int n = 0; n < g.num_events; n++) {
        if (g.events[n].pass == pass && g.events[n].m == m)
            return 1;
    }
    return 0;
}

/* Rounds of a set of memories that share passes; 0 when the session was cut */
static int run_repair(int mems)
{
    mbm_pins_t zero[MBM_MAX_MEMS];
    mbm_pins_t solution[MBM_MAX_MEMS];
    int round = 0;

    memset(zero, 0, sizeof(zero));
    while (mems) {
        int retest = 0;
        int again = 0;
        int pass = run_pass(mems, MBM_PASS_ANALYSIS, round, zero);

        if (pass < 0)
            return 0;
        for (int m = 0; m < g.num_mems; m++) {
            if (!((mems >> m) & 1))
                continue;
            if (round == 0 && !has_fails(pass, m)) {
                g.state[m] = MBM_STATE_CLEAN;
                continue;
            }
            if (analyze_mem(m, pass, round, &solution[m]))
                retest |= 1 << m;
            else
                g.state[m] = MBM_STATE_UNREPAIRABLE;
        }
        if (!retest)
            break;
        pass = run_pass(retest, MBM_PASS_RETEST, round, solution);
        if (pass < 0)
            return 0;
        for (int m = 0; m < g.num_mems; m++) {
            if (!((retest >> m) & 1))
                continue;
            if (!has_fails(pass, m)) {
                uint32_t words[3];

                g.state[m] = MBM_STATE_REPAIRED;
                registers_from_pins(m, &solution[m], words);
                memcpy(g.repair_after[m], words, sizeof(words));
                g.rows_used[m] = __builtin_popcount((unsigned)solution[m].row_en);
                g.ios_used[m] = __builtin_popcount((unsigned)solution[m].io_en);
            } else if (mark_bad(m, pass, &solution[m])) {
                if (round + 1 > g.mem[m].sr + g.mem[m].si)
                    model_error("memory %d needs round %d", m, round + 1);
                again |= 1 << m;
            } else {
                g.state[m] = MBM_STATE_RETEST_FAILED;
            }
        }
        mems = again;
        round++;
    }
    return 1;
}

/* Decide the log and the drops in the order in which events become visible */
static int compare_visible(const void *a, const void *b)
{
    const event_t *x = &g.events[*(const int *)a];
    const event_t *y = &g.events[*(const int *)b];

    if (x->visible != y->visible)
        return x->visible < y->visible ? -1 : 1;
    return x->m - y->m;
}

static void build_log(void)
{
    int *order = malloc(sizeof(int) * (size_t)(g.num_events + 1));
    int64_t taken_cycle = INT64_MIN;

    for (int n = 0; n < g.num_events; n++)
        order[n] = n;
    qsort(order, (size_t)g.num_events, sizeof(int), compare_visible);
    for (int n = 0; n < g.num_events; n++) {
        event_t *ev = &g.events[order[n]];

        g.fails[ev->m]++;
        if (ev->visible != taken_cycle && g.log_count < MBM_LOG_ENTRIES) {
            ev->logged = 1;
            g.log[g.log_count++] = order[n];
        } else {
            g.dropped++;
        }
        taken_cycle = ev->visible;
    }
    free(order);
}

static uint32_t predict_core(int64_t r_cycle, int from_sm, int64_t abort_q)
{
    int max_rl = mbm_max_rl();
    int length;

    /* Clear the previous session but keep the memories */
    free(g.events);
    g.events = NULL;
    g.num_events = g.event_capacity = 0;
    g.num_passes = 0;
    memset(g.state, 0, sizeof(g.state));
    memset(g.bad_rows, 0, sizeof(g.bad_rows));
    memset(g.bad_ios, 0, sizeof(g.bad_ios));
    memset(g.rows_used, 0, sizeof(g.rows_used));
    memset(g.ios_used, 0, sizeof(g.ios_used));
    memset(g.fails, 0, sizeof(g.fails));
    g.log_count = 0;
    g.dropped = 0;
    g.num_missed = 0;
    g.have_session = 1;
    g.r = r_cycle;
    g.from_sm = from_sm ? 1 : 0;
    g.b = r_cycle + 4;
    g.e = -1;
    g.aborted = 0;
    g.early_abort = 0;
    g.early_mems = 0;
    g.completed = 0;

    /* An abort arbitrated before R + 2 finds the block idle */
    g.q = (abort_q >= 0 && abort_q + 1 >= r_cycle + 2) ? abort_q : -1;

    /* Load the shadow */
    g.cfg_error = mbm_cfg_check();
    g.accepted = g.cfg_error == 0;
    g.mem_select = (int)(g.session_cfg & 0xFF);
    g.analysis = (int)((g.session_cfg >> 8) & 1);
    g.serial = (int)((g.session_cfg >> 9) & 1);
    g.fast_row = (int)((g.session_cfg >> 10) & 1);
    length = (int)((g.session_cfg >> 16) & 0x1F);
    g.algo_length = length > MBM_ALGO_ENTRIES ? MBM_ALGO_ENTRIES : length;
    g.pause = g.pause_cycles;
    memcpy(g.elements, g.algo, sizeof(g.elements));
    g.num_backgrounds = 0;
    for (int b = 0; b < 4 + mbm_num_bit_bg(); b++) {
        int bit = b < 4 ? b : b + 4;

        if ((g.background >> bit) & 1)
            g.backgrounds[g.num_backgrounds++] = b;
    }
    memcpy(g.repair_before, g.repair, sizeof(g.repair));
    memcpy(g.repair_after, g.repair, sizeof(g.repair));

    /* A refused start ends at B unless an abort took it first */
    if (!g.accepted) {
        if (g.q >= 0 && g.q + 1 <= r_cycle + 3) {
            g.aborted = 1;
            g.early_abort = 1;
            g.abort_end = g.q + 3 + max_rl;
        } else {
            g.q = -1;
            g.completed = 1;
            g.e = g.b;
        }
        return g.cfg_error;
    }
    if (g.q >= 0 && g.q + 1 <= r_cycle + 3) {
        g.aborted = 1;
        g.early_abort = 1;
        g.abort_end = g.q + 3 + max_rl;

        /* An abort arbitrated in R + 3 comes after the first pass was launched, so its
           memories enter test mode in B = Q + 2 and hold it through the drain */
        if (g.q + 1 == r_cycle + 3) {
            g.early_mems = g.serial ? (g.mem_select & -g.mem_select) : g.mem_select;
        }
        return 0;
    }

    /* Run the passes */
    {
        int finished = 1;

        for (int m = 0; m < g.num_mems; m++) {
            if ((g.mem_select >> m) & 1)
                g.state[m] = MBM_STATE_NOT_TESTED;
        }
        if (!g.analysis) {
            mbm_pins_t pins[MBM_MAX_MEMS];

            for (int m = 0; m < g.num_mems; m++)
                pins_from_registers(m, g.repair_before[m], &pins[m]);
            for (int m = 0; m < g.num_mems && finished; m++) {
                int mems = g.serial ? (((g.mem_select >> m) & 1) << m) : g.mem_select;
                int pass;

                if (!mems || (!g.serial && m > 0))
                    continue;
                pass = run_pass(mems, MBM_PASS_GO_NO_GO, 0, pins);
                if (pass < 0) {
                    finished = 0;
                    break;
                }
                for (int x = 0; x < g.num_mems; x++) {
                    if ((mems >> x) & 1)
                        g.state[x] = has_fails(pass, x) ? MBM_STATE_FAILED : MBM_STATE_CLEAN;
                }
            }
        } else if (g.serial) {
            for (int m = 0; m < g.num_mems && finished; m++) {
                if ((g.mem_select >> m) & 1)
                    finished = run_repair(1 << m);
            }
        } else {
            finished = run_repair(g.mem_select);
        }
        if (finished && g.num_passes > 0)
            g.e = g.passes[g.num_passes - 1].next;
        if (g.q >= 0 && (!finished || g.q + 1 <= g.e - 1)) {
            g.aborted = 1;
            g.abort_end = g.q + 3 + max_rl;
        } else if (finished) {
            g.q = -1;
            g.completed = 1;
        }
    }

    /* Commit a repair session that ended normally */
    if (g.completed && g.analysis) {
        for (int m = 0; m < g.num_mems; m++) {
            if (!((g.mem_select >> m) & 1))
                continue;
            if (g.state[m] == MBM_STATE_CLEAN)
                memset(g.repair_after[m], 0, sizeof(g.repair_after[m]));
        }
    } else {
        memcpy(g.repair_after, g.repair_before, sizeof(g.repair));
    }
    if (g.aborted)
        memset(g.state, 0, sizeof(g.state));
    if (g.completed)
        memcpy(g.repair, g.repair_after, sizeof(g.repair));
    build_log();
    return 0;
}

uint32_t mbm_predict(int64_t r_cycle, int from_sm, int64_t abort_q)
{
    for (int m = 0; m < g.num_mems; m++) {
        mbm_sram_t *mem = &g.mem[m];
        size_t cells = (size_t)mem->phys_words * mem->word_bits;

        if (!valid_mem(m))
            continue;
        free(g.snapshot[m]);
        g.snapshot[m] = malloc(cells);
        memcpy(g.snapshot[m], mem->side[MBM_SIDE_MODEL].cells, cells);
        memcpy(g.snapshot_time[m], mem->side[MBM_SIDE_MODEL].fault_time,
               sizeof(g.snapshot_time[m]));
    }
    g.reset_cycle = -1;
    g.abort_request = abort_q;
    return predict_core(r_cycle, from_sm, abort_q);
}

int mbm_reset_at(int64_t cycle)
{
    if (!g.have_session || cycle < g.r)
        return -1;

    /* Replay the session from its start with accesses up to the reset */
    for (int m = 0; m < g.num_mems; m++) {
        mbm_sram_t *mem = &g.mem[m];

        if (!valid_mem(m) || !g.snapshot[m])
            continue;
        memcpy(mem->side[MBM_SIDE_MODEL].cells, g.snapshot[m],
               (size_t)mem->phys_words * mem->word_bits);
        memcpy(mem->side[MBM_SIDE_MODEL].fault_time, g.snapshot_time[m],
               sizeof(g.snapshot_time[m]));
    }
    memcpy(g.repair, g.repair_before, sizeof(g.repair));
    g.reset_cycle = cycle;
    predict_core(g.r, g.from_sm, g.abort_request);
    memcpy(g.repair, g.repair_before, sizeof(g.repair));
    memcpy(g.repair_after, g.repair_before, sizeof(g.repair));
    return 0;
}

static int in_reset(int64_t cycle)
{
    return g.reset_cycle >= 0 && cycle > g.reset_cycle;
}

void mbm_note_sm_missed(int64_t request_cycle)
{
    if (g.num_missed < MAX_NOTES)
        g.missed[g.num_missed++] = request_cycle;
}

/* Per-cycle expectations */
static int find_pass(int64_t cycle)
{
    int low = 0, high = g.num_passes - 1;

    if (g.num_passes == 0 || cycle < g.passes[0].first)
        return -1;
    while (low < high) {
        int mid = (low + high + 1) / 2;

        if (g.passes[mid].first <= cycle)
            low = mid;
        else
            high = mid - 1;
    }
    return cycle < g.passes[low].next ? low : -1;
}

/* Schedule of memory m without an abort */
static void schedule(int m, int64_t cycle, int *test_en, int *ce, int *we, uint32_t *addr,
                     uint64_t *wdata, mbm_pins_t *pins)
{
    const mbm_sram_t *mem = &g.mem[m];
    int index = g.accepted && !g.early_abort ? find_pass(cycle) : -1;
    const pass_t *pass;
    slot_t slot;
    int row, col;
    uint32_t element;

    *test_en = *ce = *we = 0;
    *addr = 0;
    *wdata = 0;
    if (g.completed && g.e >= 0 && cycle >= g.e)
        pins_from_registers(m, g.repair_after[m], pins);
    else
        pins_from_registers(m, g.repair_before[m], pins);
    if (index < 0)
        return;

    /* A repair session keeps a memory in test mode from its first pass to the end,
       showing the repair of its latest pass while other memories run */
    if (!((g.passes[index].mems >> m) & 1)) {
        if (!g.analysis)
            return;
        for (int earlier = index - 1; earlier >= 0; earlier--) {
            if ((g.passes[earlier].mems >> m) & 1) {
                *test_en = 1;
                *pins = g.passes[earlier].pins[m];
                return;
            }
        }
        return;
    }
    pass = &g.passes[index];
    *test_en = 1;
    *pins = pass->pins[m];
    if (cycle < pass->first + 2 || cycle > pass->last)
        return;
    decode_slot(pass, cycle - pass->first - 2, &slot);
    if (slot.pause || slot.step >= mem->words)
        return;
    element = g.elements[slot.element];
    word_place(mem, (int)((element >> 1) & 1), g.fast_row, slot.step, &row, &col);
    *ce = 1;
    *we = (int)((element >> (16 + 2 * slot.op)) & 1);
    *addr = (uint32_t)(row * mem->col_mux + col);
    if (*we) {
        *wdata = background_word(mem, slot.background, row, col);
        if ((element >> (17 + 2 * slot.op)) & 1)
            *wdata ^= mem->dw_mask;
    }
}

int mbm_expect(int m, int64_t cycle, int *test_en, int *ce, int *we, uint32_t *addr,
               uint64_t *wdata, int *row_en, uint32_t *row_addr0, uint32_t *row_addr1, int *io_en,
               uint32_t *io_index0, uint32_t *io_index1)
{
    mbm_pins_t pins;

    if (!g.have_session || !valid_mem(m) || cycle < g.r) {
        *test_en = *ce = *we = *row_en = *io_en = 0;
        *addr = *row_addr0 = *row_addr1 = *io_index0 = *io_index1 = 0;
        *wdata = 0;
        return -1;
    }
    if (in_reset(cycle)) {
        *test_en = *ce = *we = 0;
        *addr = 0;
        *wdata = 0;
        pins_from_registers(m, g.repair_before[m], &pins);
    } else if (g.early_abort && ((g.early_mems >> m) & 1) && cycle >= g.b &&
               cycle <= g.q + 2 + mbm_max_rl()) {
        *test_en = 1;
        *ce = *we = 0;
        *addr = 0;
        *wdata = 0;
        if (g.analysis)
            memset(&pins, 0, sizeof(pins));
        else
            pins_from_registers(m, g.repair_before[m], &pins);
    } else if (g.aborted && !g.early_abort && cycle > g.q + 2) {
        int64_t held = cycle <= g.q + 2 + mbm_max_rl() ? g.q + 2 : cycle;

        schedule(m, held, test_en, ce, we, addr, wdata, &pins);
        if (held != cycle) {
            *ce = *we = 0;
            *addr = 0;
            *wdata = 0;
        } else {
            *test_en = *ce = *we = 0;
            *addr = 0;
            *wdata = 0;
            pins_from_registers(m, g.repair_before[m], &pins);
        }
    } else {
        schedule(m, cycle, test_en, ce, we, addr, wdata, &pins);
    }
    *row_en = pins.row_en;
    *row_addr0 = pins.row_addr[0];
    *row_addr1 = pins.row_addr[1];
    *io_en = pins.io_en;
    *io_index0 = pins.io_index[0];
    *io_index1 = pins.io_index[1];
    return 0;
}

uint64_t mbm_expect_read(int m, int64_t cycle)
{
    int test_en, ce, we;
    uint32_t addr;
    uint64_t wdata;
    mbm_pins_t pins;
    const pass_t *pass;
    slot_t slot;
    uint32_t element;
    int index;

    if (!g.have_session || !valid_mem(m) || (g.aborted && cycle > g.q + 2) || in_reset(cycle))
        return 0;
    schedule(m, cycle, &test_en, &ce, &we, &addr, &wdata, &pins);
    if (!ce || we)
        return 0;
    index = find_pass(cycle);
    pass = &g.passes[index];
    decode_slot(pass, cycle - pass->first - 2, &slot);
    element = g.elements[slot.element];
    wdata = background_word(&g.mem[m], slot.background, (int)(addr / (uint32_t)g.mem[m].col_mux),
                            (int)(addr % (uint32_t)g.mem[m].col_mux));
    if ((element >> (17 + 2 * slot.op)) & 1)
        wdata ^= g.mem[m].dw_mask;
    return wdata;
}

static int all_good(void)
{
    if (g.num_missed > 0)
        return 0;
    for (int m = 0; m < g.num_mems; m++) {
        if (((g.mem_select >> m) & 1) && g.state[m] != MBM_STATE_CLEAN &&
            g.state[m] != MBM_STATE_REPAIRED)
            return 0;
    }
    return 1;
}

/* An aborted session that the safety manager claims ends with done and fail. A missed
   sm_start claims it only while SM_MISSED shows by the drain's end. */
static int abort_claimed(void)
{
    if (!g.aborted)
        return 0;
    if (g.from_sm)
        return 1;
    for (int n = 0; n < g.num_missed; n++) {
        if (g.missed[n] + 2 <= g.abort_end)
            return 1;
    }
    return 0;
}

/* First cycle in which the block is no longer busy */
static int64_t busy_end(void)
{
    int64_t end = g.aborted ? g.abort_end : g.e;

    if (g.reset_cycle >= 0 && (end < 0 || g.reset_cycle + 1 < end))
        end = g.reset_cycle + 1;
    return end;
}

int mbm_expect_top(int64_t cycle, int *bist_active, int *done, int *pass, int *fail)
{
    *bist_active = *done = *pass = *fail = 0;
    if (!g.have_session || cycle < g.r + 2)
        return -1;
    if (in_reset(cycle))
        return 0;
    if (g.accepted && !g.early_abort)
        *bist_active = cycle >= g.b && cycle < busy_end();
    if (g.completed && cycle >= g.e) {
        *done = 1;
        *pass = g.accepted && all_good();
        *fail = !*pass;
    }
    if (abort_claimed() && cycle >= g.abort_end) {
        *done = 1;
        *fail = 1;
    }
    return 0;
}

uint32_t mbm_status_at(int64_t cycle)
{
    uint32_t status = 0;
    int bist_active, done, pass, fail;

    if (mbm_expect_top(cycle, &bist_active, &done, &pass, &fail) < 0 || in_reset(cycle))
        return 0;
    if (cycle < busy_end())
        status |= MBM_STATUS_BUSY;
    status |= done ? MBM_STATUS_DONE : 0;
    status |= pass ? MBM_STATUS_PASS : 0;
    status |= fail ? MBM_STATUS_FAIL : 0;
    if (g.aborted && cycle >= g.abort_end)
        status |= MBM_STATUS_ABORTED;
    if (!g.accepted && !g.early_abort && cycle >= g.b)
        status |= MBM_STATUS_CFG_ERR;
    if (g.from_sm)
        status |= MBM_STATUS_SM_SESSION;
    for (int n = 0; n < g.num_missed; n++) {
        if (cycle >= g.missed[n] + 2)
            status |= MBM_STATUS_SM_MISSED;
    }
    return status;
}

uint32_t mbm_irq_events(int64_t cycle)
{
    uint32_t bits = 0;

    if (!g.have_session || in_reset(cycle))
        return 0;
    if (g.completed && cycle == g.e)
        bits |= MBM_IRQ_DONE | (all_good() && g.accepted ? 0 : MBM_IRQ_FAIL);
    if (!g.accepted && !g.early_abort && cycle == g.b)
        bits |= MBM_IRQ_CFG_ERR;
    if (g.aborted && cycle == g.abort_end)
        bits |= MBM_IRQ_ABORT | (abort_claimed() ? MBM_IRQ_DONE | MBM_IRQ_FAIL : 0);
    for (int n = 0; n < g.num_missed; n++) {
        if (cycle == g.missed[n] + 2)
            bits |= MBM_IRQ_START_IGNORED;
    }
    for (int n = 0; n < g.num_events; n++) {
        if (!g.events[n].logged && g.events[n].visible == cycle)
            bits |= MBM_IRQ_LOG_DROP;
    }
    return bits;
}

uint32_t mbm_mem_fails_at(int m, int64_t cycle)
{
    uint32_t count = 0;

    if (in_reset(cycle))
        return 0;
    for (int n = 0; n < g.num_events; n++) {
        if (g.events[n].m == m && g.events[n].visible <= cycle)
            count++;
    }
    return count;
}

int mbm_log_count_at(int64_t cycle)
{
    int count = 0;

    if (in_reset(cycle))
        return 0;
    for (int n = 0; n < g.log_count; n++) {
        if (g.events[g.log[n]].visible <= cycle)
            count++;
    }
    return count;
}

uint32_t mbm_log_dropped_at(int64_t cycle)
{
    uint32_t count = 0;

    if (in_reset(cycle))
        return 0;
    for (int n = 0; n < g.num_events; n++) {
        if (!g.events[n].logged && g.events[n].visible <= cycle)
            count++;
    }
    return count;
}

/* Session results */
int64_t mbm_begin_cycle(void)
{
    return g.b;
}

int64_t mbm_end_cycle(void)
{
    return busy_end();
}

int mbm_aborted(void)
{
    return g.aborted;
}

int mbm_pass(void)
{
    return g.reset_cycle < 0 && g.completed && g.accepted && all_good();
}

int mbm_fail(void)
{
    if (g.reset_cycle >= 0)
        return 0;
    return (g.completed && !(g.accepted && all_good())) || abort_claimed();
}

uint32_t mbm_status(void)
{
    return mbm_status_at(INT64_MAX / 2);
}

uint32_t mbm_cfg_error(void)
{
    return g.reset_cycle >= 0 || g.early_abort ? 0 : g.cfg_error;
}

uint32_t mbm_mem_status(int m)
{
    if (!valid_mem(m) || g.aborted || g.reset_cycle >= 0)
        return 0;
    return (uint32_t)g.state[m] | ((uint32_t)g.rows_used[m] << 4) | ((uint32_t)g.ios_used[m] << 8) |
           ((uint32_t)g.bad_rows[m] << 12) | ((uint32_t)g.bad_ios[m] << 16);
}

uint32_t mbm_mem_fails(int m)
{
    return valid_mem(m) && g.reset_cycle < 0 ? g.fails[m] : 0;
}

int mbm_log_count(void)
{
    return g.reset_cycle >= 0 ? 0 : g.log_count;
}

int mbm_log_entry(int i, uint32_t *head0, uint32_t *head1, uint32_t *mask_lo, uint32_t *mask_hi)
{
    const event_t *ev;

    *head0 = *head1 = *mask_lo = *mask_hi = 0;
    if (i < 0 || i >= mbm_log_count())
        return -1;
    ev = &g.events[g.log[i]];
    *head0 = ev->tags | 0x80000000u;
    *head1 = (uint32_t)ev->row | ((uint32_t)ev->col << 16);
    *mask_lo = (uint32_t)ev->mask;
    *mask_hi = (uint32_t)(ev->mask >> 32);
    return 0;
}

uint32_t mbm_log_dropped(void)
{
    return g.reset_cycle >= 0 ? 0 : g.dropped;
}

uint32_t mbm_repair_word(int m, int k)
{
    if (!valid_mem(m) || k < 0 || k > 2)
        return 0;
    return g.repair[m][k];
}

int mbm_pass_count(void)
{
    return g.num_passes;
}

int mbm_pass_info(int i, int64_t *first_cycle, int64_t *first_slot, int64_t *last_slot,
                  int64_t *slots, int *mems, int *kind, int *round)
{
    const pass_t *pass;

    if (i < 0 || i >= g.num_passes)
        return -1;
    pass = &g.passes[i];
    *first_cycle = pass->first;
    *first_slot = pass->first + 2;
    *last_slot = pass->last;
    *slots = pass->slots;
    *mems = pass->mems;
    *kind = pass->kind;
    *round = pass->round;
    return 0;
}

int mbm_event_count(void)
{
    return g.num_events;
}

int mbm_event(int i, int64_t *cycle, int *m, uint64_t *mask, int *row, int *col, uint32_t *tags,
              int *logged)
{
    const event_t *ev;

    if (i < 0 || i >= g.num_events)
        return -1;
    ev = &g.events[i];
    *cycle = ev->cycle;
    *m = ev->m;
    *mask = ev->mask;
    *row = ev->row;
    *col = ev->col;
    *tags = ev->tags;
    *logged = ev->logged;
    return 0;
}

/* Fail map calls */
void mbm_fails_clear(void)
{
    g.map_count = 0;
}

void mbm_fails_add(int row, uint64_t mask)
{
    if (g.map_count == g.map_capacity) {
        g.map_capacity = g.map_capacity ? 2 * g.map_capacity : 256;
        g.map = realloc(g.map, sizeof(mbm_fail_t) * (size_t)g.map_capacity);
    }
    g.map[g.map_count].row = row;
    g.map[g.map_count++].mask = mask;
}

int mbm_analyze_map(int spare_rows, int spare_ios, int good_rows, int good_ios, int *rows_used,
                    int *ios_used)
{
    mbm_solution_t solution;
    int spares = mbm_repair_analyze(spare_rows, spare_ios, good_rows, good_ios, g.map, g.map_count,
                                    &solution);
    int best = mbm_repair_search(good_rows, good_ios, g.map, g.map_count);

    if (spares != best)
        model_error("fail map: analyzers give %d spares, search gives %d", spares, best);
    if (spares >= 0 && !mbm_repair_covers(&solution, g.map, g.map_count))
        model_error("fail map: solution misses a fail");
    *rows_used = spares >= 0 ? solution.rows : 0;
    *ios_used = spares >= 0 ? solution.ios : 0;
    return spares;
}

int mbm_search_map(int good_rows, int good_ios)
{
    return mbm_repair_search(good_rows, good_ios, g.map, g.map_count);
}

int mbm_model_errors(void)
{
    return g.errors;
}

const char *mbm_error_text(void)
{
    return g.error_text;
}
