// Streaming-scan scan unit cover points

module rlb_ssn_scan_cover
  import rlb_ssn_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input mode_e                          mode,
    input logic  [      SETTLE_WIDTH-1:0] settle,
    input logic  [      PULSES_WIDTH-1:0] pulses,
    input logic  [SHIFT_LENGTH_WIDTH-1:0] shift_length,
    input logic  [    PATTERNS_WIDTH-1:0] patterns,
    input logic                           ctl_start,
    input logic                           ctl_abort,
    input logic                           rising,
    input logic                           shift_en,
    input logic                           capture_strobe,
    input logic                           in_window,
    input logic                           finishing,
    input logic                           compare_valid,
    input logic                           mismatch,
    input logic                           compare_fail,
    input logic                           fail
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic                  risen_q;
  logic [SETTLE_WIDTH:0] since_rise_q;

  // Count the cycles since scan_en rose at the end of a capture window
  always_ff @(posedge clk) begin
    if (!rst_n || ctl_abort || ctl_start) begin
      risen_q <= 1'b0;
      since_rise_q <= '0;
    end else if (rising) begin
      risen_q <= 1'b1;
      since_rise_q <= '0;
    end else begin
      if (since_rise_q != '1) since_rise_q <= since_rise_q + 1'b1;
      if (shift_en) risen_q <= 1'b0;
    end
  end

  // Sessions that end in each mode and at the length limits
  c_unload_host_finished :
  cover property (finishing && mode == MODE_UNLOAD);

  c_compare_host_finished :
  cover property (finishing && mode == MODE_COMPARE);

  c_shift_length_one :
  cover property (finishing && shift_length == SHIFT_LENGTH_WIDTH'(1));

  c_shift_length_max :
  cover property (finishing && int'(shift_length) == MAX_SHIFT_LENGTH);

  c_patterns_one :
  cover property (finishing && patterns == PATTERNS_WIDTH'(1));

  // Capture windows with each pulse count and the shortest settle
  c_pulses_1 :
  cover property (capture_strobe && pulses == PULSES_WIDTH'(1));

  c_pulses_2 :
  cover property (capture_strobe && pulses == PULSES_WIDTH'(2));

  c_pulses_3 :
  cover property (capture_strobe && pulses == PULSES_WIDTH'(3));

  c_pulses_4 :
  cover property (capture_strobe && pulses == PULSES_WIDTH'(4));

  c_settle_one :
  cover property (capture_strobe && settle == SETTLE_WIDTH'(1));

  // Shifts back to back, and the first shift at the end of the capture window
  c_shift_back_to_back :
  cover property (shift_en && $past(shift_en));

  c_shift_at_window_end :
  cover property (shift_en && risen_q && since_rise_q == (SETTLE_WIDTH + 1)'(settle));

  // Compares that pass, fail first, step the count and mismatch only on masked lanes
  c_compare_pass :
  cover property (compare_valid && !mismatch);

  c_first_fail :
  cover property (compare_fail && !fail);

  c_fail_count_step :
  cover property (compare_fail && fail);

  c_masked_mismatch :
  cover property (compare_valid && mismatch && !compare_fail);

  // Aborts in the capture window
  c_abort_in_capture_window :
  cover property (ctl_abort && in_window);

endmodule

bind rlb_ssn_scan rlb_ssn_scan_cover u_scan_cover (
    .clk(clk),
    .rst_n(rst_n),
    .mode(cfg.host[HOST_INDEX].mode),
    .settle(cfg.session.settle),
    .pulses(cfg.session.pulses),
    .shift_length(cfg.session.shift_length),
    .patterns(cfg.session.patterns),
    .ctl_start(ctl.start),
    .ctl_abort(ctl.abort_session),
    .rising(window_q == WINDOW_RISE),
    .shift_en(shift_en_q),
    .capture_strobe(capture_strobe_q),
    .in_window(window_q != WINDOW_IDLE),
    .finishing(finishing_q && !ctl.abort_session),
    .compare_valid(compare_valid_q),
    .mismatch(((sample_q ^ expected_q) & out_lane_mask_q) != '0),
    .compare_fail(compare_fail),
    .fail(fail_q)
);
