/* Streaming-scan testbench core */
#include <stdlib.h>
#include <string.h>

#include "rlb_ssn_core.h"

static uint64_t splitmix(uint64_t x)
{
    x += 0x9E3779B97F4A7C15ull;
    x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
    x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
    return x ^ (x >> 31);
}

static uint8_t *flop(const ssc_core_t *core, int lane, int position)
{
    return &core->bits[lane][(core->head[lane] + position) % core->length[lane]];
}

static void force_stuck(ssc_core_t *core)
{
    if (core->stuck_lane >= 0)
        *flop(core, core->stuck_lane, core->stuck_position) = (uint8_t)core->stuck_value;
}

int ssc_init(ssc_core_t *core, int in_lanes, int out_lanes)
{
    if (in_lanes < 1 || in_lanes > SSC_MAX_LANES || out_lanes < 1 || out_lanes > SSC_MAX_LANES)
        return -1;
    memset(core, 0, sizeof(*core));
    core->in_lanes = in_lanes;
    core->out_lanes = out_lanes;
    core->chains = in_lanes > out_lanes ? in_lanes : out_lanes;
    core->stuck_lane = -1;
    for (int i = 0; i < core->chains; i++) {
        core->length[i] = 1;
        core->bits[i] = calloc(SSC_MAX_LENGTH, 1);
        if (!core->bits[i])
            return -1;
    }
    return 0;
}

void ssc_free(ssc_core_t *core)
{
    for (int i = 0; i < SSC_MAX_LANES; i++) {
        free(core->bits[i]);
        core->bits[i] = NULL;
    }
    core->chains = 0;
}

int ssc_set_length(ssc_core_t *core, int lane, int length)
{
    if (lane < 0 || lane >= core->chains || length < 1 || length > SSC_MAX_LENGTH)
        return -1;
    core->length[lane] = length;
    core->head[lane] = 0;
    memset(core->bits[lane], 0, SSC_MAX_LENGTH);
    if (core->stuck_lane == lane && core->stuck_position >= length)
        core->stuck_lane = -1;
    force_stuck(core);
    return 0;
}

void ssc_fill(ssc_core_t *core, uint32_t seed)
{
    uint64_t state = splitmix(seed ^ 0x5EED0000ull);

    for (int i = 0; i < core->chains; i++) {
        core->head[i] = 0;
        for (int p = 0; p < core->length[i]; p++) {
            state = splitmix(state);
            core->bits[i][p] = (uint8_t)(state & 1u);
        }
    }
    core->seed = splitmix(state ^ seed);
    core->burst = 0;
    force_stuck(core);
}

int ssc_set_stuck(ssc_core_t *core, int lane, int position, int value)
{
    if (value < 0) {
        core->stuck_lane = -1;
        return 0;
    }
    if (lane < 0 || lane >= core->chains || position < 0 || position >= core->length[lane] ||
        value > 1)
        return -1;
    core->stuck_lane = lane;
    core->stuck_position = position;
    core->stuck_value = value;
    force_stuck(core);
    return 0;
}

uint32_t ssc_chan_out(const ssc_core_t *core)
{
    uint32_t lanes = 0;

    for (int i = 0; i < core->out_lanes; i++)
        lanes |= (uint32_t)*flop(core, i, core->length[i] - 1) << i;
    return lanes;
}

void ssc_shift(ssc_core_t *core, uint32_t chan_in)
{
    for (int i = 0; i < core->chains; i++) {
        int length = core->length[i];

        /* Move the head back one flop, which drops the last flop */
        core->head[i] = (core->head[i] + length - 1) % length;
        core->bits[i][core->head[i]] = i < core->in_lanes ? (uint8_t)((chan_in >> i) & 1u) : 0;
    }
    core->burst = 0;
    force_stuck(core);
}

/*
 * Every new flop is the old flop one place on in the chain order, XOR a
 * keystream bit drawn from a hash of the whole state, the seed and the pulse's
 * place in its burst. One wrong flop anywhere changes the hash and so about
 * half of the new state.
 */
void ssc_capture(ssc_core_t *core)
{
    int total = 0;
    uint8_t *flat;
    uint64_t hash;

    for (int i = 0; i < core->chains; i++)
        total += core->length[i];
    flat = malloc((size_t)total);
    if (!flat)
        abort();

    /* Flatten the chains and hash them */
    hash = splitmix(core->seed ^ (core->burst * 0xD1B54A32D192ED03ull));
    for (int i = 0, g = 0; i < core->chains; i++) {
        for (int p = 0; p < core->length[i]; p++, g++) {
            flat[g] = *flop(core, i, p);
            hash = splitmix(hash ^ ((uint64_t)flat[g] << (g & 63)) ^ (uint64_t)g);
        }
    }

    /* Write back rotated and keyed */
    for (int i = 0, g = 0; i < core->chains; i++) {
        for (int p = 0; p < core->length[i]; p++, g++) {
            uint64_t key = splitmix(hash + (uint64_t)(g >> 6));

            *flop(core, i, p) = flat[(g + 1) % total] ^ (uint8_t)((key >> (g & 63)) & 1u);
        }
    }
    free(flat);
    core->burst++;
    force_stuck(core);
}

void ssc_clock(ssc_core_t *core, int shift_en, int capture_en, uint32_t chan_in)
{
    if (shift_en)
        ssc_shift(core, chan_in);
    else if (capture_en)
        ssc_capture(core);
}

int ssc_bit(const ssc_core_t *core, int lane, int position)
{
    if (lane < 0 || lane >= core->chains || position < 0 || position >= core->length[lane])
        return -1;
    return *flop(core, lane, position);
}

void ssc_set_bit(ssc_core_t *core, int lane, int position, int value)
{
    if (lane < 0 || lane >= core->chains || position < 0 || position >= core->length[lane])
        return;
    *flop(core, lane, position) = (uint8_t)(value & 1);
    force_stuck(core);
}

int ssc_copy(ssc_core_t *dst, const ssc_core_t *src)
{
    if (dst->chains != src->chains)
        return -1;
    dst->in_lanes = src->in_lanes;
    dst->out_lanes = src->out_lanes;
    for (int i = 0; i < src->chains; i++) {
        dst->length[i] = src->length[i];
        dst->head[i] = src->head[i];
        memcpy(dst->bits[i], src->bits[i], SSC_MAX_LENGTH);
    }
    dst->seed = src->seed;
    dst->burst = src->burst;
    dst->stuck_lane = src->stuck_lane;
    dst->stuck_position = src->stuck_position;
    dst->stuck_value = src->stuck_value;
    return 0;
}

int ssc_differ(const ssc_core_t *a, const ssc_core_t *b)
{
    int count = 0;

    if (a->chains != b->chains)
        return -1;
    for (int i = 0; i < a->chains; i++) {
        if (a->length[i] != b->length[i])
            return -1;
        for (int p = 0; p < a->length[i]; p++)
            count += *flop(a, i, p) != *flop(b, i, p);
    }
    return count;
}
