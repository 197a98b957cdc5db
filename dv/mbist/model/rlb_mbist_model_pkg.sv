// SRAM BIST reference model imports
package rlb_mbist_model_pkg;

  // Not every testbench uses every constant
  /* verilator lint_off UNUSEDPARAM */
  localparam int MBM_SIDE_DUT = 0;
  localparam int MBM_SIDE_MODEL = 1;

  // Fault kinds, see rlb_mbist_model.h for the meaning of value and param
  localparam int MBM_FAULT_STUCK = 0;
  localparam int MBM_FAULT_TRANSITION = 1;
  localparam int MBM_FAULT_AD_NONE = 2;
  localparam int MBM_FAULT_AD_ALSO = 3;
  localparam int MBM_FAULT_AD_SHARE = 4;
  localparam int MBM_FAULT_INVERSION = 5;
  localparam int MBM_FAULT_IDEMPOTENT = 6;
  localparam int MBM_FAULT_STATE = 7;
  localparam int MBM_FAULT_READ_DISTURB = 8;
  localparam int MBM_FAULT_RETENTION = 9;

  localparam int MBM_PASS_GO_NO_GO = 0;
  localparam int MBM_PASS_ANALYSIS = 1;
  localparam int MBM_PASS_RETEST = 2;
  /* verilator lint_on UNUSEDPARAM */

  // Every function is the C symbol mbm_dpi_<name> in rlb_mbist_model_dpi.c and
  // calls mbm_<name> of rlb_mbist_model.h. Cycles are longint.

  // Build
  import "DPI-C" mbm_dpi_build = function int mbm_build(input int num_mems);
  import "DPI-C" mbm_dpi_mem = function int mbm_mem(
    input int m,
    input int rows,
    input int col_mux,
    input int data_width,
    input int spare_rows,
    input int spare_ios,
    input int read_latency);
  import "DPI-C" mbm_dpi_max_rl = function int mbm_max_rl();
  import "DPI-C" mbm_dpi_read_latency = function int mbm_read_latency(input int m);
  import "DPI-C" mbm_dpi_num_bit_bg = function int mbm_num_bit_bg();
  import "DPI-C" mbm_dpi_background_reset = function int mbm_background_reset();
  import "DPI-C" mbm_dpi_algo_reset = function int mbm_algo_reset(input int e);

  // Contents and faults, both sides alike
  import "DPI-C" mbm_dpi_fill = function void mbm_fill(input int seed);
  import "DPI-C" mbm_dpi_fault = function int mbm_fault(
    input int m,
    input int kind,
    input int victim_row,
    input int victim_col,
    input int victim_bit,
    input int aggressor_row,
    input int aggressor_col,
    input int aggressor_bit,
    input int value,
    input longint param);
  import "DPI-C" mbm_dpi_clear_faults = function void mbm_clear_faults(input int m);
  import "DPI-C" mbm_dpi_cell = function int mbm_cell(
    input int m,
    input int side,
    input int row,
    input int col,
    input int bit_index);
  import "DPI-C" mbm_dpi_set_cell = function void mbm_set_cell(
    input int m,
    input int side,
    input int row,
    input int col,
    input int bit_index,
    input int value);
  import "DPI-C" mbm_dpi_compare_sides = function int mbm_compare_sides(input int m);

  // DUT side, once per cycle per memory with the pins of that cycle
  import "DPI-C" mbm_dpi_dut_cycle = function longint mbm_dut_cycle(
    input int m,
    input longint cycle,
    input int test_en,
    input int ce,
    input int we,
    input int addr,
    input longint wdata,
    input int row_en,
    input int row_addr0,
    input int row_addr1,
    input int io_en,
    input int io_index0,
    input int io_index1);
  import "DPI-C" mbm_dpi_dut_errors = function int mbm_dut_errors();

  // Register values as software wrote them
  import "DPI-C" mbm_dpi_set_cfg = function void mbm_set_cfg(
    input int session_cfg,
    input int background,
    input int pause_cycles);
  import "DPI-C" mbm_dpi_set_algo = function void mbm_set_algo(
    input int e,
    input int word);
  import "DPI-C" mbm_dpi_set_repair = function void mbm_set_repair(
    input int m,
    input int row0,
    input int row1,
    input int io);
  import "DPI-C" mbm_dpi_cfg_check = function int mbm_cfg_check();

  // Session prediction, abort_q -1 for none
  import "DPI-C" mbm_dpi_predict = function int mbm_predict(
    input longint r_cycle,
    input int from_sm,
    input longint abort_q);
  import "DPI-C" mbm_dpi_reset_at = function int mbm_reset_at(input longint cycle);
  import "DPI-C" mbm_dpi_note_sm_missed = function void mbm_note_sm_missed(input longint request_cycle);

  // Expected values per cycle
  import "DPI-C" mbm_dpi_expect = function int mbm_expect(
    input int m,
    input longint cycle,
    output int test_en,
    output int ce,
    output int we,
    output int addr,
    output longint wdata,
    output int row_en,
    output int row_addr0,
    output int row_addr1,
    output int io_en,
    output int io_index0,
    output int io_index1);
  import "DPI-C" mbm_dpi_expect_read = function longint mbm_expect_read(
    input int m,
    input longint cycle);
  import "DPI-C" mbm_dpi_expect_top = function int mbm_expect_top(
    input longint cycle,
    output int bist_active,
    output int done,
    output int pass,
    output int fail);
  import "DPI-C" mbm_dpi_status_at = function int mbm_status_at(input longint cycle);
  import "DPI-C" mbm_dpi_irq_events = function int mbm_irq_events(input longint cycle);
  import "DPI-C" mbm_dpi_mem_fails_at = function int mbm_mem_fails_at(
    input int m,
    input longint cycle);
  import "DPI-C" mbm_dpi_log_count_at = function int mbm_log_count_at(input longint cycle);
  import "DPI-C" mbm_dpi_log_dropped_at = function int mbm_log_dropped_at(input longint cycle);

  // Session results
  import "DPI-C" mbm_dpi_begin_cycle = function longint mbm_begin_cycle();
  import "DPI-C" mbm_dpi_end_cycle = function longint mbm_end_cycle();
  import "DPI-C" mbm_dpi_aborted = function int mbm_aborted();
  import "DPI-C" mbm_dpi_pass = function int mbm_pass();
  import "DPI-C" mbm_dpi_fail = function int mbm_fail();
  import "DPI-C" mbm_dpi_status = function int mbm_status();
  import "DPI-C" mbm_dpi_cfg_error = function int mbm_cfg_error();
  import "DPI-C" mbm_dpi_mem_status = function int mbm_mem_status(input int m);
  import "DPI-C" mbm_dpi_mem_fails = function int mbm_mem_fails(input int m);
  import "DPI-C" mbm_dpi_log_count = function int mbm_log_count();
  import "DPI-C" mbm_dpi_log_entry = function int mbm_log_entry(
    input int i,
    output int head0,
    output int head1,
    output int mask_lo,
    output int mask_hi);
  import "DPI-C" mbm_dpi_log_dropped = function int mbm_log_dropped();
  import "DPI-C" mbm_dpi_repair_word = function int mbm_repair_word(
    input int m,
    input int k);

  // Passes and fail events
  import "DPI-C" mbm_dpi_pass_count = function int mbm_pass_count();
  import "DPI-C" mbm_dpi_pass_info = function int mbm_pass_info(
    input int i,
    output longint first_cycle,
    output longint first_slot,
    output longint last_slot,
    output longint slots,
    output int mems,
    output int kind,
    output int round);
  import "DPI-C" mbm_dpi_event_count = function int mbm_event_count();
  import "DPI-C" mbm_dpi_event = function int mbm_event(
    input int i,
    output longint cycle,
    output int m,
    output longint mask,
    output int row,
    output int col,
    output int tags,
    output int logged);

  // Repair analysis and the independent search
  import "DPI-C" mbm_dpi_fails_clear = function void mbm_fails_clear();
  import "DPI-C" mbm_dpi_fails_add = function void mbm_fails_add(
    input int row,
    input longint mask);
  import "DPI-C" mbm_dpi_analyze_map = function int mbm_analyze_map(
    input int spare_rows,
    input int spare_ios,
    input int good_rows,
    input int good_ios,
    output int rows_used,
    output int ios_used);
  import "DPI-C" mbm_dpi_search_map = function int mbm_search_map(
    input int good_rows,
    input int good_ios);

  // Model errors
  import "DPI-C" mbm_dpi_model_errors = function int mbm_model_errors();
  import "DPI-C" mbm_dpi_error_text = function string mbm_error_text();

endpackage
