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

  localparam int CHECK_CYCLES = NUM_HOSTS + 2;
  localparam int CHECK_WIDTH = $clog2(CHECK_CYCLES + 1);
  localparam int COUNT_WIDTH = SETTLE_WIDTH + 2;

  typedef logic [COUNT_WIDTH-1:0] count_t;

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

  // Start from reset
  logic initialized = 1'b0;

  always_ff @(posedge clk) initialized <= 1'b1;

  always_comb if (!initialized) assume (!rst_n);

  // Follow the controller's session phase
  phase_e                   phase_q;
  logic   [CHECK_WIDTH-1:0] check_count_q;
  logic                     decide;
  logic                     active;

  assign decide = phase_q == PHASE_CHECK && check_count_q == '0;
  assign active = host.mode == MODE_UNLOAD || host.mode == MODE_COMPARE;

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

  // Hold the shadow except at its load and at reset
  logic         previous_reset;
  logic         previous_clear;
  logic         previous_start;
  session_cfg_t previous_session;
  host_cfg_t    previous_host;

  always_ff @(posedge clk) begin
    previous_reset <= !rst_n;
    previous_clear <= clear;
    previous_start <= start;
    previous_session <= session;
    previous_host <= host;
  end

  always_comb begin
    if (initialized && !previous_reset && !previous_clear) begin
      shadow_session_stable : assume (session == previous_session);
      shadow_host_stable : assume (host == previous_host);
    end
  end

  // Follow the session's shifts and capture windows
  // The start check's window inequality keeps every shift slice out of a capture
  // window, and ssn_active rises SETTLE cycles after scan_en, so the harness
  // hands over no slice in those cycles.
  logic running_q;
  logic trailer_seen_q;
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

  always_ff @(posedge clk) begin
    if (!rst_n || start) trailer_seen_q <= 1'b0;
    else if (slice_valid && kind == KIND_TRAILER) trailer_seen_q <= 1'b1;
  end

  always_comb begin
    if (start) begin
      settle_legal : assume (session.settle != '0);
      pulses_legal : assume (session.pulses != '0 && int'(session.pulses) <= MAX_PULSES);
      in_lanes_legal : assume (!active || (host.in_bits != '0 && int'(host.in_bits) <= IN_LANES));
      out_lanes_legal :
      assume (!active || (host.out_bits != '0 && int'(host.out_bits) <= OUT_LANES));
      shift_length_legal :
      assume (session.shift_length != '0 && int'(session.shift_length) <= MAX_SHIFT_LENGTH);
      mode_known : assume (host.mode != MODE_RESERVED);
    end
    clear_when_idle : assume (!clear || phase_q == PHASE_IDLE);
    start_at_decision : assume (!start || decide);
    abort_when_busy : assume (!abort || phase_q == PHASE_CHECK || phase_q == PHASE_RUN);
    start_not_aborted : assume (!(start && abort));
    leave_after_finish :
    assume (!(leave && phase_q == PHASE_RUN) || result_bus.result.finished || !active);
    slice_in_session : assume (!slice_valid || (phase_q == PHASE_RUN && !trailer_seen_q));
    slice_kind_known : assume (!slice_valid || kind != kind_e'(2'd3));
    last_shift_of_shift : assume (!(slice_valid && last_shift) || kind == KIND_SHIFT);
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
      finished_after_trailer : assert (result_bus.result.finished == finished_q);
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

  assign window_state = int'(dut.window_q);
  assign window_count = int'(dut.window_count_q);

  always_comb begin
    if (initialized && rst_n && !previous_reset) begin
      lemma_running : assert (running_q == dut.running_q);
      lemma_trailer : assert (trailer_line == {dut.finishing_q, dut.trailer_q});
      lemma_since : assert (!window_q || (running_q && since_q < window));
      lemma_halted : assert (!halted_q || !running_q);
      lemma_check :
      assert (phase_q != PHASE_CHECK || (!finished_q && trailer_line == '0 && !running_q));
      lemma_phase : assert (!running_q || (phase_q == PHASE_RUN && !finished_q));
      lemma_legal :
      assert (!running_q || (active && session.settle != '0 && session.pulses != '0 &&
                             int'(session.pulses) <= MAX_PULSES));
      if (!running_q) begin
        lemma_idle : assert (window_state == WINDOW_IDLE && !dut.window_armed_q);
      end else if (!window_q || since_q >= settle + pulses + 2) begin
        lemma_quiet : assert (window_state == WINDOW_IDLE && !dut.window_armed_q);
      end else if (since_q == '0) begin
        lemma_armed : assert (window_state == WINDOW_IDLE && dut.window_armed_q);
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
