/* Streaming-scan testbench core */
#ifndef RLB_SSN_CORE_H
#define RLB_SSN_CORE_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define SSC_MAX_LANES 32
#define SSC_MAX_LENGTH 4096

/*
 * One scan chain per lane, max(IN_LANES, OUT_LANES) chains. Chain i shifts in
 * chan_in lane i (zero for i >= IN_LANES) and its last flop is chan_out lane
 * i. Position 0 is the first flop. Each chain is a ring buffer, so a shift
 * costs nothing. The capture key depends on the seed and on the pulse's place
 * in its burst (captures since the last shift), never on the history, so that
 * a restarted session captures exactly as an uninterrupted one.
 */
typedef struct {
    int in_lanes;
    int out_lanes;
    int chains;
    int length[SSC_MAX_LANES];
    int head[SSC_MAX_LANES];
    uint8_t *bits[SSC_MAX_LANES];
    uint64_t seed;
    uint64_t burst;
    int stuck_lane;
    int stuck_position;
    int stuck_value;
} ssc_core_t;

int ssc_init(ssc_core_t *core, int in_lanes, int out_lanes);   /* chains of length 1, zero; 0 or -1 */
void ssc_free(ssc_core_t *core);
int ssc_set_length(ssc_core_t *core, int lane, int length);     /* new length, chain zero; 0 or -1 */
void ssc_fill(ssc_core_t *core, uint32_t seed);                 /* pseudo-random contents and capture seed */
int ssc_set_stuck(ssc_core_t *core, int lane, int position, int value); /* value -1 removes the fault */
uint32_t ssc_chan_out(const ssc_core_t *core);                 /* last flop of every chain */
void ssc_shift(ssc_core_t *core, uint32_t chan_in);
void ssc_capture(ssc_core_t *core);
void ssc_clock(ssc_core_t *core, int shift_en, int capture_en, uint32_t chan_in); /* end of a cycle */
int ssc_bit(const ssc_core_t *core, int lane, int position);
void ssc_set_bit(ssc_core_t *core, int lane, int position, int value);
int ssc_copy(ssc_core_t *dst, const ssc_core_t *src);           /* same shape, contents, seed, burst and fault */
int ssc_differ(const ssc_core_t *a, const ssc_core_t *b);       /* flops that differ, or -1 for another shape */

#ifdef __cplusplus
}
#endif

#endif
