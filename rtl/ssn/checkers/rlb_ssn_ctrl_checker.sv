// Streaming-scan session controller assertions

module rlb_ssn_ctrl_checker
  import rlb_ssn_pkg::*;
#(
    parameter int BUS_WIDTH = 16,
    parameter int NUM_HOSTS = 2,
    parameter host_params_t HOST_IN_LANES = host_params_t'(16'h0404),
    parameter host_params_t HOST_OUT_LANES = host_params_t'(16'h0404),
    parameter int MAX_PACKET_BITS = 256,
    parameter int NETWORK_LATENCY = 9
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               start_request,
    input logic                               start_win,
    input logic                               abort_win,
    input logic                               busy,
    input logic                               ssn_active,
    input logic                               done,
    input logic                               pass,
    input logic                               fail,
    input logic                               aborted,
    input logic                               cfg_err,
    input logic                               start_ignored,
    input logic         [CFG_ERROR_WIDTH-1:0] cfg_error,
    input logic         [ PATTERNS_WIDTH-1:0] progress,
    input logic                               shadow_load,
    input logic                               clear,
    input logic                               ctl_start,
    input logic                               marker,
    input logic                               ctl_abort,
    input logic         [   SETTLE_WIDTH-1:0] settle,
    input session_cfg_t                       session,
    input host_cfg_t                          host_cfg     [NUM_HOSTS],
    input host_result_t                       host_result  [NUM_HOSTS],
    input logic         [      IRQ_WIDTH-1:0] events
);

  // Cycles from the arbitration of a start to ctl.start
  localparam int DECIDE_DELAY = NUM_HOSTS + 2;
  localparam int SINCE_WIDTH = SETTLE_WIDTH + 2;

  logic session_end;
  logic all_finished;
  logic compare_fail;

  assign session_end = events[IRQ_DONE] && !events[IRQ_CFG_ERR];

  // Recompute the end condition from the shadow modes
  always_comb begin
    all_finished = 1'b1;
    compare_fail = 1'b0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (host_cfg[h].mode == MODE_UNLOAD || host_cfg[h].mode == MODE_COMPARE) begin
        all_finished = all_finished && host_result[h].finished;
      end
      if (host_cfg[h].mode == MODE_COMPARE) begin
        compare_fail = compare_fail || host_result[h].fail;
      end
    end
  end

  // Recompute the start check's causes from the shadow configuration
  logic [CFG_ERROR_WIDTH-1:0] own_causes;

  always_comb begin
    int packet_length;
    int window;
    packet_length = int'(session.packet_bits);
    window = capture_window(int'(session.settle), int'(session.pulses));
    own_causes = '0;
    own_causes[ERR_PACKET_BITS] = packet_length < BUS_WIDTH || packet_length > MAX_PACKET_BITS;
    own_causes[ERR_SHIFT_LENGTH] = session.shift_length == '0 ||
        int'(session.shift_length) > MAX_SHIFT_LENGTH;
    own_causes[ERR_PATTERNS] = session.patterns == '0 || int'(session.patterns) > MAX_PATTERNS;
    own_causes[ERR_SETTLE] = session.settle == '0;
    own_causes[ERR_PULSES] = session.pulses == '0 || int'(session.pulses) > MAX_PULSES;
    own_causes[ERR_WINDOW] = (int'(session.capture_packets) + 1) * packet_length <
        window * BUS_WIDTH;
    own_causes[ERR_NO_HOST] = 1'b1;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      logic h_active;
      int   h_low;
      int   h_high;
      h_active = host_cfg[h].mode == MODE_UNLOAD || host_cfg[h].mode == MODE_COMPARE;
      h_low = int'(host_cfg[h].offset);
      h_high = h_low + slice_bits(host_cfg[h]);
      if (h_active) own_causes[ERR_NO_HOST] = 1'b0;
      if (host_cfg[h].mode == MODE_RESERVED) own_causes[ERR_MODE] = 1'b1;
      if (h_active && h_high > packet_length) own_causes[ERR_SLICE_END] = 1'b1;
      if (h_active && (host_cfg[h].in_bits == '0 || int'(host_cfg[h].in_bits) > lane(
              HOST_IN_LANES, h
          ) || host_cfg[h].out_bits == '0 || int'(host_cfg[h].out_bits) > lane(
              HOST_OUT_LANES, h
          )))
        own_causes[ERR_LANES] = 1'b1;
      for (int g = 0; g < NUM_HOSTS; g++) begin
        int g_low;
        int g_high;
        g_low  = int'(host_cfg[g].offset);
        g_high = g_low + slice_bits(host_cfg[g]);
        if (g != h && host_cfg[h].mode == MODE_UNLOAD &&
            (host_cfg[g].mode == MODE_UNLOAD || host_cfg[g].mode == MODE_COMPARE) &&
            h_low < g_high && g_low < h_high)
          own_causes[ERR_OVERLAP] = 1'b1;
      end
    end
  end

  // Keep the session result of the last cycle
  logic ending;
  logic ending_fail_q;
  logic pass_q;
  logic fail_q;

  assign ending = ssn_active && all_finished && !ctl_abort;

  always_ff @(posedge clk) begin
    ending_fail_q <= compare_fail;
    pass_q <= pass;
    fail_q <= fail;
  end

  // Delay the accepted starts to their decision cycle
  logic [DECIDE_DELAY-1:0] start_pipe_q;
  logic decide_due;

  always_ff @(posedge clk) begin
    if (!rst_n) start_pipe_q <= '0;
    else start_pipe_q <= {start_pipe_q[DECIDE_DELAY-2:0], start_win};
  end

  assign decide_due = start_pipe_q[DECIDE_DELAY-1];

  // Count cycles from ctl.start to the marker
  logic armed_q;
  logic [SINCE_WIDTH-1:0] since_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      since_q <= '0;
    end else if (ctl_start) begin
      armed_q <= 1'b1;
      since_q <= SINCE_WIDTH'(1);
    end else begin
      if (marker || ctl_abort) armed_q <= 1'b0;
      if (armed_q) since_q <= since_q + 1'b1;
    end
  end

  // Result ports
  a_pass_fail_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(pass && fail));

  a_done_has_result :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> (pass ^ fail));

  a_result_needs_done :
  assert property (@(posedge clk) disable iff (!rst_n) !done |-> !pass && !fail);

  a_active_done_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(ssn_active && done));

  a_active_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ssn_active |-> busy);

  a_done_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy);

  a_idle_after_reset :
  assert property (@(posedge clk)
      !rst_n |=> !ssn_active && !done && !pass && !fail && !busy && !marker && !ctl_start);

  a_cfg_error_flag :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_err == (cfg_error != '0));

  a_busy_ends :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      busy
  ) && $past(
      rst_n
  ) |-> done || aborted);

  // Interrupt events
  a_done_event :
  assert property (@(posedge clk) disable iff (!rst_n) events[IRQ_DONE] |=> $rose(done));

  a_event_before_done :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(done) |-> $past(events[IRQ_DONE]));

  a_fail_event :
  assert property (@(posedge clk) disable iff (!rst_n) events[IRQ_FAIL] |=> done && fail);

  a_abort_event :
  assert property (@(posedge clk) disable iff (!rst_n) events[IRQ_ABORT] |=> aborted && !busy);

  a_ignored_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      events[IRQ_START_IGNORED] == (start_request && busy));

  // Start arbitration
  a_start_strobes_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_load == start_win && clear == start_win);

  a_start_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_win |-> !busy && start_request);

  a_start_clears :
  assert property (@(posedge clk) disable iff (!rst_n) start_win |=> busy && !done &&
      !ssn_active && cfg_error == '0 && !aborted && !cfg_err && !start_ignored && progress == '0);

  a_ignored_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) start_request && busy |=> start_ignored);

  a_abort_needs_busy :
  assert property (@(posedge clk) disable iff (!rst_n) abort_win |-> busy);

  a_abort_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_abort == abort_win);

  // Check: an outcome in K - 1 unless an abort comes first
  a_decide_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_win ##1 !abort_win [* DECIDE_DELAY] |-> ctl_start ^ events[IRQ_CFG_ERR]);

  a_launch_after_check :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_start |-> decide_due && busy && !abort_win);

  a_refuse_after_check :
  assert property (@(posedge clk) disable iff (!rst_n) events[IRQ_CFG_ERR] |-> decide_due);

  a_launch_legal :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_start |-> own_causes == '0);

  a_refusal_causes :
  assert property (@(posedge clk) disable iff (!rst_n) events[IRQ_CFG_ERR] |=> cfg_error == $past(
      own_causes
  ));

  a_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
      events[IRQ_CFG_ERR] |=> done && fail && !busy && cfg_err && !ssn_active);

  // Marker: once per session, SETTLE + 1 cycles after ctl.start
  a_marker_once :
  assert property (@(posedge clk) disable iff (!rst_n) marker |-> armed_q);

  a_marker_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      marker |-> since_q == SINCE_WIDTH'(settle) + 1'b1);

  a_marker_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      armed_q && since_q == SINCE_WIDTH'(settle) + 1'b1 |-> marker);

  a_active_with_marker :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ssn_active) |-> marker);

  a_marker_active :
  assert property (@(posedge clk) disable iff (!rst_n) marker |-> ssn_active);

  // Abort drain
  a_drain_length :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_abort |=>
      (busy && !ssn_active && !done && !ctl_start) [* NETWORK_LATENCY] ##1
      (!busy && aborted && !done));

  a_drain_no_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_abort |=> (!start_win && !ctl_abort && !clear) [* NETWORK_LATENCY]);

  // Session end
  a_done_all_finished :
  assert property (@(posedge clk) disable iff (!rst_n)
      session_end |-> all_finished && ssn_active && !ctl_abort);

  a_end_when_finished :
  assert property (@(posedge clk) disable iff (!rst_n)
      ssn_active && all_finished && !ctl_abort |=> done && !ssn_active);

  a_session_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      session_end |-> events[IRQ_FAIL] == compare_fail);

  a_end_event :
  assert property (@(posedge clk) disable iff (!rst_n) ending |-> session_end);

  a_end_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      ending |=> !busy && pass == !ending_fail_q && fail == ending_fail_q);

  a_active_until_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      ssn_active && !all_finished && !ctl_abort |=> ssn_active);

  // Result ports hold until the next accepted start
  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && !start_win |=> done && pass == pass_q && fail == fail_q);

  // Progress
  a_progress_step :
  assert property (@(posedge clk) disable iff (!rst_n) !start_win |=> progress == $past(
      progress
  ) || progress == $past(
      progress
  ) + 1'b1);

endmodule

bind rlb_ssn_ctrl rlb_ssn_ctrl_checker #(
    .BUS_WIDTH(BUS_WIDTH),
    .NUM_HOSTS(NUM_HOSTS),
    .HOST_IN_LANES(HOST_IN_LANES),
    .HOST_OUT_LANES(HOST_OUT_LANES),
    .MAX_PACKET_BITS(MAX_PACKET_BITS),
    .NETWORK_LATENCY(NETWORK_LATENCY)
) u_ctrl_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start_request(start_q),
    .start_win(start_win),
    .abort_win(abort_win),
    .busy(busy_q),
    .ssn_active(active_port_q),
    .done(done_q),
    .pass(pass_q),
    .fail(fail_q),
    .aborted(flags_q.aborted),
    .cfg_err(flags_q.cfg_err),
    .start_ignored(flags_q.start_ignored),
    .cfg_error(cfg_error_q),
    .progress(progress_q),
    .shadow_load(cfg.shadow_load),
    .clear(ctl.clear),
    .ctl_start(ctl.start),
    .marker(ctl.marker),
    .ctl_abort(ctl.abort_session),
    .settle(cfg.session.settle),
    .session(cfg.session),
    .host_cfg(cfg.host),
    .host_result(stat.host_result),
    .events(stat.events)
);
