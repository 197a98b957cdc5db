/* SRAM BIST repair analysis */
#ifndef RLB_MBIST_REPAIR_H
#define RLB_MBIST_REPAIR_H

#include <stdint.h>

typedef struct {
    int row;
    uint64_t mask;
} mbm_fail_t;

/* Rows and IOs in the order that the chosen analyzer allocated them */
typedef struct {
    int rows;
    int row[2];
    int ios;
    int io[2];
} mbm_solution_t;

int mbm_repair_analyze(int spare_rows, int spare_ios, int good_rows, int good_ios,
                       const mbm_fail_t *fails, int count, mbm_solution_t *solution);
int mbm_repair_search(int good_rows, int good_ios, const mbm_fail_t *fails, int count);
int mbm_repair_covers(const mbm_solution_t *solution, const mbm_fail_t *fails, int count);

#endif
