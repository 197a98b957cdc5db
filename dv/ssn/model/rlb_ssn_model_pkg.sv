// Streaming-scan network reference model imports
package rlb_ssn_model_pkg;

  // Not every testbench uses every constant
  /* verilator lint_off UNUSEDPARAM */
  localparam int SSM_SIDE_DUT = 0;
  localparam int SSM_SIDE_MODEL = 1;

  localparam int SSM_MODE_OFF = 0;
  localparam int SSM_MODE_UNLOAD = 1;
  localparam int SSM_MODE_COMPARE = 2;

  localparam int SSM_STATE_NONE = 0;
  localparam int SSM_STATE_CHECKING = 1;
  localparam int SSM_STATE_REFUSED = 2;
  localparam int SSM_STATE_RUNNING = 3;
  localparam int SSM_STATE_ENDED = 4;
  localparam int SSM_STATE_ABORTED = 5;
  /* verilator lint_on UNUSEDPARAM */

  // Every function is the C symbol ssm_dpi_<name> in rlb_ssn_model_dpi.c and
  // calls ssm_<name> of rlb_ssn_model.h. Cycles are longint, bus words longint
  // (bits above BUS_WIDTH zero), lane groups int.

  // Build
  import "DPI-C" ssm_dpi_build = function int ssm_build(
    input int bus_width,
    input int num_hosts,
    input int max_packet_bits);
  import "DPI-C" ssm_dpi_host = function int ssm_host(
    input int h,
    input int in_lanes,
    input int out_lanes,
    input int hop_stages);
  import "DPI-C" ssm_dpi_network_latency = function int ssm_network_latency();
  import "DPI-C" ssm_dpi_host_delay = function int ssm_host_delay(input int h);

  // Shadow configuration of the next session
  import "DPI-C" ssm_dpi_set_session = function void ssm_set_session(
    input int packet_bits,
    input int shift_length,
    input int capture_packets,
    input int patterns,
    input int settle,
    input int pulses);
  import "DPI-C" ssm_dpi_set_host = function void ssm_set_host(
    input int h,
    input int mode,
    input int offset,
    input int in_bits,
    input int out_bits);
  import "DPI-C" ssm_dpi_cfg_check = function int ssm_cfg_check();
  import "DPI-C" ssm_dpi_window = function int ssm_window();
  import "DPI-C" ssm_dpi_slice_bits = function int ssm_slice_bits(input int h);
  import "DPI-C" ssm_dpi_total_packets = function longint ssm_total_packets();
  import "DPI-C" ssm_dpi_total_words = function longint ssm_total_words();

  // Cycles: ssm_cycle once per cycle in order, CTRL writes with their decision cycle
  import "DPI-C" ssm_dpi_cycle = function int ssm_cycle(
    input longint cycle,
    input int rst_n,
    input longint in_data,
    input int in_valid);
  import "DPI-C" ssm_dpi_ctrl_write = function void ssm_ctrl_write(
    input longint cycle,
    input int start_request,
    input int abort_request);

  // Predicted outputs of the cycle of the last ssm_cycle call
  import "DPI-C" ssm_dpi_expect_host = function int ssm_expect_host(
    input int h,
    input longint cycle,
    output int scan_en,
    output int shift_en,
    output int capture_en,
    output int chan_in);
  import "DPI-C" ssm_dpi_expect_out = function int ssm_expect_out(
    input longint cycle,
    output int valid,
    output longint data);
  import "DPI-C" ssm_dpi_expect_top = function int ssm_expect_top(
    input longint cycle,
    output int ssn_active,
    output int done,
    output int pass,
    output int fail);
  import "DPI-C" ssm_dpi_expect_result = function int ssm_expect_result(
    input int h,
    input longint cycle,
    output int finished,
    output int fail,
    output int fail_count,
    output int first_pattern,
    output int first_shift,
    output int first_mask);
  import "DPI-C" ssm_dpi_expect_compare = function int ssm_expect_compare(
    input int h,
    input longint cycle,
    output longint sample,
    output int fail_lanes);
  import "DPI-C" ssm_dpi_status_at = function int ssm_status_at(input longint cycle);
  import "DPI-C" ssm_dpi_cfg_error_at = function int ssm_cfg_error_at(input longint cycle);
  import "DPI-C" ssm_dpi_progress_at = function int ssm_progress_at(input longint cycle);
  import "DPI-C" ssm_dpi_irq_events = function int ssm_irq_events(input longint cycle);

  // Last session
  import "DPI-C" ssm_dpi_session_state = function int ssm_session_state();
  import "DPI-C" ssm_dpi_request_cycle = function longint ssm_request_cycle();
  import "DPI-C" ssm_dpi_k_cycle = function longint ssm_k_cycle();
  import "DPI-C" ssm_dpi_b_cycle = function longint ssm_b_cycle();
  import "DPI-C" ssm_dpi_a_cycle = function longint ssm_a_cycle();
  import "DPI-C" ssm_dpi_e_cycle = function longint ssm_e_cycle();
  import "DPI-C" ssm_dpi_q_cycle = function longint ssm_q_cycle();
  import "DPI-C" ssm_dpi_idle_cycle = function longint ssm_idle_cycle();
  import "DPI-C" ssm_dpi_words_taken = function longint ssm_words_taken();
  import "DPI-C" ssm_dpi_starts_ignored = function int ssm_starts_ignored();

  // Cores, both sides alike unless a side is given
  import "DPI-C" ssm_dpi_core_length = function int ssm_core_length(
    input int h,
    input int lane,
    input int length);
  import "DPI-C" ssm_dpi_core_fill = function void ssm_core_fill(
    input int h,
    input int seed);
  import "DPI-C" ssm_dpi_core_stuck = function int ssm_core_stuck(
    input int h,
    input int side,
    input int lane,
    input int position,
    input int value);
  import "DPI-C" ssm_dpi_core_bit = function int ssm_core_bit(
    input int h,
    input int side,
    input int lane,
    input int position);
  import "DPI-C" ssm_dpi_core_differ = function int ssm_core_differ(input int h);
  import "DPI-C" ssm_dpi_dut_chan_out = function int ssm_dut_chan_out(input int h);
  import "DPI-C" ssm_dpi_dut_core = function int ssm_dut_core(
    input int h,
    input longint cycle,
    input int scan_en,
    input int shift_en,
    input int capture_en,
    input int chan_in);
  import "DPI-C" ssm_dpi_dut_errors = function int ssm_dut_errors();

  // Session stream
  import "DPI-C" ssm_dpi_stream_make = function longint ssm_stream_make(
    input int seed,
    input int mask_mode);
  import "DPI-C" ssm_dpi_stream_word = function longint ssm_stream_word(input longint n);
  import "DPI-C" ssm_dpi_stream_flip = function int ssm_stream_flip(
    input int h,
    input longint sample,
    input int lane);

  // Test hooks
  import "DPI-C" ssm_dpi_test_preset_count = function void ssm_test_preset_count(
    input int h,
    input int count);

  // Model errors
  import "DPI-C" ssm_dpi_model_errors = function int ssm_model_errors();
  import "DPI-C" ssm_dpi_error_text = function string ssm_error_text();

endpackage
