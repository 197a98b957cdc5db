// Streaming-scan session controller

module rlb_ssn_ctrl
  import rlb_ssn_pkg::*;
#(
    parameter int BUS_WIDTH = 16,
    parameter int NUM_HOSTS = 2,
    parameter host_params_t HOST_IN_LANES = host_params_t'(16'h0404),
    parameter host_params_t HOST_OUT_LANES = host_params_t'(16'h0404),
    parameter int MAX_PACKET_BITS = 256,
    parameter int NETWORK_LATENCY = 9
) (
    input  logic                clk,
    input  logic                rst_n,
    output logic                ssn_active,
    output logic                done,
    output logic                pass,
    output logic                fail,
           rlb_ssn_cfg_if.ctrl  cfg,
           rlb_ssn_stat_if.ctrl stat,
           rlb_ssn_ctl_if.ctrl  ctl
);

  // Check steps: load in step 0, one host per step from 1, decide in NUM_HOSTS + 1
  localparam int DECIDE_STEP = NUM_HOSTS + 1;
  localparam int STEP_WIDTH = $clog2(DECIDE_STEP + 1);
  localparam int DRAIN_WIDTH = $clog2(NETWORK_LATENCY);

  // Check widths
  localparam int SPAN_WIDTH = PACKET_BITS_WIDTH;
  localparam int WINDOW_WIDTH = SETTLE_WIDTH + 2;
  localparam int WINDOW_BITS_WIDTH = WINDOW_WIDTH + $clog2(MAX_BUS_WIDTH + 1);
  localparam int PRODUCT_WIDTH = CAPTURE_PACKETS_WIDTH + PACKET_BITS_WIDTH + 1;

  typedef enum logic [2:0] {
    CTRL_IDLE,
    CTRL_CHECK,
    CTRL_SETTLE,
    CTRL_RUN,
    CTRL_DRAIN
  } state_e;

  // Requests from the decision cycle
  logic start_q;
  logic abort_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      abort_q <= 1'b0;
    end else begin
      start_q <= stat.apb_start;
      abort_q <= stat.apb_abort;
    end
  end

  // Session state
  state_e                    state_q;
  logic                      busy_q;
  logic   [  STEP_WIDTH-1:0] step_q;
  logic   [SETTLE_WIDTH-1:0] settle_q;
  logic   [ DRAIN_WIDTH-1:0] drain_q;

  // Arbitrate the requests of this cycle
  // A second abort during the drain changes nothing, so the drain is never restarted.
  logic                      start_win;
  logic                      abort_win;
  logic                      start_ignored;

  assign abort_win = abort_q && busy_q && (state_q != CTRL_DRAIN);
  assign start_win = start_q && !busy_q;
  assign start_ignored = start_q && busy_q;

  assign cfg.shadow_load = start_win;

  // Check the shadow configuration, step 0
  logic [        NUM_HOSTS-1:0] active;
  logic [        NUM_HOSTS-1:0] unload;
  logic [        NUM_HOSTS-1:0] first_active;
  logic [        NUM_HOSTS-1:0] lanes_bad;
  logic [        NUM_HOSTS-1:0] mode_bad;
  logic [SLICE_COUNT_WIDTH-1:0] slice_length   [NUM_HOSTS];
  logic [       SPAN_WIDTH-1:0] slice_end      [NUM_HOSTS];
  logic [  CFG_ERROR_WIDTH-1:0] session_causes;
  logic [     WINDOW_WIDTH-1:0] window;

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      active[h] = cfg.host[h].mode == MODE_UNLOAD || cfg.host[h].mode == MODE_COMPARE;
      unload[h] = cfg.host[h].mode == MODE_UNLOAD;
      first_active[h] = active[h] && !seen;
      seen = seen || active[h];
      mode_bad[h] = cfg.host[h].mode == MODE_RESERVED;
      lanes_bad[h] = active[h] &&
          (cfg.host[h].in_bits == '0 || int'(cfg.host[h].in_bits) > lane(HOST_IN_LANES, h) ||
           cfg.host[h].out_bits == '0 || int'(cfg.host[h].out_bits) > lane(HOST_OUT_LANES, h));
      slice_length[h] = SLICE_COUNT_WIDTH'(slice_bits(cfg.host[h]));
      slice_end[h] = SPAN_WIDTH'(cfg.host[h].offset) + SPAN_WIDTH'(slice_length[h]);
    end
  end

  always_comb begin
    session_causes = '0;
    session_causes[ERR_NO_HOST] = active == '0;
    session_causes[ERR_PACKET_BITS] = int'(cfg.session.packet_bits) < BUS_WIDTH ||
        int'(cfg.session.packet_bits) > MAX_PACKET_BITS;
    session_causes[ERR_LANES] = lanes_bad != '0;
    session_causes[ERR_SHIFT_LENGTH] = cfg.session.shift_length == '0 ||
        int'(cfg.session.shift_length) > MAX_SHIFT_LENGTH;
    session_causes[ERR_PATTERNS] = cfg.session.patterns == '0 ||
        int'(cfg.session.patterns) > MAX_PATTERNS;
    session_causes[ERR_SETTLE] = cfg.session.settle == '0;
    session_causes[ERR_PULSES] = cfg.session.pulses == '0 || int'(cfg.session.pulses) > MAX_PULSES;
    session_causes[ERR_MODE] = mode_bad != '0;
  end

  assign window = WINDOW_WIDTH'(capture_window(int'(cfg.session.settle), int'(cfg.session.pulses)));

  // Hold the slices and the window product from step 0
  // The product takes one multiply of C by PACKET_BITS here and adds PACKET_BITS in step 1,
  // which is (C + 1) * PACKET_BITS without an incrementer ahead of the multiplier.
  logic [        NUM_HOSTS-1:0] active_q;
  logic [        NUM_HOSTS-1:0] compare_q;
  logic [        NUM_HOSTS-1:0] first_q;
  logic [       SPAN_WIDTH-1:0] low_q         [NUM_HOSTS];
  logic [       SPAN_WIDTH-1:0] high_q        [NUM_HOSTS];
  logic [    PRODUCT_WIDTH-1:0] product_q;
  logic [WINDOW_BITS_WIDTH-1:0] window_bits_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q  <= '0;
      compare_q <= '0;
      first_q   <= '0;
    end else if (state_q == CTRL_CHECK && step_q == '0) begin
      active_q  <= active;
      compare_q <= active & ~unload;
      first_q   <= first_active;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == CTRL_CHECK && step_q == '0) begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        low_q[h]  <= SPAN_WIDTH'(cfg.host[h].offset);
        high_q[h] <= slice_end[h];
      end
      product_q <= PRODUCT_WIDTH'(cfg.session.capture_packets) *
          PRODUCT_WIDTH'(cfg.session.packet_bits);
      window_bits_q <= WINDOW_BITS_WIDTH'(window) * WINDOW_BITS_WIDTH'(BUS_WIDTH);
    end
  end

  // Walk the hosts, one against all others per step
  // The host under test shifts through a queue, so the compare sees it at the queue head
  // with no index mux.
  logic [SPAN_WIDTH-1:0] queue_low_q    [NUM_HOSTS];
  logic [SPAN_WIDTH-1:0] queue_high_q   [NUM_HOSTS];
  logic [ NUM_HOSTS-1:0] queue_unload_q;
  logic [ NUM_HOSTS-1:0] select_q;
  logic [ NUM_HOSTS-1:0] pair_overlap;
  logic                  overlap;
  logic                  slice_over;
  logic                  window_short;

  always_ff @(posedge clk) begin
    if (state_q == CTRL_CHECK && step_q == '0) begin
      for (int h = 0; h < NUM_HOSTS; h++) begin
        queue_low_q[h]  <= SPAN_WIDTH'(cfg.host[h].offset);
        queue_high_q[h] <= slice_end[h];
      end
    end else if (state_q == CTRL_CHECK) begin
      for (int h = 0; h + 1 < NUM_HOSTS; h++) begin
        queue_low_q[h]  <= queue_low_q[h+1];
        queue_high_q[h] <= queue_high_q[h+1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_unload_q <= '0;
      select_q <= '0;
    end else if (state_q == CTRL_CHECK && step_q == '0) begin
      queue_unload_q <= active & unload;
      select_q <= NUM_HOSTS'(1);
    end else if (state_q == CTRL_CHECK) begin
      for (int h = 0; h + 1 < NUM_HOSTS; h++) begin
        queue_unload_q[h] <= queue_unload_q[h+1];
        select_q[h+1] <= select_q[h];
      end
      queue_unload_q[NUM_HOSTS-1] <= 1'b0;
      select_q[0] <= 1'b0;
    end
  end

  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      pair_overlap[h] = active_q[h] && !select_q[h] && queue_low_q[0] < high_q[h] &&
          low_q[h] < queue_high_q[0];
    end
  end

  assign overlap = queue_unload_q[0] && select_q != '0 && pair_overlap != '0;

  // Compare slice ends and the window product, step 1
  always_comb begin
    slice_over = 1'b0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      slice_over = slice_over || (active_q[h] && high_q[h] > cfg.session.packet_bits);
    end
  end

  assign window_short = product_q + PRODUCT_WIDTH'(cfg.session.packet_bits) <
      PRODUCT_WIDTH'(window_bits_q);

  // Collect the causes
  logic [CFG_ERROR_WIDTH-1:0] causes_q;

  always_ff @(posedge clk) begin
    if (!rst_n || start_win) begin
      causes_q <= '0;
    end else if (state_q == CTRL_CHECK) begin
      if (step_q == '0) begin
        causes_q <= session_causes;
      end else begin
        if (step_q == STEP_WIDTH'(1)) begin
          causes_q[ERR_SLICE_END] <= slice_over;
          causes_q[ERR_WINDOW] <= window_short;
        end
        if (overlap) causes_q[ERR_OVERLAP] <= 1'b1;
      end
    end
  end

  // Sequence the session
  logic decide;
  logic refuse_done;
  logic launch;
  logic settle_end;
  logic all_finished;
  logic session_fail;
  logic finish_done;
  logic drain_end;

  assign decide = state_q == CTRL_CHECK && step_q == STEP_WIDTH'(DECIDE_STEP) && !abort_win;
  assign refuse_done = decide && causes_q != '0;
  assign launch = decide && causes_q == '0;
  assign settle_end = state_q == CTRL_SETTLE && settle_q == SETTLE_WIDTH'(1) && !abort_win;
  assign drain_end = state_q == CTRL_DRAIN && drain_q == '0;

  always_comb begin
    all_finished = 1'b1;
    session_fail = 1'b0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      all_finished = all_finished && (stat.host_result[h].finished || !active_q[h]);
      session_fail = session_fail || (stat.host_result[h].fail && compare_q[h]);
    end
  end

  assign finish_done = state_q == CTRL_RUN && all_finished && !abort_win;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q  <= CTRL_IDLE;
      busy_q   <= 1'b0;
      step_q   <= '0;
      settle_q <= '0;
      drain_q  <= '0;
    end else if (abort_win) begin
      state_q <= CTRL_DRAIN;
      drain_q <= DRAIN_WIDTH'(NETWORK_LATENCY - 1);
    end else begin
      unique case (state_q)
        CTRL_IDLE: begin
          if (start_win) begin
            state_q <= CTRL_CHECK;
            busy_q  <= 1'b1;
            step_q  <= '0;
          end
        end
        CTRL_CHECK: begin
          step_q <= step_q + 1'b1;
          if (refuse_done) begin
            state_q <= CTRL_IDLE;
            busy_q  <= 1'b0;
          end else if (launch) begin
            state_q  <= CTRL_SETTLE;
            settle_q <= cfg.session.settle;
          end
        end
        CTRL_SETTLE: begin
          settle_q <= settle_q - 1'b1;
          if (settle_end) state_q <= CTRL_RUN;
        end
        CTRL_RUN: begin
          if (finish_done) begin
            state_q <= CTRL_IDLE;
            busy_q  <= 1'b0;
          end
        end
        CTRL_DRAIN: begin
          drain_q <= drain_q - 1'b1;
          if (drain_end) begin
            state_q <= CTRL_IDLE;
            busy_q  <= 1'b0;
          end
        end
        default: begin
          state_q <= CTRL_IDLE;
          busy_q  <= 1'b0;
        end
      endcase
    end
  end

  // Update the result ports and status
  logic                          active_port_q;
  logic                          marker_q;
  logic                          done_q;
  logic                          pass_q;
  logic                          fail_q;
  status_t                       flags_q;
  logic    [CFG_ERROR_WIDTH-1:0] cfg_error_q;
  logic    [ PATTERNS_WIDTH-1:0] progress_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_port_q <= 1'b0;
      marker_q <= 1'b0;
      done_q <= 1'b0;
      pass_q <= 1'b0;
      fail_q <= 1'b0;
      flags_q <= '0;
      cfg_error_q <= '0;
      progress_q <= '0;
    end else begin
      marker_q <= settle_end;

      if (abort_win || finish_done) begin
        active_port_q <= 1'b0;
      end else if (settle_end) begin
        active_port_q <= 1'b1;
      end

      if (start_win) begin
        done_q <= 1'b0;
        pass_q <= 1'b0;
        fail_q <= 1'b0;
      end else if (refuse_done) begin
        done_q <= 1'b1;
        fail_q <= 1'b1;
      end else if (finish_done) begin
        done_q <= 1'b1;
        pass_q <= !session_fail;
        fail_q <= session_fail;
      end

      if (start_win) begin
        cfg_error_q <= '0;
      end else if (refuse_done) begin
        cfg_error_q <= causes_q;
      end

      if (start_win) begin
        flags_q <= '0;
      end else begin
        if (refuse_done) flags_q.cfg_err <= 1'b1;
        if (drain_end) flags_q.aborted <= 1'b1;
        if (start_ignored) flags_q.start_ignored <= 1'b1;
      end

      // Count the first capture pulse of the lowest active host, one cycle late
      if (start_win) begin
        progress_q <= '0;
      end else if (state_q == CTRL_RUN && (ctl.capture & first_q) != '0) begin
        progress_q <= progress_q + 1'b1;
      end
    end
  end

  // Drive the result ports
  assign ssn_active = active_port_q;
  assign done = done_q;
  assign pass = pass_q;
  assign fail = fail_q;

  // Drive the status interface
  always_comb begin
    stat.status = flags_q;
    stat.status.busy = busy_q;
    stat.status.done = done_q;
    stat.status.pass = pass_q;
    stat.status.fail = fail_q;
    stat.status.active = active_port_q;
  end

  assign stat.cfg_error = cfg_error_q;
  assign stat.progress  = progress_q;

  // Raise each event in the cycle whose end makes its change visible
  always_comb begin
    stat.events = '0;
    stat.events[IRQ_DONE] = refuse_done || finish_done;
    stat.events[IRQ_FAIL] = refuse_done || (finish_done && session_fail);
    stat.events[IRQ_ABORT] = drain_end;
    stat.events[IRQ_CFG_ERR] = refuse_done;
    stat.events[IRQ_START_IGNORED] = start_ignored;
  end

  // Drive the hosts and the input stage
  assign ctl.clear = start_win;
  assign ctl.start = launch;
  assign ctl.marker = marker_q;
  assign ctl.abort_session = abort_win;

endmodule
