// Streaming-scan failing-compare count proof harness

module rlb_ssn_formal_count
  import rlb_ssn_pkg::*;
#(
    parameter int IN_LANES  = 2,
    parameter int OUT_LANES = 2,
    parameter int NUM_HOSTS = 2
) (
    input logic                              clk,
    input logic                              rst_n,
    input session_cfg_t                      session,
    input host_cfg_t                         host,
    input logic                              clear,
    input logic                              start,
    input logic                              abort,
    input logic                              leave,
    input logic                              slice_valid,
    input kind_e                             kind,
    input logic                              last_shift,
    input logic         [MAX_SLICE_BITS-1:0] slice,
    input logic         [     OUT_LANES-1:0] chan_out
);

  typedef logic [FAIL_COUNT_WIDTH-1:0] count_t;

  // Cycles from the clear of an accepted start to its ctl.start
  localparam int CHECK_CYCLES = NUM_HOSTS + 2;
  localparam int CHECK_WIDTH = $clog2(CHECK_CYCLES + 1);

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_CHECK,
    PHASE_RUN,
    PHASE_DRAIN
  } phase_e;

  rlb_ssn_cfg_if #(.NUM_HOSTS(1)) cfg_bus ();

  rlb_ssn_ctl_if #(.NUM_HOSTS(1)) ctl_bus ();

  rlb_ssn_scan_if scan_bus ();

  rlb_ssn_result_if result_bus ();

  logic [IN_LANES-1:0] chan_in;
  logic                scan_en;
  logic                shift_en;
  logic                capture_en;

  rlb_ssn_scan #(
      .HOST_INDEX(0),
      .IN_LANES  (IN_LANES),
      .OUT_LANES (OUT_LANES),
      .IN_WIDTH  (IN_LANES),
      .OUT_WIDTH (OUT_LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_bus.host_side),
      .ctl(ctl_bus.host_side),
      .scan(scan_bus.scan),
      .result(result_bus.host_side),
      .chan_in(chan_in),
      .scan_en(scan_en),
      .shift_en(shift_en),
      .capture_en(capture_en),
      .chan_out(chan_out)
  );

  // Drive the interfaces from the free inputs
  assign cfg_bus.session = session;
  assign cfg_bus.host[0] = host;
  assign cfg_bus.shadow_load = clear;

  assign ctl_bus.clear = clear;
  assign ctl_bus.start = start;
  assign ctl_bus.abort_session = abort;
  assign ctl_bus.marker = 1'b0;
  assign ctl_bus.capture = result_bus.capture;

  assign scan_bus.slice_valid = slice_valid;
  assign scan_bus.kind = kind;
  assign scan_bus.last_shift = last_shift;
  assign scan_bus.slice = slice;

  // Follow the controller's session phase
  // Every register of the unit and the phase start from any value, and reset is a free
  // input, so the count can begin anywhere up to its maximum.
  phase_e                   phase_q;
  logic   [CHECK_WIDTH-1:0] check_count_q;
  logic                     trailer_seen_q;
  logic                     decide;

  assign decide = phase_q == PHASE_CHECK && check_count_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= PHASE_IDLE;
      check_count_q <= '0;
    end else begin
      unique case (phase_q)
        PHASE_IDLE: begin
          if (clear) begin
            phase_q <= PHASE_CHECK;
            check_count_q <= CHECK_WIDTH'(CHECK_CYCLES - 1);
          end
        end
        PHASE_CHECK: begin
          check_count_q <= check_count_q - CHECK_WIDTH'(check_count_q != '0);
          if (abort) phase_q <= PHASE_DRAIN;
          else if (start) phase_q <= PHASE_RUN;
          else if (decide) phase_q <= PHASE_IDLE;
        end
        PHASE_RUN: begin
          if (abort) phase_q <= PHASE_DRAIN;
          else if (leave) phase_q <= PHASE_IDLE;
        end
        PHASE_DRAIN: begin
          if (leave) phase_q <= PHASE_IDLE;
        end
        default: phase_q <= PHASE_IDLE;
      endcase
    end
  end

  // Note the trailer of the session
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      trailer_seen_q <= 1'b0;
    end else if (slice_valid && kind == KIND_TRAILER) begin
      trailer_seen_q <= 1'b1;
    end
  end

  // Keep the previous cycle for the transition checks
  logic         previous_valid = 1'b0;
  logic         previous_reset;
  logic         previous_clear;
  session_cfg_t previous_session;
  host_cfg_t    previous_host;
  count_t       previous_count;
  logic         previous_fail;
  logic         count_checked = 1'b0;
  logic         count_zeroed = 1'b0;
  logic         reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    previous_valid <= 1'b1;
    previous_reset <= !rst_n;
    previous_clear <= clear;
    previous_session <= session;
    previous_host <= host;
    previous_count <= result_bus.result.fail_count;
    previous_fail <= dut.compare_fail;
    count_checked <= rst_n && !clear;
    count_zeroed <= !rst_n || clear;
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Hold the shadow except at its load and at reset
  always_comb begin
    if (previous_valid && !previous_reset && !previous_clear) begin
      shadow_session_stable : assume (session == previous_session);
      shadow_host_stable : assume (host == previous_host);
    end
    if (previous_valid && previous_reset) begin
      shadow_session_reset : assume (session == '0);
      shadow_host_reset : assume (host == '0);
    end
  end

  // Pulse ctl as the controller does
  always_comb begin
    clear_when_idle : assume (!clear || phase_q == PHASE_IDLE);
    start_at_decision : assume (!start || decide);
    abort_when_busy : assume (!abort || phase_q == PHASE_CHECK || phase_q == PHASE_RUN);
    start_not_aborted : assume (!(start && abort));
    leave_after_finish :
    assume (!(leave && phase_q == PHASE_RUN) || result_bus.result.finished
        || !(host.mode == MODE_UNLOAD || host.mode == MODE_COMPARE));
  end

  // Start only a configuration that the check accepts
  always_comb begin
    if (start) begin
      mode_known : assume (host.mode != MODE_RESERVED);
      in_lanes_legal :
      assume (host.mode == MODE_OFF || (host.in_bits != '0 && int'(host.in_bits) <= IN_LANES));
      out_lanes_legal :
      assume (host.mode == MODE_OFF || (host.out_bits != '0 && int'(host.out_bits) <= OUT_LANES));
      shift_length_legal :
      assume (session.shift_length != '0 && int'(session.shift_length) <= MAX_SHIFT_LENGTH);
      settle_legal : assume (session.settle != '0);
      pulses_legal : assume (session.pulses != '0 && int'(session.pulses) <= MAX_PULSES);
    end
  end

  // Hand over slices of a running session only, up to its trailer
  always_comb begin
    slice_in_session : assume (!slice_valid || (phase_q == PHASE_RUN && !trailer_seen_q));
    slice_kind_known : assume (!slice_valid || kind != kind_e'(2'd3));
    last_shift_of_shift : assume (!(slice_valid && last_shift) || kind == KIND_SHIFT);
  end

  // Check the failing-compare count
  always_comb begin
    if (previous_valid) begin
      count_never_decreases :
      assert (!count_checked || result_bus.result.fail_count >= previous_count);
      count_holds_maximum :
      assert (!count_checked || previous_count != '1 || result_bus.result.fail_count == '1);
      count_single_step :
      assert (!count_checked || {1'b0, result_bus.result.fail_count} <= {1'b0, previous_count} + 1'b1);
      count_cleared : assert (!count_zeroed || result_bus.result.fail_count == '0);
    end
  end

  // Count a failing compare of a session started after reset, and reach the maximum
  always_comb begin
    if (previous_valid) begin
      count_first_fail :
      cover (reset_seen && count_checked && previous_count == '0
          && result_bus.result.fail_count == count_t'(1));
      count_reaches_maximum :
      cover (count_checked && previous_count == ~count_t'(1) && result_bus.result.fail_count == '1);
      count_saturated :
      cover (count_checked && previous_fail && previous_count == '1
          && result_bus.result.fail_count == '1);
    end
  end

endmodule
