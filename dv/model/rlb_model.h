/* Rancocas-LBIST reference model */
#ifndef RLB_MODEL_H
#define RLB_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Vector layout: chain i is bit (i % 32) of word i / 32, as in svBitVecVal */
#define RLB_MAX_CHAINS 2048
#define RLB_MAX_CHANNELS 32
#define RLB_MAX_DOMAINS 8
#define RLB_MAX_GROUPS 32
#define RLB_MAX_SEEDS 16
#define RLB_MAX_MASKS 64
#define RLB_MAX_WARMUP 64
#define RLB_HIST_ENTRIES 64
#define RLB_VECTOR_WORDS (RLB_MAX_CHAINS / 32)

/* Hold-select register */
#define RLB_HOLD_SEED 0x9E3779B9u
#define RLB_HOLD_MASK 0x00400007u

/* Timeline pulse kinds */
#define RLB_PULSE_NONE 0
#define RLB_PULSE_SHIFT 1
#define RLB_PULSE_CAPTURE 2

/* CFG_ERROR bits */
#define RLB_CFG_SHIFT_LENGTH (1u << 0)
#define RLB_CFG_PATTERN_COUNT (1u << 1)
#define RLB_CFG_SETTLE (1u << 2)
#define RLB_CFG_DOMAINS (1u << 3)
#define RLB_CFG_RESEED (1u << 4)
#define RLB_CFG_ZERO_SEED (1u << 5)
#define RLB_CFG_WEIGHT (1u << 6)
#define RLB_CFG_MODE (1u << 7)
#define RLB_CFG_MASK (1u << 8)
#define RLB_CFG_WARMUP (1u << 9)

/* Encoder results */
#define RLB_ENCODE_OK 0
#define RLB_ENCODE_CONFLICT (-1)
#define RLB_ENCODE_ZERO (-2)
#define RLB_ENCODE_RANGE (-3)

/* One care bit of a test cube: chain_si[chain] in pulse k of the pattern */
struct rlb_care_bit {
    int chain;
    int pulse;
    int value;
};

/* Stateless helpers */
uint64_t rlb_galois_step(uint64_t x, uint64_t mask, int width);
uint64_t rlb_binomial(int n, int k);
uint64_t rlb_poly(int degree, int index);
uint64_t rlb_seed_reset_value(int entry, int decomp_width);
int rlb_ps_tap_count(int width, int rows);
uint64_t rlb_ps_row_for(int width, int rows, int row);
int rlb_tree_stages_for(int num_chains, int num_channels);
int rlb_inj_stage(int channel, int num_channels, int decomp_width);
int rlb_warmup_rule(int decomp_width, int num_channels, int shift_length);

/*
 * Build the model for one parameter set. Returns 0, or -1 when a parameter
 * is outside its supported range or the phase shifter cannot be built.
 * Seeds take their reset values and the configuration is cleared.
 */
int rlb_model_build(int num_chains, int max_chain_length, int longest_chain, int num_channels,
                    int prpg_width, int decomp_width, int misr_width, int num_domains,
                    int num_groups, int seed_entries, int mask_entries);
int rlb_model_num_chains(void);
int rlb_model_num_channels(void);
int rlb_model_decomp_width(void);
int rlb_model_shift_length(void);
int rlb_model_tree_stages(void);
int rlb_model_unload_latency(void);
uint64_t rlb_model_ps_row(int row);

/* Seed table as the session sees it, masked to DECOMP_WIDTH */
void rlb_model_reset_seeds(void);
uint64_t rlb_model_seed_reset(int entry);
void rlb_model_set_seed(int entry, uint64_t value);
uint64_t rlb_model_get_seed(int entry);

/*
 * Shadow configuration. Each field is cut to its register width, and bits of
 * domains and groups that the build does not implement are dropped.
 */
void rlb_model_set_config(int mode, int prpg_poly, int misr_poly, int reseed_en, int mask_en,
                          int shift_div, int settle, int domain_en, int pulses, int stagger,
                          int gap, int shift_length, int pattern_count, int reseed_interval,
                          int seed_count, uint32_t weight0, uint32_t weight1, uint32_t low_toggle,
                          uint64_t golden);
void rlb_model_set_registers(uint32_t session_cfg, uint32_t capture_cfg, uint32_t shift_length,
                             uint32_t pattern_count, uint32_t reseed_interval,
                             uint32_t seed_count, uint32_t weight0, uint32_t weight1,
                             uint32_t low_toggle, uint32_t golden_lo, uint32_t golden_hi);
uint32_t rlb_model_check_config(int from_sm);

/*
 * Shadowed registers beyond set_config, cut to their widths. set_config and
 * set_registers leave them as they are, and build clears them.
 */
void rlb_model_set_mask_config(uint32_t mask_interval, uint32_t mask_count);
void rlb_model_set_warmup(uint32_t warmup);
int rlb_model_warmup(void);

/*
 * Mask table, MASK_ENTRIES entries of NUM_CHAINS bits in vector layout. The
 * model clears it at build, unlike the RAM. mask_entry gives m(p), or -1
 * with MASK_EN clear. compact_pattern is compact with the mask of pattern p
 * applied, as the response to p is unloaded in S(p + 1).
 */
void rlb_model_set_mask_word(int entry, int word, uint32_t value);
uint32_t rlb_model_get_mask_word(int entry, int word);
void rlb_model_set_mask(int entry, const uint32_t *mask);
int rlb_model_mask_entry(int pattern);
uint32_t rlb_model_compact_pattern(const uint32_t *so, int pattern);

/*
 * Session data path. next_load returns 1 with the chain_si vector of the next
 * shift pulse, S0 pulse 0 first, and 0 once SP is done. unload takes the
 * observed chain_so vector of one pulse of S1 to SP, in order, steps the MISR
 * and returns the channel bits that chan_out shows D cycles later.
 */
void rlb_model_start(void);
int rlb_model_next_load(uint32_t *si, int *phase, int *pulse);
uint32_t rlb_model_unload(const uint32_t *so);
uint32_t rlb_model_compact(const uint32_t *so);
uint64_t rlb_model_fold(uint32_t channels);
uint64_t rlb_model_signature(void);
int rlb_model_expect_pass(int sm_missed);
int rlb_model_zero_guard(void);
uint64_t rlb_model_prpg_state(void);
int rlb_model_reseed_entry(int phase);
uint32_t rlb_model_hold_state(int phase);
uint32_t rlb_model_hold_groups(int phase);
void rlb_model_expand(uint64_t state, uint32_t *data, uint32_t *weight, uint32_t *offered);

/*
 * Deterministic mode. A step n of pattern p (1 to W + L) injects the channel
 * word v[p][n], bit c for channel c. det_row is phase-shifter row r over all
 * DECOMP_WIDTH stages, det_step one ring step without the zero guard.
 */
int rlb_model_inj_stage(int channel);
uint64_t rlb_model_det_row(int row);
uint64_t rlb_model_det_step(uint64_t state, uint32_t channels);
int rlb_model_det_seed_entry(int pattern);
void rlb_model_det_expand(uint64_t state, uint32_t *si);

/*
 * Channel store that a deterministic session (MODE 1) loads from. next_load
 * then gives the chain_si of every pulse from the stored words, and det_pulse
 * gives pulse k of pattern p directly. Words that were never set are zero.
 * Changing W or L clears the store.
 */
void rlb_model_clear_channels(void);
void rlb_model_set_channels(int pattern, int step, uint32_t channels);
uint32_t rlb_model_get_channels(int pattern, int step);
int rlb_model_det_pulse(int pattern, int pulse, uint32_t *si);

/*
 * Load of one pattern from a seed value, pulse k at si + k * RLB_VECTOR_WORDS,
 * channels[n - 1] = v[n]. Returns the number of ring states that were zero
 * (seed and steps 1 to W + L). With guard set, a zero state becomes 1 as in
 * the block. With guard clear the load is exactly the linear map M.
 */
int rlb_model_det_load(uint64_t seed, int warmup, int length, const uint32_t *channels, int guard,
                       uint32_t *si);

/*
 * Linear map M over DECOMP_WIDTH + NUM_CHANNELS * (W + L) variables: seed bit
 * j is variable j, v[n][c] is DECOMP_WIDTH + (n - 1) * NUM_CHANNELS + c.
 * det_column is the impulse response of one variable, laid out as det_load.
 */
int rlb_model_det_variables(int warmup, int length);
void rlb_model_det_column(int variable, int warmup, int length, uint32_t *si);

/*
 * GF(2) encoder. Finds channels (W + L words) that reproduce every care bit
 * from the seed, with the free variables drawn from draw_seed. A draw whose
 * ring trajectory passes through zero is redrawn up to tries times. Returns
 * an RLB_ENCODE_ code.
 */
int rlb_model_encode(uint64_t seed, int warmup, int length, const struct rlb_care_bit *care,
                     int count, uint64_t draw_seed, int tries, uint32_t *channels);

/*
 * The same encoder with a cube built one care bit at a time (for DPI).
 * cube_encode keeps the solution for cube_channels. encode_pattern encodes
 * the cube for pattern p of the configured session (seed entry e(p), W and
 * L) and on success writes it to the channel store.
 */
void rlb_model_cube_clear(void);
int rlb_model_cube_add(int chain, int pulse, int value);
int rlb_model_cube_encode(uint64_t seed, int warmup, int length, uint64_t draw_seed, int tries);
uint32_t rlb_model_cube_channels(int step);
int rlb_model_encode_pattern(int pattern, uint64_t draw_seed, int tries);

/*
 * Signature history. set_history takes the shadowed HISTORY_CFG (K [4:0],
 * HIST_EN [8]); build clears it. The snapshot of pattern p is due when
 * HIST_EN is set and p + 1 is a multiple of 2^K. unload takes it once the
 * last pulse of that pattern's unload is in, into entry HIST_COUNT while
 * fewer than 64 are kept, and full is set with entry 63. hist_clear clears
 * the count and full at a start that wins arbitration (start clears them as
 * well) and leaves the entries. hist_expected is the count that a whole
 * session of P patterns leaves.
 */
void rlb_model_set_history(uint32_t history_cfg);
int rlb_model_hist_enabled(void);
int rlb_model_hist_exponent(void);
int rlb_model_hist_due(long pattern);
void rlb_model_hist_clear(void);
int rlb_model_hist_count(void);
int rlb_model_hist_full(void);
uint64_t rlb_model_hist_entry(int entry);
long rlb_model_hist_pattern(int entry);
int rlb_model_hist_expected(long patterns);

/*
 * Session timeline, cycles counted from B. kind is RLB_PULSE_SHIFT with phase
 * p and pulse k, or RLB_PULSE_CAPTURE with window p and the pulse number of
 * the pulsing domains. Returns 0 for a negative cycle.
 */
int rlb_model_cycle(int64_t cycle, int *scan_en, int *cut_clk_en, int *bist_active, int *done,
                    int *kind, int *phase, int *index);
int64_t rlb_model_end_cycle(void);
int rlb_model_period(void);
int rlb_model_capture_cycles(void);
int64_t rlb_model_first_pulse(int phase);
int64_t rlb_model_last_pulse(int phase);

/*
 * Deterministic timeline. set_sync gives Y, the sync cycle from B (1 until
 * set). With MODE 1 the pulses and the end above follow F0 = Y + (W + 1)N + 4.
 * sample_cycle is the cycle from B in which v[p][n] is sampled, and
 * sample_slot returns 1 with p and n when a cycle is a sample cycle.
 */
void rlb_model_set_sync(int64_t sync_cycle);
int64_t rlb_model_sync(void);
int64_t rlb_model_sample_cycle(int pattern, int step);
int rlb_model_sample_slot(int64_t cycle, int *pattern, int *step);

/* Request kinds, by the cycle they are requested in */
#define RLB_REQ_APB_START (1u << 0)
#define RLB_REQ_SM_START (1u << 1)
#define RLB_REQ_ABORT (1u << 2)

/* Outcome of one arbitration */
#define RLB_ARB_START (1u << 0)
#define RLB_ARB_FROM_SM (1u << 1)
#define RLB_ARB_IGNORED (1u << 2)
#define RLB_ARB_SM_MISSED (1u << 3)
#define RLB_ARB_ABORT (1u << 4)
#define RLB_ARB_IDLE_ABORT (1u << 5)

/* STATUS bits that session control sets */
#define RLB_STATUS_BUSY (1u << 0)
#define RLB_STATUS_DONE (1u << 1)
#define RLB_STATUS_PASS (1u << 2)
#define RLB_STATUS_FAIL (1u << 3)
#define RLB_STATUS_ABORTED (1u << 4)
#define RLB_STATUS_CFG_ERR (1u << 5)
#define RLB_STATUS_SM_SESSION (1u << 6)
#define RLB_STATUS_SIG_MATCH (1u << 7)
#define RLB_STATUS_SM_MISSED (1u << 8)

/* IRQ_STATUS events that session control raises */
#define RLB_IRQ_DONE (1u << 0)
#define RLB_IRQ_FAIL (1u << 1)
#define RLB_IRQ_ABORT (1u << 2)
#define RLB_IRQ_CFG_ERR (1u << 3)
#define RLB_IRQ_START_IGNORED (1u << 4)

/*
 * Session control: arbitration, the busy window, the result on done, pass
 * and fail, and the STATUS, CFG_ERROR and IRQ_STATUS changes of requests.
 * Call ctrl_cycle once for every cycle in order, with the RLB_REQ_ bits of
 * the requests whose request cycle is the cycle before. It applies what
 * earlier cycles decided for this cycle, then arbitrates, and returns the
 * RLB_ARB_ bits. ctrl_check gives the start check of the last winning start
 * (CFG_ERROR causes, and E when accepted) before its cycle B, and can move E
 * later. ctrl_set_match gives the signature comparison before E. status,
 * cfg_error and events describe the cycle last stepped. ZERO_GUARD and
 * HIST_FULL are left to the data path.
 */
void rlb_model_ctrl_reset(void);
unsigned rlb_model_ctrl_cycle(int64_t cycle, unsigned requests);
void rlb_model_ctrl_check(uint32_t causes, int64_t end_cycle);
void rlb_model_ctrl_set_match(int match);
int rlb_model_ctrl_busy(int64_t cycle);
int rlb_model_ctrl_claim(void);
uint32_t rlb_model_ctrl_status(void);
uint32_t rlb_model_ctrl_cfg_error(void);
uint32_t rlb_model_ctrl_events(void);

#ifdef __cplusplus
}
#endif

#endif
