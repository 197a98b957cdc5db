// Streaming-scan core-side sequencing proof harness

module rlb_ssn_formal_scan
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

  localparam int COUNT_WIDTH = SETTLE_WIDTH + 2;

  typedef logic [COUNT_WIDTH-1:0] count_t;

  logic         [IN_LANES-1:0] chan_in;
  logic                        scan_en;
  logic                        shift_en;
  logic                        capture_en;
  host_result_t                result;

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
      .chan_in(chan_in),
      .scan_en(scan_en),
      .shift_en(shift_en),
      .capture_en(capture_en),
      .result(result)
  );

  // Start from reset
  logic initialized = 1'b0;

  always_ff @(posedge clk) initialized <= 1'b1;

  always_comb if (!initialized) assume (!rst_n);

  // Follow the controller's session phase
  logic checking;
  logic running;
  logic active;

  assign active = host.mode == MODE_UNLOAD || host.mode == MODE_COMPARE;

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
  logic previous_start;

  rlb_ssn_formal_host_shadow #(
      .ZERO_AFTER_RESET(1'b0)
  ) u_shadow (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .session(session),
      .host(host),
      .previous_valid(previous_valid),
      .previous_reset(previous_reset),
      .previous_clear(previous_clear)
  );

  always_ff @(posedge clk) previous_start <= start;

  // Follow the session's shifts and capture windows
  // The start check's window inequality keeps every shift slice out of a capture
  // window, and ssn_active rises SETTLE cycles after scan_en, so the harness
  // hands over no slice in those cycles.
  logic running_q;
  logic window_q;
  count_t since_q;
  count_t window;
  count_t settle;
  count_t pulses;
  logic shift_slice;
  logic trailer_slice;
  logic [1:0] trailer_line;
  logic finished_q;

  assign settle = count_t'(session.settle);
  assign pulses = count_t'(session.pulses);
  assign window = 2 * settle + pulses + 2;
  assign shift_slice = slice_valid && kind == KIND_SHIFT && running_q && !abort;
  assign trailer_slice = slice_valid && kind == KIND_TRAILER && running_q && !abort;

  // Finish two cycles after the trailer's slice, unless an abort comes in the first
  always_ff @(posedge clk) begin
    if (!rst_n || abort) trailer_line <= '0;
    else trailer_line <= {trailer_line[0], trailer_slice};
    if (!rst_n || clear) finished_q <= 1'b0;
    else if (trailer_line[1]) finished_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      running_q <= 1'b0;
      window_q  <= 1'b0;
    end else if (start) begin
      running_q <= active;
      window_q  <= active;
      since_q   <= window - settle;
    end else begin
      if (trailer_line[1]) begin
        running_q <= 1'b0;
        window_q  <= 1'b0;
      end else if (shift_slice && last_shift) begin
        window_q <= 1'b1;
        since_q  <= '0;
      end else if (window_q) begin
        if (since_q == window - 1'b1) window_q <= 1'b0;
        else since_q <= since_q + 1'b1;
      end
    end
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

  always_comb begin
    leave_after_finish : assume (!(leave && running) || result.finished || !active);
    slice_outside_window :
    assume (!(slice_valid && kind != KIND_CAPTURE && window_q) || since_q + 1'b1 >= window);
  end

  // Check the capture window against the timeline of the specification
  // since_q counts from the last shift of a load, cycle x, so the window has
  // scan_en low from x + 1, SETTLE cycles before the first pulse, the pulses,
  // one idle cycle and then SETTLE cycles of scan_en high with no shift.
  logic window_low;
  logic window_pulse;
  logic window_rise;

  assign window_low   = window_q && since_q >= 1 && since_q <= settle + pulses + 1;
  assign window_pulse = window_q && since_q >= settle + 1 && since_q <= settle + pulses;
  assign window_rise  = window_q && since_q >= settle + pulses + 2;

  always_comb begin
    if (initialized && rst_n && !previous_reset && running_q) begin
      scan_en_window : assert (scan_en == !window_low);
      capture_window : assert (capture_en == window_pulse);
      no_shift_in_window : assert (!shift_en || !window_q || since_q == '0);
    end
    if (initialized && rst_n && !previous_reset) begin
      capture_scan_en : assert (!(capture_en && scan_en));
      shift_scan_en : assert (!shift_en || (scan_en && !window_rise));
    end
  end

  // Check the shift: one per shift slice, with the slice's IN bits on chan_in
  logic                shift_due_q;
  logic [IN_LANES-1:0] in_bits_q;

  always_ff @(posedge clk) begin
    shift_due_q <= rst_n && shift_slice;
    for (int lane = 0; lane < IN_LANES; lane++) begin
      in_bits_q[lane] <= slice[lane] && lane < int'(host.in_bits);
    end
  end

  always_comb begin
    if (initialized && rst_n && !previous_reset) begin
      shift_per_slice : assert (shift_en == shift_due_q);
      chan_in_slice : assert (!shift_due_q || chan_in == in_bits_q);
    end
  end

  // Check that chan_in holds between shifts and the core stays idle after an abort
  logic [IN_LANES-1:0] previous_chan_in;
  logic                halted_q;

  always_ff @(posedge clk) begin
    previous_chan_in <= chan_in;
    if (!rst_n || start) halted_q <= 1'b0;
    else if (abort) halted_q <= 1'b1;
  end

  always_comb begin
    if (initialized && rst_n && !previous_reset) begin
      chan_in_holds : assert (shift_en || previous_start || chan_in == previous_chan_in);
      abort_idle : assert (!halted_q || (!scan_en && !shift_en && !capture_en));
      idle_outside : assert (running_q || (!scan_en && !shift_en && !capture_en));
      finished_after_trailer : assert (result.finished == finished_q);
    end
    if (initialized && previous_start && !previous_reset) begin
      start_lanes_zero : assert (chan_in == '0);
    end
  end

  // Tie the unit's sequencing state to the harness, so that induction needs no long trace
  localparam int WINDOW_IDLE = 0;
  localparam int WINDOW_SETTLE = 1;
  localparam int WINDOW_PULSE = 2;
  localparam int WINDOW_RISE = 3;

  int window_state;
  int window_count;

  assign window_state = int'(unit.dut.window_q);
  assign window_count = int'(unit.dut.window_count_q);

  always_comb begin
    if (initialized && rst_n && !previous_reset) begin
      lemma_running : assert (running_q == unit.dut.running_q);
      lemma_trailer : assert (trailer_line == {unit.dut.finishing_q, unit.dut.trailer_q});
      lemma_since : assert (!window_q || (running_q && since_q < window));
      lemma_halted : assert (!halted_q || !running_q);
      lemma_check : assert (!checking || (!finished_q && trailer_line == '0 && !running_q));
      lemma_phase : assert (!running_q || (running && !finished_q));
      lemma_legal :
      assert (!running_q || (active && session.settle != '0 && session.pulses != '0 &&
                             int'(session.pulses) <= MAX_PULSES));
      if (!running_q) begin
        lemma_idle : assert (window_state == WINDOW_IDLE && !unit.dut.window_armed_q);
      end else if (!window_q || since_q >= settle + pulses + 2) begin
        lemma_quiet : assert (window_state == WINDOW_IDLE && !unit.dut.window_armed_q);
      end else if (since_q == '0) begin
        lemma_armed : assert (window_state == WINDOW_IDLE && unit.dut.window_armed_q);
      end else if (since_q <= settle) begin
        lemma_settle :
        assert (window_state == WINDOW_SETTLE && window_count == int'(settle + 1'b1 - since_q));
      end else if (since_q <= settle + pulses) begin
        lemma_pulse :
        assert (window_state == WINDOW_PULSE &&
                window_count == int'(settle + pulses + 1'b1 - since_q));
      end else begin
        lemma_rise : assert (window_state == WINDOW_RISE);
      end
    end
  end

endmodule
