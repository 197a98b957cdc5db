// Reference model imports
package rlb_model_pkg;

  // Not every testbench uses every constant
  /* verilator lint_off UNUSEDPARAM */
  localparam int MODEL_MAX_CHAINS = 2048;
  localparam int MODEL_MAX_CHANNELS = 32;

  localparam int PULSE_NONE = 0;
  localparam int PULSE_SHIFT = 1;
  localparam int PULSE_CAPTURE = 2;

  localparam int ENCODE_OK = 0;
  localparam int ENCODE_CONFLICT = -1;
  localparam int ENCODE_ZERO = -2;
  localparam int ENCODE_RANGE = -3;

  localparam int REQ_APB_START = 1;
  localparam int REQ_SM_START = 2;
  localparam int REQ_ABORT = 4;

  localparam int ARB_START = 1;
  localparam int ARB_FROM_SM = 2;
  localparam int ARB_IGNORED = 4;
  localparam int ARB_SM_MISSED = 8;
  localparam int ARB_ABORT = 16;
  localparam int ARB_IDLE_ABORT = 32;
  /* verilator lint_on UNUSEDPARAM */

  // Build and tables
  // Every function is the C symbol rlb_dpi_<name> in rlb_model_dpi.c. The
  // build returns 0, or -1 for an unsupported parameter set, and resets the
  // seed table to its reset values and the configuration to zero.
  import "DPI-C" rlb_dpi_build = function int rlb_model_build(
    input int num_chains,
    input int max_chain_length,
    input int longest_chain,
    input int num_channels,
    input int prpg_width,
    input int decomp_width,
    input int misr_width,
    input int num_domains,
    input int num_groups,
    input int seed_entries,
    input int mask_entries);
  import "DPI-C" rlb_dpi_tree_stages = function int rlb_model_tree_stages();
  import "DPI-C" rlb_dpi_unload_latency = function int rlb_model_unload_latency();
  import "DPI-C" rlb_dpi_ps_row = function longint rlb_model_ps_row(input int row);
  import "DPI-C" rlb_dpi_poly = function longint rlb_model_poly(
    input int degree,
    input int index);
  import "DPI-C" rlb_dpi_galois_step = function longint rlb_model_galois_step(
    input longint x,
    input longint mask,
    input int width);
  import "DPI-C" rlb_dpi_seed_reset_value = function longint rlb_model_seed_reset_value(
    input int entry);

  // Seed table and shadow configuration
  import "DPI-C" rlb_dpi_reset_seeds = function void rlb_model_reset_seeds();
  import "DPI-C" rlb_dpi_set_seed = function void rlb_model_set_seed(
    input int entry,
    input longint value);
  import "DPI-C" rlb_dpi_get_seed = function longint rlb_model_get_seed(input int entry);
  import "DPI-C" rlb_dpi_set_config = function void rlb_model_set_config(
    input int mode,
    input int prpg_poly,
    input int misr_poly,
    input int reseed_en,
    input int mask_en,
    input int shift_div,
    input int settle,
    input int domain_en,
    input int pulses,
    input int stagger,
    input int gap,
    input int shift_length,
    input int pattern_count,
    input int reseed_interval,
    input int seed_count,
    input int weight0,
    input int weight1,
    input int low_toggle,
    input longint golden);
  import "DPI-C" rlb_dpi_set_registers = function void rlb_model_set_registers(
    input int session_cfg,
    input int capture_cfg,
    input int shift_length,
    input int pattern_count,
    input int reseed_interval,
    input int seed_count,
    input int weight0,
    input int weight1,
    input int low_toggle,
    input int golden_lo,
    input int golden_hi);
  import "DPI-C" rlb_dpi_check_config = function int rlb_model_check_config(input int from_sm);

  // Session data path
  // next_load returns 1 with the chain_si vector of the next shift pulse
  // (S0 pulse 0 first), and 0 once SP is complete. unload takes the chain_so
  // vector of one pulse of S1 to SP in order and steps the MISR.
  import "DPI-C" rlb_dpi_start = function void rlb_model_start();
  import "DPI-C" rlb_dpi_next_load = function int rlb_model_next_load(
    output bit [MODEL_MAX_CHAINS-1:0] si,
    output int phase,
    output int pulse);
  import "DPI-C" rlb_dpi_unload = function void rlb_model_unload(
    input  bit [  MODEL_MAX_CHAINS-1:0] so,
    output bit [MODEL_MAX_CHANNELS-1:0] chan);
  import "DPI-C" rlb_dpi_compact = function void rlb_model_compact(
    input  bit [  MODEL_MAX_CHAINS-1:0] so,
    output bit [MODEL_MAX_CHANNELS-1:0] chan);
  import "DPI-C" rlb_dpi_fold = function longint rlb_model_fold(input int channels);
  import "DPI-C" rlb_dpi_signature = function longint rlb_model_signature();
  import "DPI-C" rlb_dpi_expect_pass = function int rlb_model_expect_pass(input int sm_missed);
  import "DPI-C" rlb_dpi_zero_guard = function int rlb_model_zero_guard();
  import "DPI-C" rlb_dpi_prpg_state = function longint rlb_model_prpg_state();
  import "DPI-C" rlb_dpi_reseed_entry = function int rlb_model_reseed_entry(input int phase);
  import "DPI-C" rlb_dpi_hold_state = function int rlb_model_hold_state(input int phase);
  import "DPI-C" rlb_dpi_hold_groups = function int rlb_model_hold_groups(input int phase);
  import "DPI-C" rlb_dpi_expand = function void rlb_model_expand(
    input longint state,
    output bit [MODEL_MAX_CHAINS-1:0] data,
    output bit [MODEL_MAX_CHAINS-1:0] weight,
    output bit [MODEL_MAX_CHAINS-1:0] offered);

  // Session timeline, cycle 0 is B
  // first_pulse and last_pulse give F and T of a shift phase from B.
  // hold_state is the hold-select register used in S(phase).
  // kind is PULSE_NONE, PULSE_SHIFT (phase p, pulse k) or PULSE_CAPTURE
  // (window p, pulse k of each pulsing domain). Returns 0 for a negative cycle.
  import "DPI-C" rlb_dpi_cycle = function int rlb_model_cycle(
    input longint cycle,
    output int scan_en,
    output int cut_clk_en,
    output int bist_active,
    output int done,
    output int kind,
    output int phase,
    output int index);
  import "DPI-C" rlb_dpi_end_cycle = function longint rlb_model_end_cycle();
  import "DPI-C" rlb_dpi_period = function int rlb_model_period();
  import "DPI-C" rlb_dpi_capture_cycles = function int rlb_model_capture_cycles();
  import "DPI-C" rlb_dpi_first_pulse = function longint rlb_model_first_pulse(input int phase);
  import "DPI-C" rlb_dpi_last_pulse = function longint rlb_model_last_pulse(input int phase);

  // Shadowed registers beyond set_config, and the mask table
  // set_config and set_registers leave MASK_INTERVAL, MASK_COUNT and WARMUP
  // as they are. mask_entry returns m(p), or -1 with MASK_EN clear, and
  // compact_pattern applies the mask of pattern p. unload applies the mask
  // of the pattern whose response it takes.
  import "DPI-C" rlb_dpi_set_mask_config = function void rlb_model_set_mask_config(
    input int mask_interval,
    input int mask_count);
  import "DPI-C" rlb_dpi_set_warmup = function void rlb_model_set_warmup(input int warmup);
  import "DPI-C" rlb_dpi_warmup = function int rlb_model_warmup();
  import "DPI-C" rlb_dpi_set_mask_word = function void rlb_model_set_mask_word(
    input int entry,
    input int word,
    input int value);
  import "DPI-C" rlb_dpi_get_mask_word = function int rlb_model_get_mask_word(
    input int entry,
    input int word);
  import "DPI-C" rlb_dpi_set_mask = function void rlb_model_set_mask(
    input int entry,
    input bit [MODEL_MAX_CHAINS-1:0] mask);
  import "DPI-C" rlb_dpi_mask_entry = function int rlb_model_mask_entry(input int pattern);
  import "DPI-C" rlb_dpi_compact_pattern = function void rlb_model_compact_pattern(
    input  bit [  MODEL_MAX_CHAINS-1:0] so,
    input  int                          pattern,
    output bit [MODEL_MAX_CHANNELS-1:0] chan);

  // Deterministic mode
  // Step n of pattern p (1 to W + L) injects channel word v[p][n]. The
  // channel store holds v for a MODE 1 session: next_load and det_pulse read
  // it. sample_cycle gives the cycle from B in which chan_in is sampled for
  // v[p][n], after set_sync has given the sync cycle Y from B. det_pulse
  // returns the number of zero ring states up to that pulse.
  import "DPI-C" rlb_dpi_inj_stage = function int rlb_model_inj_stage(input int channel);
  import "DPI-C" rlb_dpi_det_row = function longint rlb_model_det_row(input int row);
  import "DPI-C" rlb_dpi_det_step = function longint rlb_model_det_step(
    input longint state,
    input int channels);
  import "DPI-C" rlb_dpi_det_seed_entry = function int rlb_model_det_seed_entry(input int pattern);
  import "DPI-C" rlb_dpi_det_expand = function void rlb_model_det_expand(
    input longint state,
    output bit [MODEL_MAX_CHAINS-1:0] si);
  import "DPI-C" rlb_dpi_clear_channels = function void rlb_model_clear_channels();
  import "DPI-C" rlb_dpi_set_channels = function void rlb_model_set_channels(
    input int pattern,
    input int step,
    input int channels);
  import "DPI-C" rlb_dpi_get_channels = function int rlb_model_get_channels(
    input int pattern,
    input int step);
  import "DPI-C" rlb_dpi_det_pulse = function int rlb_model_det_pulse(
    input int pattern,
    input int pulse,
    output bit [MODEL_MAX_CHAINS-1:0] si);
  import "DPI-C" rlb_dpi_set_sync = function void rlb_model_set_sync(input longint sync_cycle);
  import "DPI-C" rlb_dpi_sync = function longint rlb_model_sync();
  import "DPI-C" rlb_dpi_sample_cycle = function longint rlb_model_sample_cycle(
    input int pattern,
    input int step);
  import "DPI-C" rlb_dpi_sample_slot = function int rlb_model_sample_slot(
    input longint cycle,
    output int pattern,
    output int step);
  import "DPI-C" rlb_dpi_warmup_rule = function int rlb_model_warmup_rule(
    input int decomp_width,
    input int num_channels,
    input int shift_length);

  // Cube encoder
  // Add care bits (chain, pulse k, value) with cube_add, then cube_encode
  // with a seed value, or encode_pattern for pattern p of the configured
  // session, which also writes the solution to the channel store. Both
  // return ENCODE_OK or a negative ENCODE_ code.
  import "DPI-C" rlb_dpi_cube_clear = function void rlb_model_cube_clear();
  import "DPI-C" rlb_dpi_cube_add = function int rlb_model_cube_add(
    input int chain,
    input int pulse,
    input int value);
  import "DPI-C" rlb_dpi_cube_encode = function int rlb_model_cube_encode(
    input longint seed,
    input int warmup,
    input int shift_length,
    input longint draw_seed,
    input int tries);
  import "DPI-C" rlb_dpi_cube_channels = function int rlb_model_cube_channels(input int step);
  import "DPI-C" rlb_dpi_encode_pattern = function int rlb_model_encode_pattern(
    input int pattern,
    input longint draw_seed,
    input int tries);

  // Signature history
  // set_history takes the shadowed HISTORY_CFG. unload takes the snapshot of
  // a due pattern with its last unload pulse, so a rise of hist_count after
  // unload marks a snapshot that the block writes D cycles later.
  // hist_clear clears the count and full flag and keeps the entries.
  import "DPI-C" rlb_dpi_set_history = function void rlb_model_set_history(input int history_cfg);
  import "DPI-C" rlb_dpi_hist_due = function int rlb_model_hist_due(input longint pattern);
  import "DPI-C" rlb_dpi_hist_clear = function void rlb_model_hist_clear();
  import "DPI-C" rlb_dpi_hist_count = function int rlb_model_hist_count();
  import "DPI-C" rlb_dpi_hist_full = function int rlb_model_hist_full();
  import "DPI-C" rlb_dpi_hist_entry = function longint rlb_model_hist_entry(input int entry);
  import "DPI-C" rlb_dpi_hist_pattern = function longint rlb_model_hist_pattern(input int entry);
  import "DPI-C" rlb_dpi_hist_expected = function int rlb_model_hist_expected(
    input longint patterns);

  // Session control
  // ctrl_cycle steps one cycle, in order, with the REQ_ bits of the requests
  // of the cycle before, and returns the ARB_ bits of its arbitration. Give
  // the start check with ctrl_check (CFG_ERROR causes, E from the first
  // cycle) before B, and the signature comparison with ctrl_set_match before
  // E. status (STATUS bits 8:0), cfg_error and events (IRQ_STATUS bits 4:0
  // set in the cycle) describe the cycle last stepped.
  import "DPI-C" rlb_dpi_ctrl_reset = function void rlb_model_ctrl_reset();
  import "DPI-C" rlb_dpi_ctrl_cycle = function int rlb_model_ctrl_cycle(
    input longint cycle,
    input int requests);
  import "DPI-C" rlb_dpi_ctrl_check = function void rlb_model_ctrl_check(
    input int causes,
    input longint end_cycle);
  import "DPI-C" rlb_dpi_ctrl_set_match = function void rlb_model_ctrl_set_match(input int match);
  import "DPI-C" rlb_dpi_ctrl_busy = function int rlb_model_ctrl_busy(input longint cycle);
  import "DPI-C" rlb_dpi_ctrl_claim = function int rlb_model_ctrl_claim();
  import "DPI-C" rlb_dpi_ctrl_status = function int rlb_model_ctrl_status();
  import "DPI-C" rlb_dpi_ctrl_cfg_error = function int rlb_model_ctrl_cfg_error();
  import "DPI-C" rlb_dpi_ctrl_events = function int rlb_model_ctrl_events();

endpackage
