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

  host_result_t result;

  rlb_ssn_formal_scan_unit #(
      .IN_LANES (IN_LANES),
      .OUT_LANES(OUT_LANES)
  ) unit (
      .clk(clk),
      .rst_n(rst_n),
      .session(session),
      .host(host),
      .clear(clear),
      .start(start),
      .abort(abort),
      .slice_valid(slice_valid),
      .kind(kind),
      .last_shift(last_shift),
      .slice(slice),
      .chan_out(chan_out),
      .chan_in(),
      .scan_en(),
      .shift_en(),
      .capture_en(),
      .result(result)
  );

  // Follow the controller's session phase
  // Every register of the unit and the phase start from any value, and reset is a free
  // input, so the count can begin anywhere up to its maximum.
  logic checking;
  logic running;

  rlb_ssn_formal_phase #(
      .NUM_HOSTS(NUM_HOSTS)
  ) u_phase (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .start(start),
      .abort(abort),
      .leave(leave),
      .checking(checking),
      .running(running)
  );

  // Hold the shadow except at its load and at reset
  logic previous_valid;
  logic previous_reset;
  logic previous_clear;

  rlb_ssn_formal_host_shadow u_shadow (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .session(session),
      .host(host),
      .previous_valid(previous_valid),
      .previous_reset(previous_reset),
      .previous_clear(previous_clear)
  );

  // Keep the previous cycle for the transition checks
  count_t previous_count;
  logic   previous_fail;
  logic   count_checked = 1'b0;
  logic   count_zeroed = 1'b0;
  logic   reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    previous_count <= result.fail_count;
    previous_fail  <= unit.dut.compare_fail;
    count_checked  <= rst_n && !clear;
    count_zeroed   <= !rst_n || clear;
    if (!rst_n) reset_seen <= 1'b1;
  end

  // Leave a run only after the host finishes
  always_comb begin
    leave_after_finish :
    assume (!(leave && running) || result.finished
        || !(host.mode == MODE_UNLOAD || host.mode == MODE_COMPARE));
  end

  // Start only a configuration that the check accepts
  rlb_ssn_formal_host_start #(
      .IN_LANES (IN_LANES),
      .OUT_LANES(OUT_LANES)
  ) u_start (
      .start(start),
      .session(session),
      .host(host)
  );

  // Hand over slices of a running session only, up to its trailer
  rlb_ssn_formal_slices u_slices (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .running(running),
      .slice_valid(slice_valid),
      .kind(kind),
      .last_shift(last_shift)
  );

  // Check the failing-compare count
  always_comb begin
    if (previous_valid) begin
      count_never_decreases : assert (!count_checked || result.fail_count >= previous_count);
      count_holds_maximum :
      assert (!count_checked || previous_count != '1 || result.fail_count == '1);
      count_single_step :
      assert (!count_checked || {1'b0, result.fail_count} <= {1'b0, previous_count} + 1'b1);
      count_cleared : assert (!count_zeroed || result.fail_count == '0);
    end
  end

  // Count a failing compare of a session started after reset, and reach the maximum
  always_comb begin
    if (previous_valid) begin
      count_first_fail :
      cover (reset_seen && count_checked && previous_count == '0
          && result.fail_count == count_t'(1));
      count_reaches_maximum :
      cover (count_checked && previous_count == ~count_t'(1) && result.fail_count == '1);
      count_saturated :
      cover (count_checked && previous_fail && previous_count == '1 && result.fail_count == '1);
    end
  end

endmodule
