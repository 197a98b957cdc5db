// Streaming-scan session controller proof harness

module rlb_ssn_formal_ctrl
  import rlb_ssn_pkg::*;
#(
    parameter int BUS_WIDTH = 8,
    parameter int NUM_HOSTS = 2,
    parameter host_params_t HOST_IN_LANES = host_params_t'(16'h0302),
    parameter host_params_t HOST_OUT_LANES = host_params_t'(16'h0103),
    parameter int MAX_PACKET_BITS = 16,
    parameter int NETWORK_LATENCY = 9
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         apb_start,
    input logic                         apb_abort,
    input session_cfg_t                 session,
    input host_cfg_t                    host     [NUM_HOSTS],
    input logic         [NUM_HOSTS-1:0] finished,
    input logic         [NUM_HOSTS-1:0] host_fail,
    input logic         [NUM_HOSTS-1:0] capture
);

  localparam int DECIDE_DELAY = NUM_HOSTS + 2;
  localparam int DRAIN_WIDTH = $clog2(NETWORK_LATENCY + 2);

  rlb_ssn_formal_ctrl_unit #(
      .BUS_WIDTH(BUS_WIDTH),
      .NUM_HOSTS(NUM_HOSTS),
      .HOST_IN_LANES(HOST_IN_LANES),
      .HOST_OUT_LANES(HOST_OUT_LANES),
      .MAX_PACKET_BITS(MAX_PACKET_BITS),
      .NETWORK_LATENCY(NETWORK_LATENCY)
  ) unit (
      .clk(clk),
      .rst_n(rst_n),
      .apb_start(apb_start),
      .apb_abort(apb_abort),
      .session(session),
      .host(host),
      .finished(finished),
      .host_fail(host_fail),
      .capture(capture)
  );

  // Recompute the start check from the specification's causes
  // The product C * PACKET_BITS is registered in the first cycle of the check, where the
  // controller takes its own. Yosys maps the two onto one multiplier cell, so the solver
  // compares registers instead of matching two multipliers at full width.
  logic [CFG_ERROR_WIDTH-1:0] causes;
  logic [31:0] capture_product_q;

  always_comb begin
    int   packet_length;
    int   window;
    logic any_active;
    packet_length = int'(session.packet_bits);
    window = 2 * int'(session.settle) + int'(session.pulses) + 2;
    any_active = 1'b0;
    causes = '0;
    causes[ERR_PACKET_BITS] = packet_length < BUS_WIDTH || packet_length > MAX_PACKET_BITS;
    causes[ERR_SHIFT_LENGTH] = session.shift_length == '0 ||
        int'(session.shift_length) > MAX_SHIFT_LENGTH;
    causes[ERR_PATTERNS] = session.patterns == '0 || int'(session.patterns) > MAX_PATTERNS;
    causes[ERR_SETTLE] = session.settle == '0;
    causes[ERR_PULSES] = session.pulses == '0 || int'(session.pulses) > MAX_PULSES;
    causes[ERR_WINDOW] = longint'(capture_product_q) + longint'(packet_length) <
        longint'(window * BUS_WIDTH);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      logic h_active;
      int   h_low;
      int   h_high;
      h_active = host[h].mode == MODE_UNLOAD || host[h].mode == MODE_COMPARE;
      h_low = int'(host[h].offset);
      h_high = h_low + slice_bits(host[h]);
      any_active = any_active || h_active;
      if (host[h].mode == MODE_RESERVED) causes[ERR_MODE] = 1'b1;
      if (h_active && h_high > packet_length) causes[ERR_SLICE_END] = 1'b1;
      if (h_active && (host[h].in_bits == '0 || int'(host[h].in_bits) > lane(
              HOST_IN_LANES, h
          ) || host[h].out_bits == '0 || int'(host[h].out_bits) > lane(
              HOST_OUT_LANES, h
          )))
        causes[ERR_LANES] = 1'b1;
      for (int g = 0; g < NUM_HOSTS; g++) begin
        logic g_active;
        int   g_low;
        int   g_high;
        g_active = host[g].mode == MODE_UNLOAD || host[g].mode == MODE_COMPARE;
        g_low = int'(host[g].offset);
        g_high = g_low + slice_bits(host[g]);
        if (g != h && h_active && g_active && host[h].mode == MODE_UNLOAD && h_low < g_high &&
            g_low < h_high)
          causes[ERR_OVERLAP] = 1'b1;
      end
    end
    causes[ERR_NO_HOST] = !any_active;
  end

  // Follow the requests and the abort drain
  logic                    abort_q;
  logic                    start_q;
  logic [DECIDE_DELAY-1:0] check_line;
  logic                    draining;
  logic [ DRAIN_WIDTH-1:0] drain_count;
  logic                    refused_q;
  logic                    acting;
  logic                    busy;

  assign busy   = unit.stat_bus.status.busy;
  assign acting = abort_q && busy && !draining;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
      start_q <= 1'b0;
      check_line <= '0;
      draining <= 1'b0;
      drain_count <= '0;
      refused_q <= 1'b0;
    end else begin
      abort_q <= apb_abort;
      start_q <= apb_start;
      check_line <= acting ? '0 : {check_line[DECIDE_DELAY-2:0], unit.cfg_bus.shadow_load};
      refused_q <= unit.stat_bus.events[IRQ_CFG_ERR];
      if (acting) begin
        draining <= 1'b1;
        drain_count <= DRAIN_WIDTH'(NETWORK_LATENCY);
      end else if (draining) begin
        if (drain_count == '0) draining <= 1'b0;
        else drain_count <= drain_count - 1'b1;
      end
    end
  end

  // Register the product where the controller takes its own
  always_ff @(posedge clk) begin
    if (check_line[0]) capture_product_q <= 32'(session.capture_packets) * 32'(session.packet_bits);
  end

  // Check the start: a launch only for a legal configuration, and a refusal with its causes
  always_comb begin
    if (unit.initialized && rst_n) begin
      start_only_idle : assert (!unit.cfg_bus.shadow_load || (start_q && !busy));
      start_outcome :
      assert (unit.ctl_bus.start == (check_line[DECIDE_DELAY-1] && !acting && causes == '0));
      refuse_outcome :
      assert (unit.stat_bus.events[IRQ_CFG_ERR] ==
              (check_line[DECIDE_DELAY-1] && !acting && causes != '0));
    end
    if (unit.initialized && rst_n && refused_q) begin
      refuse_causes : assert (unit.stat_bus.cfg_error == causes && unit.done && unit.fail && !busy);
    end
  end

  // Check the abort: idle at once, and a drain of NETWORK_LATENCY cycles
  always_comb begin
    if (unit.initialized && rst_n) begin
      abort_strobe : assert (unit.ctl_bus.abort_session == acting);
      abort_idle :
      assert (!draining || (!unit.ssn_active && !unit.done && !unit.ctl_bus.start &&
                            !unit.ctl_bus.marker));
      drain_busy : assert (!(draining && drain_count != '0) || busy);
      drain_no_start : assert (!(draining && drain_count != '0) || !unit.cfg_bus.shadow_load);
      drain_event : assert (unit.stat_bus.events[IRQ_ABORT] == (draining && drain_count == 1));
      drain_end :
      assert (!(draining && drain_count == '0) || (!busy && unit.stat_bus.status.aborted));
    end
  end

  // Tie the controller's state to the harness, so that induction needs no long trace
  localparam int STATE_IDLE = 0;
  localparam int STATE_CHECK = 1;
  localparam int STATE_RUN = 3;
  localparam int STATE_DRAIN = 4;

  always_comb begin
    if (unit.initialized && rst_n) begin
      lemma_busy : assert (busy == (int'(unit.dut.state_q) != STATE_IDLE));
      lemma_state : assert (int'(unit.dut.state_q) <= STATE_DRAIN);
      lemma_done : assert (!(unit.done && busy));
      lemma_active : assert (unit.ssn_active == (int'(unit.dut.state_q) == STATE_RUN));
      lemma_check : assert ((int'(unit.dut.state_q) == STATE_CHECK) == (check_line != '0));
      lemma_check_one : assert ((check_line & (check_line - 1'b1)) == '0);
      lemma_drain :
      assert ((int'(unit.dut.state_q) == STATE_DRAIN) == (draining && drain_count != '0));
      lemma_drain_count :
      assert (!(draining && drain_count != '0) || int'(unit.dut.drain_q) == int'(drain_count) - 1);
    end
  end

  for (genvar k = 0; k < DECIDE_DELAY; k++) begin : g_step
    always_comb begin
      if (unit.initialized && rst_n && check_line[k]) begin
        lemma_step : assert (int'(unit.dut.step_q) == k);
      end
    end
  end

endmodule
