/* Reference model DPI-C layer */
#include <string.h>

#include "svdpi.h"

#include "rlb_model.h"

int rlb_dpi_build(int num_chains, int max_chain_length, int longest_chain, int num_channels,
                  int prpg_width, int decomp_width, int misr_width, int num_domains,
                  int num_groups, int seed_entries, int mask_entries)
{
    return rlb_model_build(num_chains, max_chain_length, longest_chain, num_channels, prpg_width,
                           decomp_width, misr_width, num_domains, num_groups, seed_entries,
                           mask_entries);
}

int rlb_dpi_tree_stages(void)
{
    return rlb_model_tree_stages();
}

int rlb_dpi_unload_latency(void)
{
    return rlb_model_unload_latency();
}

long long rlb_dpi_ps_row(int row)
{
    return (long long)rlb_model_ps_row(row);
}

long long rlb_dpi_poly(int degree, int index)
{
    return (long long)rlb_poly(degree, index);
}

long long rlb_dpi_galois_step(long long x, long long mask, int width)
{
    return (long long)rlb_galois_step((uint64_t)x, (uint64_t)mask, width);
}

long long rlb_dpi_seed_reset_value(int entry)
{
    return (long long)rlb_model_seed_reset(entry);
}

/* Seed table and configuration */
void rlb_dpi_reset_seeds(void)
{
    rlb_model_reset_seeds();
}

void rlb_dpi_set_seed(int entry, long long value)
{
    rlb_model_set_seed(entry, (uint64_t)value);
}

long long rlb_dpi_get_seed(int entry)
{
    return (long long)rlb_model_get_seed(entry);
}

void rlb_dpi_set_config(int mode, int prpg_poly, int misr_poly, int reseed_en, int mask_en,
                        int shift_div, int settle, int domain_en, int pulses, int stagger, int gap,
                        int shift_length, int pattern_count, int reseed_interval, int seed_count,
                        int weight0, int weight1, int low_toggle, long long golden)
{
    rlb_model_set_config(mode, prpg_poly, misr_poly, reseed_en, mask_en, shift_div, settle,
                         domain_en, pulses, stagger, gap, shift_length, pattern_count,
                         reseed_interval, seed_count, (uint32_t)weight0, (uint32_t)weight1,
                         (uint32_t)low_toggle, (uint64_t)golden);
}

void rlb_dpi_set_registers(int session_cfg, int capture_cfg, int shift_length, int pattern_count,
                           int reseed_interval, int seed_count, int weight0, int weight1,
                           int low_toggle, int golden_lo, int golden_hi)
{
    rlb_model_set_registers((uint32_t)session_cfg, (uint32_t)capture_cfg, (uint32_t)shift_length,
                            (uint32_t)pattern_count, (uint32_t)reseed_interval,
                            (uint32_t)seed_count, (uint32_t)weight0, (uint32_t)weight1,
                            (uint32_t)low_toggle, (uint32_t)golden_lo, (uint32_t)golden_hi);
}

int rlb_dpi_check_config(int from_sm)
{
    return (int)rlb_model_check_config(from_sm);
}

/* Session data path */
void rlb_dpi_start(void)
{
    rlb_model_start();
}

int rlb_dpi_next_load(svBitVecVal *si, int *phase, int *pulse)
{
    uint32_t vector[RLB_VECTOR_WORDS];
    int loaded = rlb_model_next_load(vector, phase, pulse);

    memcpy(si, vector, sizeof vector);
    return loaded;
}

void rlb_dpi_unload(const svBitVecVal *so, svBitVecVal *chan)
{
    uint32_t vector[RLB_VECTOR_WORDS];

    memcpy(vector, so, sizeof vector);
    *chan = rlb_model_unload(vector);
}

void rlb_dpi_compact(const svBitVecVal *so, svBitVecVal *chan)
{
    uint32_t vector[RLB_VECTOR_WORDS];

    memcpy(vector, so, sizeof vector);
    *chan = rlb_model_compact(vector);
}

long long rlb_dpi_fold(int channels)
{
    return (long long)rlb_model_fold((uint32_t)channels);
}

long long rlb_dpi_signature(void)
{
    return (long long)rlb_model_signature();
}

int rlb_dpi_expect_pass(int sm_missed)
{
    return rlb_model_expect_pass(sm_missed);
}

int rlb_dpi_zero_guard(void)
{
    return rlb_model_zero_guard();
}

long long rlb_dpi_prpg_state(void)
{
    return (long long)rlb_model_prpg_state();
}

int rlb_dpi_reseed_entry(int phase)
{
    return rlb_model_reseed_entry(phase);
}

int rlb_dpi_hold_state(int phase)
{
    return (int)rlb_model_hold_state(phase);
}

int rlb_dpi_hold_groups(int phase)
{
    return (int)rlb_model_hold_groups(phase);
}

void rlb_dpi_expand(long long state, svBitVecVal *data, svBitVecVal *weight, svBitVecVal *offered)
{
    uint32_t data_bits[RLB_VECTOR_WORDS];
    uint32_t weight_bits[RLB_VECTOR_WORDS];
    uint32_t offered_bits[RLB_VECTOR_WORDS];

    rlb_model_expand((uint64_t)state, data_bits, weight_bits, offered_bits);
    memcpy(data, data_bits, sizeof data_bits);
    memcpy(weight, weight_bits, sizeof weight_bits);
    memcpy(offered, offered_bits, sizeof offered_bits);
}

/* Session timeline */
int rlb_dpi_cycle(long long cycle, int *scan_en, int *cut_clk_en, int *bist_active, int *done,
                  int *kind, int *phase, int *index)
{
    return rlb_model_cycle(cycle, scan_en, cut_clk_en, bist_active, done, kind, phase, index);
}

long long rlb_dpi_end_cycle(void)
{
    return rlb_model_end_cycle();
}

int rlb_dpi_period(void)
{
    return rlb_model_period();
}

int rlb_dpi_capture_cycles(void)
{
    return rlb_model_capture_cycles();
}

long long rlb_dpi_first_pulse(int phase)
{
    return rlb_model_first_pulse(phase);
}

long long rlb_dpi_last_pulse(int phase)
{
    return rlb_model_last_pulse(phase);
}

/* Mask table and extra registers */
void rlb_dpi_set_mask_config(int mask_interval, int mask_count)
{
    rlb_model_set_mask_config((uint32_t)mask_interval, (uint32_t)mask_count);
}

void rlb_dpi_set_warmup(int warmup)
{
    rlb_model_set_warmup((uint32_t)warmup);
}

int rlb_dpi_warmup(void)
{
    return rlb_model_warmup();
}

void rlb_dpi_set_mask_word(int entry, int word, int value)
{
    rlb_model_set_mask_word(entry, word, (uint32_t)value);
}

int rlb_dpi_get_mask_word(int entry, int word)
{
    return (int)rlb_model_get_mask_word(entry, word);
}

void rlb_dpi_set_mask(int entry, const svBitVecVal *mask)
{
    uint32_t vector[RLB_VECTOR_WORDS];

    memcpy(vector, mask, sizeof vector);
    rlb_model_set_mask(entry, vector);
}

int rlb_dpi_mask_entry(int pattern)
{
    return rlb_model_mask_entry(pattern);
}

void rlb_dpi_compact_pattern(const svBitVecVal *so, int pattern, svBitVecVal *chan)
{
    uint32_t vector[RLB_VECTOR_WORDS];

    memcpy(vector, so, sizeof vector);
    *chan = rlb_model_compact_pattern(vector, pattern);
}

/* Deterministic mode */
int rlb_dpi_inj_stage(int channel)
{
    return rlb_model_inj_stage(channel);
}

long long rlb_dpi_det_row(int row)
{
    return (long long)rlb_model_det_row(row);
}

long long rlb_dpi_det_step(long long state, int channels)
{
    return (long long)rlb_model_det_step((uint64_t)state, (uint32_t)channels);
}

int rlb_dpi_det_seed_entry(int pattern)
{
    return rlb_model_det_seed_entry(pattern);
}

void rlb_dpi_det_expand(long long state, svBitVecVal *si)
{
    uint32_t vector[RLB_VECTOR_WORDS];

    rlb_model_det_expand((uint64_t)state, vector);
    memcpy(si, vector, sizeof vector);
}

void rlb_dpi_clear_channels(void)
{
    rlb_model_clear_channels();
}

void rlb_dpi_set_channels(int pattern, int step, int channels)
{
    rlb_model_set_channels(pattern, step, (uint32_t)channels);
}

int rlb_dpi_get_channels(int pattern, int step)
{
    return (int)rlb_model_get_channels(pattern, step);
}

int rlb_dpi_det_pulse(int pattern, int pulse, svBitVecVal *si)
{
    uint32_t vector[RLB_VECTOR_WORDS];
    int zeros = rlb_model_det_pulse(pattern, pulse, vector);

    memcpy(si, vector, sizeof vector);
    return zeros;
}

void rlb_dpi_set_sync(long long sync_cycle)
{
    rlb_model_set_sync(sync_cycle);
}

long long rlb_dpi_sync(void)
{
    return rlb_model_sync();
}

long long rlb_dpi_sample_cycle(int pattern, int step)
{
    return rlb_model_sample_cycle(pattern, step);
}

int rlb_dpi_sample_slot(long long cycle, int *pattern, int *step)
{
    return rlb_model_sample_slot(cycle, pattern, step);
}

int rlb_dpi_warmup_rule(int decomp_width, int num_channels, int shift_length)
{
    return rlb_warmup_rule(decomp_width, num_channels, shift_length);
}

/* Cube encoder */
void rlb_dpi_cube_clear(void)
{
    rlb_model_cube_clear();
}

int rlb_dpi_cube_add(int chain, int pulse, int value)
{
    return rlb_model_cube_add(chain, pulse, value);
}

int rlb_dpi_cube_encode(long long seed, int warmup, int shift_length, long long draw_seed,
                        int tries)
{
    return rlb_model_cube_encode((uint64_t)seed, warmup, shift_length, (uint64_t)draw_seed,
                                 tries);
}

int rlb_dpi_cube_channels(int step)
{
    return (int)rlb_model_cube_channels(step);
}

int rlb_dpi_encode_pattern(int pattern, long long draw_seed, int tries)
{
    return rlb_model_encode_pattern(pattern, (uint64_t)draw_seed, tries);
}

/* Signature history */
void rlb_dpi_set_history(int history_cfg)
{
    rlb_model_set_history((uint32_t)history_cfg);
}

int rlb_dpi_hist_due(long long pattern)
{
    return rlb_model_hist_due((long)pattern);
}

void rlb_dpi_hist_clear(void)
{
    rlb_model_hist_clear();
}

int rlb_dpi_hist_count(void)
{
    return rlb_model_hist_count();
}

int rlb_dpi_hist_full(void)
{
    return rlb_model_hist_full();
}

long long rlb_dpi_hist_entry(int entry)
{
    return (long long)rlb_model_hist_entry(entry);
}

long long rlb_dpi_hist_pattern(int entry)
{
    return (long long)rlb_model_hist_pattern(entry);
}

int rlb_dpi_hist_expected(long long patterns)
{
    return rlb_model_hist_expected((long)patterns);
}

/* Session control */
void rlb_dpi_ctrl_reset(void)
{
    rlb_model_ctrl_reset();
}

int rlb_dpi_ctrl_cycle(long long cycle, int requests)
{
    return (int)rlb_model_ctrl_cycle((int64_t)cycle, (unsigned)requests);
}

void rlb_dpi_ctrl_check(int causes, long long end_cycle)
{
    rlb_model_ctrl_check((uint32_t)causes, (int64_t)end_cycle);
}

void rlb_dpi_ctrl_set_match(int match)
{
    rlb_model_ctrl_set_match(match);
}

int rlb_dpi_ctrl_busy(long long cycle)
{
    return rlb_model_ctrl_busy((int64_t)cycle);
}

int rlb_dpi_ctrl_claim(void)
{
    return rlb_model_ctrl_claim();
}

int rlb_dpi_ctrl_status(void)
{
    return (int)rlb_model_ctrl_status();
}

int rlb_dpi_ctrl_cfg_error(void)
{
    return (int)rlb_model_ctrl_cfg_error();
}

int rlb_dpi_ctrl_events(void)
{
    return (int)rlb_model_ctrl_events();
}
