// Scan unit assertions

module rlb_ssn_scan_checker
  import rlb_ssn_pkg::*;
#(
    parameter int IN_WIDTH = 4
) (
    input logic clk,
    input logic rst_n,
    input mode_e mode,
    input logic [SETTLE_WIDTH-1:0] settle,
    input logic [PULSES_WIDTH-1:0] pulses,
    input logic ctl_clear,
    input logic ctl_start,
    input logic ctl_abort,
    input logic slice_valid,
    input kind_e kind,
    input logic last_shift,
    input logic [IN_WIDTH-1:0] chan_in,
    input logic scan_en,
    input logic shift_en,
    input logic capture_en,
    input host_result_t result,
    input logic capture,
    input logic [LANE_COUNT_WIDTH-1:0] in_bits,
    input logic [MAX_SLICE_BITS-1:0] slice
);

  localparam int RUN_WIDTH = SETTLE_WIDTH + 1;

  typedef logic [RUN_WIDTH-1:0] run_t;

  logic active;
  logic in_session;
  logic halted;
  logic reset_q;
  run_t high_run;
  run_t low_run;
  logic shift_slice;
  logic last_slice;
  logic trailer_slice;

  logic [IN_WIDTH-1:0] slice_lanes;

  assign active = mode == MODE_UNLOAD || mode == MODE_COMPARE;

  // Take the IN bits of the slice, with the lanes from IN_BITS up low
  always_comb begin
    for (int index = 0; index < IN_WIDTH; index++) begin
      slice_lanes[index] = index < int'(in_bits) && slice[index];
    end
  end

  // Track the session, the abort and the reset
  always_ff @(posedge clk) begin
    reset_q <= !rst_n;
    if (!rst_n) begin
      in_session <= 1'b0;
      halted <= 1'b0;
    end else begin
      if (ctl_abort) begin
        in_session <= 1'b0;
        halted <= 1'b1;
      end else if (ctl_start) begin
        in_session <= active;
      end
      if (ctl_clear) halted <= 1'b0;
    end
  end

  // Count the cycles for which scan_en has been high or low
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_run <= '0;
      low_run  <= '0;
    end else begin
      high_run <= !scan_en ? '0 : (high_run == '1 ? high_run : high_run + 1'b1);
      low_run  <= scan_en ? '0 : (low_run == '1 ? low_run : low_run + 1'b1);
    end
  end

  assign shift_slice = slice_valid && kind == KIND_SHIFT && in_session && !ctl_abort;
  assign last_slice = shift_slice && last_shift;
  assign trailer_slice = slice_valid && kind == KIND_TRAILER && in_session && !ctl_abort;

  // Keep shifts inside scan_en and out of its settle time
  a_shift_scan_en :
  assert property (@(posedge clk) disable iff (!rst_n) shift_en |-> scan_en && high_run >= run_t'(
      settle
  ))
  else $error("shift_en while scan_en is low or settling");

  a_capture_scan_en :
  assert property (@(posedge clk) disable iff (!rst_n) capture_en |-> !scan_en)
  else $error("capture_en while scan_en is high");

  // Check the capture window
  a_settle_before_capture :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      capture_en
  ) |-> low_run == run_t'(settle))
  else $error("scan_en not low for exactly SETTLE cycles before the first capture pulse");

  for (genvar n = 1; n <= MAX_PULSES; n++) begin : g_pulses
    a_pulse_count :
    assert property (@(posedge clk) disable iff (!rst_n || reset_q || ctl_abort || halted) $rose(
        capture_en
    ) && int'(pulses) == n |-> capture_en [* n] ##1 !capture_en)
    else $error("capture window without exactly CAPTURE_PULSES pulses");
  end

  a_scan_en_after_capture :
  assert property (@(posedge clk) disable iff (!rst_n || reset_q || ctl_abort || halted) $fell(
      capture_en
  ) |-> !scan_en ##1 scan_en)
  else $error("scan_en did not rise one cycle after the last capture pulse");

  a_window_start :
  assert property (@(posedge clk) disable iff (!rst_n || reset_q || ctl_abort || halted)
      last_slice |=> shift_en ##1 !scan_en)
  else $error("scan_en did not fall after the last shift of a load");

  a_scan_en_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      scan_en
  ) |-> $past(
      ctl_abort
  ) || $past(
      last_slice, 2
  ) || $rose(
      result.finished
  ) || $past(
      !rst_n
  ))
  else $error("scan_en fell outside a capture window, a finish or an abort");

  a_capture_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) capture == $rose(capture_en))
  else $error("capture strobe not in the first pulse of a window");

  // Shift once for every shift slice
  a_shift_per_slice :
  assert property (@(posedge clk) disable iff (!rst_n) shift_slice |=> shift_en)
  else $error("no shift after a shift slice");

  a_chan_in_slice :
  assert property (@(posedge clk) disable iff (!rst_n) shift_slice |=> chan_in == $past(
      slice_lanes
  ))
  else $error("chan_in does not carry the IN bits of the shift's slice");

  a_shift_only_after_slice :
  assert property (@(posedge clk) disable iff (!rst_n) shift_en |-> $past(shift_slice))
  else $error("shift_en without a shift slice");

  a_chan_in_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      chan_in
  ) |-> shift_en || $past(
      ctl_start
  ) || $past(
      !rst_n
  ))
  else $error("chan_in changed outside a shift");

  // Keep the core idle outside a session
  a_idle_outside_session :
  assert property (@(posedge clk) disable iff (!rst_n) !in_session || result.finished |->
      !scan_en && !shift_en && !capture_en)
  else $error("core-side pulse or scan_en outside a session");

  a_start :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_start && !ctl_abort |=> chan_in == '0
      && scan_en == $past(
      active
  ) && !shift_en && !capture_en)
  else $error("start did not raise scan_en or zero chan_in");

  // Check the failing-compare count
  a_count_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) !ctl_clear |=> result.fail_count >= $past(
      result.fail_count
  ))
  else $error("failing-compare count decreased within a session");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !ctl_clear |=>
      {1'b0, result.fail_count} <= {1'b0, $past(
      result.fail_count
  )} + 1'b1)
  else $error("failing-compare count rose by more than one");

  a_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n) result.fail_count == '1 && !ctl_clear |=>
      result.fail_count == '1)
  else $error("failing-compare count left its maximum");

  a_fail_count :
  assert property (@(posedge clk) disable iff (!rst_n) result.fail == (result.fail_count != '0))
  else $error("fail flag and failing-compare count disagree");

  // Freeze the results after an abort
  a_abort_results :
  assert property (@(posedge clk) disable iff (!rst_n) halted && !ctl_clear |=> $stable(result))
  else $error("results changed after an abort");

  a_abort_core :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_abort |=> !scan_en && !shift_en
      && !capture_en && $stable(
      chan_in
  ))
  else $error("core-side outputs not stopped by an abort");

  // Finish only after the trailer
  a_finished_after_trailer :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      result.finished
  ) |-> $past(
      trailer_slice, 3
  ))
  else $error("finished without a trailer slice");

  a_finished_holds :
  assert property (@(posedge clk) disable iff (!rst_n) result.finished && !ctl_clear |=>
      result.finished)
  else $error("finished fell within a session");

  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_clear |=> result == '0)
  else $error("results not zero after clear");

  // Check the reset values
  a_reset :
  assert property (@(posedge clk) !rst_n |=> !scan_en && !shift_en && !capture_en
      && chan_in == '0 && result == '0 && !capture)
  else $error("core side or results not idle after reset");

endmodule

bind rlb_ssn_scan rlb_ssn_scan_checker #(
    .IN_WIDTH(IN_WIDTH)
) u_scan_checker (
    .clk(clk),
    .rst_n(rst_n),
    .mode(cfg.host[HOST_INDEX].mode),
    .settle(cfg.session.settle),
    .pulses(cfg.session.pulses),
    .ctl_clear(ctl.clear),
    .ctl_start(ctl.start),
    .ctl_abort(ctl.abort_session),
    .slice_valid(scan.slice_valid),
    .kind(scan.kind),
    .last_shift(scan.last_shift),
    .chan_in(chan_in),
    .scan_en(scan_en),
    .shift_en(shift_en),
    .capture_en(capture_en),
    .result(result.result),
    .capture(result.capture),
    .in_bits(cfg.host[HOST_INDEX].in_bits),
    .slice(scan.slice)
);
