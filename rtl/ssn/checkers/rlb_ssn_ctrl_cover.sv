// Streaming-scan session controller cover points

module rlb_ssn_ctrl_cover
  import rlb_ssn_pkg::*;
#(
    parameter int NUM_HOSTS = 2,
    parameter int NETWORK_LATENCY = 9
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            start_request,
    input logic                            abort_request,
    input logic                            busy,
    input logic                            start_win,
    input logic                            abort_win,
    input logic                            checking,
    input logic                            settling,
    input logic                            running,
    input logic                            draining,
    input logic                            decide,
    input logic                            launch,
    input logic                            refuse_done,
    input logic                            finish_done,
    input logic                            drain_end,
    input logic                            marker,
    input logic                            all_finished,
    input logic                            session_fail,
    input logic                            window_equal,
    input logic      [CFG_ERROR_WIDTH-1:0] causes,
    input logic      [      NUM_HOSTS-1:0] active,
    input logic      [      NUM_HOSTS-1:0] compare,
    input host_cfg_t                       host_cfg     [NUM_HOSTS]
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int SINCE_WIDTH = $clog2(NETWORK_LATENCY + 2);

  logic                   coincide;
  logic                   partial_overlap;
  logic [SINCE_WIDTH-1:0] since_marker_q;

  // Find compare slices that coincide or overlap in part
  always_comb begin
    coincide = 1'b0;
    partial_overlap = 1'b0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      for (int g = h + 1; g < NUM_HOSTS; g++) begin
        if (host_cfg[h].mode == MODE_COMPARE && host_cfg[g].mode == MODE_COMPARE) begin
          if (host_cfg[h].offset == host_cfg[g].offset && slice_bits(
                  host_cfg[h]
              ) == slice_bits(
                  host_cfg[g]
              )) begin
            coincide = 1'b1;
          end else if (int'(host_cfg[h].offset) < int'(host_cfg[g].offset) + slice_bits(
                  host_cfg[g]
              ) && int'(host_cfg[g].offset) < int'(host_cfg[h].offset) + slice_bits(
                  host_cfg[h]
              )) begin
            partial_overlap = 1'b1;
          end
        end
      end
    end
  end

  // Count the cycles since the marker entered the network
  always_ff @(posedge clk) begin
    if (!rst_n || marker) begin
      since_marker_q <= '0;
    end else if (since_marker_q != '1) begin
      since_marker_q <= since_marker_q + 1'b1;
    end
  end

  // Every cause of a refused start
  c_cfg_error_no_host :
  cover property (refuse_done && causes[ERR_NO_HOST]);

  c_cfg_error_packet_bits :
  cover property (refuse_done && causes[ERR_PACKET_BITS]);

  c_cfg_error_slice_end :
  cover property (refuse_done && causes[ERR_SLICE_END]);

  c_cfg_error_lanes :
  cover property (refuse_done && causes[ERR_LANES]);

  c_cfg_error_shift_length :
  cover property (refuse_done && causes[ERR_SHIFT_LENGTH]);

  c_cfg_error_patterns :
  cover property (refuse_done && causes[ERR_PATTERNS]);

  c_cfg_error_settle :
  cover property (refuse_done && causes[ERR_SETTLE]);

  c_cfg_error_pulses :
  cover property (refuse_done && causes[ERR_PULSES]);

  c_cfg_error_window :
  cover property (refuse_done && causes[ERR_WINDOW]);

  c_cfg_error_overlap :
  cover property (refuse_done && causes[ERR_OVERLAP]);

  c_cfg_error_mode :
  cover property (refuse_done && causes[ERR_MODE]);

  // Capture-window inequality accepted at equality, and refused alone
  c_window_at_equality :
  cover property (launch && window_equal);

  c_window_refused_alone :
  cover property (refuse_done && causes == CFG_ERROR_WIDTH'(1 << ERR_WINDOW));

  // Sessions that end in each mode and with broadcast slices
  c_unload_session_end :
  cover property (finish_done && compare == '0);

  c_compare_session_end :
  cover property (finish_done && compare == active);

  c_mixed_session_end :
  cover property (finish_done && compare != '0 && compare != active);

  c_off_host_beside_active :
  cover property (finish_done && active != '1);

  c_broadcast_session_end :
  cover property (finish_done && coincide);

  c_compare_overlap_end :
  cover property (finish_done && partial_overlap);

  c_session_pass :
  cover property (finish_done && !session_fail);

  c_session_fail :
  cover property (finish_done && session_fail);

  // Starts that meet a busy block, an abort or the session end
  c_start_busy :
  cover property (start_request && busy && !draining && !abort_request);

  c_start_in_drain :
  cover property (start_request && draining);

  c_start_with_abort_busy :
  cover property (start_request && abort_win);

  c_start_with_abort_idle :
  cover property (start_request && abort_request && start_win);

  c_start_in_last_busy_cycle :
  cover property (start_request && finish_done);

  c_start_as_done_rises :
  cover property (start_win && $past(finish_done));

  c_start_after_drain :
  cover property (start_win && $past(drain_end));

  // Aborts in each phase of a session
  c_abort_in_check :
  cover property (abort_win && checking && !decide);

  c_abort_meets_decision :
  cover property (abort_request && busy && checking && decide);

  c_abort_meets_refusal :
  cover property (abort_win && checking && decide && causes != '0);

  c_abort_in_settle :
  cover property (abort_win && settling);

  c_abort_marker_in_flight :
  cover property (abort_win && running && since_marker_q < SINCE_WIDTH'(NETWORK_LATENCY));

  c_abort_in_last_busy_cycle :
  cover property (abort_win && running && all_finished);

  c_abort_as_done_rises :
  cover property (abort_request && !start_request && $past(finish_done));

  c_abort_during_drain :
  cover property (abort_request && draining);

  c_idle_abort :
  cover property (abort_request && !busy && !start_request);

  // Reset by rst_n in mid-session
  // These points are written without the reset disable, and each needs rst_n high in the
  // cycle before, so the random state before the first reset cannot hit them.
  c_reset_in_run :
  cover property (disable iff (1'b0) !rst_n && $past(rst_n) && running);

  c_reset_during_drain :
  cover property (disable iff (1'b0) !rst_n && $past(rst_n) && draining);

endmodule

bind rlb_ssn_ctrl rlb_ssn_ctrl_cover #(
    .NUM_HOSTS(NUM_HOSTS),
    .NETWORK_LATENCY(NETWORK_LATENCY)
) u_ctrl_cover (
    .clk(clk),
    .rst_n(rst_n),
    .start_request(start_q),
    .abort_request(abort_q),
    .busy(busy_q),
    .start_win(start_win),
    .abort_win(abort_win),
    .checking(state_q == CTRL_CHECK),
    .settling(state_q == CTRL_SETTLE),
    .running(state_q == CTRL_RUN),
    .draining(state_q == CTRL_DRAIN),
    .decide(step_q == STEP_WIDTH'(DECIDE_STEP)),
    .launch(launch),
    .refuse_done(refuse_done),
    .finish_done(finish_done),
    .drain_end(drain_end),
    .marker(ctl.marker),
    .all_finished(all_finished),
    .session_fail(session_fail),
    .window_equal(product_q + PRODUCT_WIDTH'(cfg.session.packet_bits) ==
                  PRODUCT_WIDTH'(window_bits_q)),
    .causes(causes_q),
    .active(active_q),
    .compare(compare_q),
    .host_cfg(cfg.host)
);
