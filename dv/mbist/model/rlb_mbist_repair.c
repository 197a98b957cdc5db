/* SRAM BIST repair analysis and search */
#include <stdlib.h>
#include <string.h>

#include "rlb_mbist_repair.h"

#define MAX_ORDERINGS 6
#define MAX_CHOICES 4

typedef struct {
    int failed;
    int next;
    mbm_solution_t alloc;
} analyzer_t;

/* List the orderings of row (0) and IO (1) choices, a row choice first */
static int list_orderings(int rows, int ios, int length, char prefix[MAX_CHOICES],
                          char orders[MAX_ORDERINGS][MAX_CHOICES], int count)
{
    if (rows == 0 && ios == 0) {
        memcpy(orders[count], prefix, MAX_CHOICES);
        return count + 1;
    }
    if (rows > 0) {
        prefix[length] = 0;
        count = list_orderings(rows - 1, ios, length + 1, prefix, orders, count);
    }
    if (ios > 0) {
        prefix[length] = 1;
        count = list_orderings(rows, ios - 1, length + 1, prefix, orders, count);
    }
    return count;
}

static int row_allocated(const mbm_solution_t *alloc, int row)
{
    for (int k = 0; k < alloc->rows; k++) {
        if (alloc->row[k] == row)
            return 1;
    }
    return 0;
}

static uint64_t io_bits(const mbm_solution_t *alloc)
{
    uint64_t bits = 0;

    for (int k = 0; k < alloc->ios; k++)
        bits |= 1ull << alloc->io[k];
    return bits;
}

/* Offer one fail event to an analyzer */
static void analyzer_step(analyzer_t *a, const char *order, int choices, int good_rows,
                          int good_ios, const mbm_fail_t *fail)
{
    uint64_t rest;

    if (a->failed || row_allocated(&a->alloc, fail->row))
        return;
    rest = fail->mask & ~io_bits(&a->alloc);
    for (int i = 0; i < 64 && rest; i++) {
        if (!((rest >> i) & 1))
            continue;
        if (a->next >= choices) {
            a->failed = 1;
            return;
        }
        if (order[a->next++] == 0) {
            if (a->alloc.rows >= good_rows) {
                a->failed = 1;
                return;
            }
            a->alloc.row[a->alloc.rows++] = fail->row;
            return;
        }
        if (a->alloc.ios >= good_ios) {
            a->failed = 1;
            return;
        }
        a->alloc.io[a->alloc.ios++] = i;
        rest &= ~(1ull << i);
    }
}

int mbm_repair_analyze(int spare_rows, int spare_ios, int good_rows, int good_ios,
                       const mbm_fail_t *fails, int count, mbm_solution_t *solution)
{
    char orders[MAX_ORDERINGS][MAX_CHOICES];
    char prefix[MAX_CHOICES] = {0};
    analyzer_t analyzers[MAX_ORDERINGS];
    int choices = spare_rows + spare_ios;
    int num = list_orderings(spare_rows, spare_ios, 0, prefix, orders, 0);
    int best = -1;

    memset(analyzers, 0, sizeof(analyzers));
    memset(solution, 0, sizeof(*solution));

    /* Run every analyzer over the events in read order */
    for (int n = 0; n < count; n++) {
        for (int a = 0; a < num; a++)
            analyzer_step(&analyzers[a], orders[a], choices, good_rows, good_ios, &fails[n]);
    }

    /* Pick the fewest spares, the lowest number on a tie */
    for (int a = 0; a < num; a++) {
        int used = analyzers[a].alloc.rows + analyzers[a].alloc.ios;

        if (analyzers[a].failed)
            continue;
        if (best < 0 || used < analyzers[best].alloc.rows + analyzers[best].alloc.ios)
            best = a;
    }
    if (best < 0)
        return -1;
    *solution = analyzers[best].alloc;
    return solution->rows + solution->ios;
}

/*
 * Exhaustive search over row sets of at most two rows. A bit that three or
 * more faulty rows share stays in the IO set whatever rows are taken, so only
 * rows holding a bit shared by at most two rows are worth taking, which keeps
 * the candidate list short for a memory that fails everywhere.
 */
int mbm_repair_search(int good_rows, int good_ios, const mbm_fail_t *fails, int count)
{
    int *rows = malloc(sizeof(int) * (count + 1));
    uint64_t *masks = malloc(sizeof(uint64_t) * (count + 1));
    int num_rows = 0;
    int bit_rows[64] = {0};
    uint64_t always = 0;
    uint64_t all = 0;
    int candidates[130];
    int num_candidates = 0;
    int best = -1;

    /* Merge the events of each row */
    for (int n = 0; n < count; n++) {
        int r;

        if (!fails[n].mask)
            continue;
        for (r = 0; r < num_rows; r++) {
            if (rows[r] == fails[n].row)
                break;
        }
        if (r == num_rows) {
            rows[num_rows] = fails[n].row;
            masks[num_rows++] = 0;
        }
        masks[r] |= fails[n].mask;
    }

    /* Count the rows of each bit */
    for (int r = 0; r < num_rows; r++) {
        all |= masks[r];
        for (int i = 0; i < 64; i++)
            bit_rows[i] += (masks[r] >> i) & 1;
    }
    for (int i = 0; i < 64; i++) {
        if (bit_rows[i] > 2)
            always |= 1ull << i;
    }
    for (int r = 0; r < num_rows && num_candidates < 130; r++) {
        if (masks[r] & ~always)
            candidates[num_candidates++] = r;
    }

    /* Try no row, one row and two rows */
    if (__builtin_popcountll(all) <= good_ios)
        best = __builtin_popcountll(all);
    for (int x = 0; x < num_candidates && good_rows >= 1; x++) {
        uint64_t rest = 0;

        for (int r = 0; r < num_rows; r++) {
            if (r != candidates[x])
                rest |= masks[r];
        }
        if (__builtin_popcountll(rest) <= good_ios &&
            (best < 0 || 1 + __builtin_popcountll(rest) < best))
            best = 1 + __builtin_popcountll(rest);
        for (int y = x + 1; y < num_candidates && good_rows >= 2; y++) {
            uint64_t rest2 = 0;

            for (int r = 0; r < num_rows; r++) {
                if (r != candidates[x] && r != candidates[y])
                    rest2 |= masks[r];
            }
            if (__builtin_popcountll(rest2) <= good_ios &&
                (best < 0 || 2 + __builtin_popcountll(rest2) < best))
                best = 2 + __builtin_popcountll(rest2);
        }
    }
    free(rows);
    free(masks);
    return best;
}

int mbm_repair_covers(const mbm_solution_t *solution, const mbm_fail_t *fails, int count)
{
    uint64_t ios = io_bits(solution);

    for (int n = 0; n < count; n++) {
        if (!row_allocated(solution, fails[n].row) && (fails[n].mask & ~ios))
            return 0;
    }
    return 1;
}
