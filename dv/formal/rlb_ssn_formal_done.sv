// Streaming-scan session end proof harness

module rlb_ssn_formal_done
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

  // Recompute the end condition from the shadow modes
  logic [NUM_HOSTS-1:0] active;
  logic [NUM_HOSTS-1:0] compare;
  logic                 all_finished;
  logic                 compare_fail;

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      active[h]  = host[h].mode == MODE_UNLOAD || host[h].mode == MODE_COMPARE;
      compare[h] = host[h].mode == MODE_COMPARE;
    end
  end

  assign all_finished = (finished & active) == active;
  assign compare_fail = (host_fail & compare) != '0;

  // Keep FINISHED to the hosts' contract
  // A host clears its results at ctl.clear and sets FINISHED only in a session, after
  // ssn_active has risen. FAIL stays free.
  logic                 previous_run;
  logic                 previous_clear;
  logic [NUM_HOSTS-1:0] previous_finished;

  always_ff @(posedge clk) begin
    previous_run <= rst_n && unit.ssn_active;
    previous_clear <= !rst_n || unit.ctl_bus.clear;
    previous_finished <= finished;
  end

  always_comb begin
    if (unit.initialized) begin
      finished_cleared : assume (!previous_clear || finished == '0);
      finished_in_session : assume (previous_run || (finished & ~previous_finished) == '0);
    end
  end

  // Follow the end of each session
  logic ending;
  logic ending_q;
  logic fail_q;
  logic run_q;
  logic unfinished_q;
  logic abort_q;
  logic refused_q;
  logic done_q;
  logic pass_hold_q;
  logic fail_hold_q;
  logic start_q;
  logic rst_n_q;

  assign ending = unit.ssn_active && all_finished && !unit.ctl_bus.abort_session;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    ending_q <= ending;
    fail_q <= compare_fail;
    run_q <= unit.ssn_active;
    unfinished_q <= !all_finished;
    abort_q <= unit.ctl_bus.abort_session;
    refused_q <= unit.stat_bus.events[IRQ_CFG_ERR];
    done_q <= unit.done;
    pass_hold_q <= unit.pass;
    fail_hold_q <= unit.fail;
    start_q <= unit.cfg_bus.shadow_load;
  end

  // Check the end: done and the result one cycle after the last host finishes
  always_comb begin
    if (unit.initialized && rst_n) begin
      end_event :
      assert ((unit.stat_bus.events[IRQ_DONE] && !unit.stat_bus.events[IRQ_CFG_ERR]) == ending);
      end_fail_event : assert (!ending || unit.stat_bus.events[IRQ_FAIL] == compare_fail);
      busy_in_session : assert (!unit.ssn_active || (unit.stat_bus.status.busy && !unit.done));
    end
    if (unit.initialized && rst_n && rst_n_q) begin
      end_result :
      assert (!ending_q || (unit.done && unit.pass == !fail_q && unit.fail == fail_q &&
                            !unit.ssn_active && !unit.stat_bus.status.busy &&
                            unit.stat_bus.status.done && unit.stat_bus.status.pass == unit.pass &&
                            unit.stat_bus.status.fail == unit.fail &&
                            !unit.stat_bus.status.active));
      active_until_end : assert (!(run_q && unfinished_q && !abort_q) || unit.ssn_active);
      done_only_at_end : assert (!(unit.done && !done_q) || ending_q || refused_q);
      result_held :
      assert (!(done_q && !start_q) ||
              (unit.done && unit.pass == pass_hold_q && unit.fail == fail_hold_q));
    end
  end

  // Reach a passing and a failing session end, and a result held after it
  always_comb begin
    if (unit.initialized && rst_n && rst_n_q) begin
      cover (ending_q && unit.pass);
      cover (ending_q && unit.fail);
      cover (unit.done && done_q && !ending_q && !refused_q && unit.pass);
    end
  end

endmodule
