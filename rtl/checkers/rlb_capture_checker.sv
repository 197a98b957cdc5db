// Capture sequencer checker

module rlb_capture_checker #(
    parameter int NUM_DOMAINS = 8
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [   rlb_pkg::SETTLE_WIDTH-1:0] settle_cycles,
    input logic [             NUM_DOMAINS-1:0] domain_en,
    input logic [   rlb_pkg::PULSES_WIDTH-1:0] pulses,
    input logic                                stagger,
    input logic [      rlb_pkg::GAP_WIDTH-1:0] gap,
    input logic [rlb_pkg::SHIFT_DIV_WIDTH-1:0] shift_div,
    input logic                                start,
    input logic                                clear,
    input logic                                capture_arm,
    input logic                                shift_ready,
    input logic                                shift_adv,
    input logic                                last_adv,
    input logic [             NUM_DOMAINS-1:0] scan_en,
    input logic [             NUM_DOMAINS-1:0] cut_clk_en
);

  localparam int TIME_LIMIT = 1 << 16;

  typedef logic [NUM_DOMAINS-1:0] domain_mask_t;

  domain_mask_t enabled;
  domain_mask_t capture_pulse;
  domain_mask_t expected_window;
  domain_mask_t rise;
  domain_mask_t scan_en_prev;
  int enabled_count;
  int pulses_per_domain;
  int slot_period;
  int window_length;
  int settle;
  int shift_cycles;
  int window_offset;
  int window_end;

  logic past_valid;
  logic session_on;
  logic after_last;
  logic armed;
  logic in_window;
  logic window_seen;
  logic first_capture;
  logic rise_tracking;
  int since_last;
  int since_rise;
  int low_run_prev[NUM_DOMAINS];
  int low_run[NUM_DOMAINS];
  int high_run_prev[NUM_DOMAINS];
  int capture_count[NUM_DOMAINS];

  // Derive the window from the configuration
  assign enabled = domain_en;
  assign enabled_count = $countones(enabled);
  assign pulses_per_domain = int'(pulses) + 1;
  assign slot_period = pulses_per_domain + int'(gap);
  assign window_length = stagger
      ? enabled_count * pulses_per_domain + (enabled_count - 1) * int'(gap)
      : pulses_per_domain;
  assign settle = int'(settle_cycles);
  assign shift_cycles = int'(shift_div) + 1;
  assign window_offset = since_last - settle - 1;
  assign window_end = settle + window_length + 1;
  assign in_window = after_last && armed && since_last >= settle + 1
      && since_last <= settle + window_length;

  always_comb begin
    int rank;
    int slot_start;
    rank = 0;
    slot_start = 0;
    expected_window = '0;
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      if (enabled[domain]) begin
        slot_start = stagger ? rank * slot_period : 0;
        expected_window[domain] = window_offset >= slot_start
            && window_offset < slot_start + pulses_per_domain;
        rank++;
      end
    end
  end

  // Follow the ports
  assign capture_pulse = cut_clk_en & ~scan_en;
  assign first_capture = (capture_pulse != '0) && !window_seen;
  assign rise = scan_en & ~scan_en_prev;

  always_comb begin
    for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
      low_run[domain] = scan_en[domain] ? 0 : low_run_prev[domain] + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid   <= 1'b0;
      scan_en_prev <= '0;
      window_seen  <= 1'b0;
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        low_run_prev[domain]  <= 0;
        high_run_prev[domain] <= 0;
      end
    end else begin
      past_valid   <= 1'b1;
      scan_en_prev <= scan_en;
      if (capture_pulse != '0) begin
        window_seen <= 1'b1;
      end else if (scan_en == '1) begin
        window_seen <= 1'b0;
      end
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        low_run_prev[domain] <= (low_run[domain] < TIME_LIMIT) ? low_run[domain] : TIME_LIMIT;
        if (!scan_en[domain]) begin
          high_run_prev[domain] <= 0;
        end else if (high_run_prev[domain] < TIME_LIMIT) begin
          high_run_prev[domain] <= high_run_prev[domain] + 1;
        end
      end
    end
  end

  // Time the schedule from the last pulse and from each rise
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      session_on <= 1'b0;
    end else if (start) begin
      session_on <= 1'b1;
    end else if (after_last && !armed && since_last == 0) begin
      session_on <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || start) begin
      after_last <= 1'b0;
      armed <= 1'b0;
      since_last <= 0;
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        capture_count[domain] <= 0;
      end
    end else if (last_adv) begin
      after_last <= 1'b1;
      armed <= capture_arm;
      since_last <= 0;
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        capture_count[domain] <= 0;
      end
    end else begin
      if (shift_adv) begin
        after_last <= 1'b0;
      end
      if (since_last < TIME_LIMIT) begin
        since_last <= since_last + 1;
      end
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        if (capture_pulse[domain]) begin
          capture_count[domain] <= capture_count[domain] + 1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rise_tracking <= 1'b0;
      since_rise <= 0;
    end else if (rise != '0) begin
      rise_tracking <= 1'b1;
      since_rise <= 1;
    end else if (rise_tracking) begin
      rise_tracking <= (since_rise <= shift_cycles);
      since_rise <= since_rise + 1;
    end
  end

  // Shift pulses
  a_shift_pulse_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cut_clk_en & scan_en) != '0
    |-> cut_clk_en == '1 && scan_en == '1 && past_valid && $past(
      shift_adv
  ));

  a_shift_adv_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
    shift_adv && !clear |=> cut_clk_en == '1 && scan_en == '1);

  // Capture pulses only inside the window, in the programmed order
  a_capture_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) capture_pulse != '0 |-> in_window);

  a_window_pattern :
  assert property (@(posedge clk) disable iff (!rst_n) in_window |-> cut_clk_en == expected_window);

  a_window_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
    after_last && armed && since_last == settle + 1 |-> capture_pulse != '0);

  a_high_at_last_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    after_last && since_last == 0 |-> scan_en == '1);

  for (genvar domain = 0; domain < NUM_DOMAINS; domain++) begin : g_domain
    a_settle_before_first :
    assert property (@(posedge clk) disable iff (!rst_n)
      first_capture && enabled[domain] |-> low_run[domain] == settle + 1);

    a_low_through_window :
    assert property (@(posedge clk) disable iff (!rst_n)
      after_last && armed && since_last >= 1 && since_last < window_end
      |-> scan_en[domain] == !enabled[domain]);

    a_rise_after_window :
    assert property (@(posedge clk) disable iff (!rst_n)
      after_last && armed && since_last == window_end |-> scan_en[domain]);

    // scan_en holds its level through every pulse of its domain
    a_scan_en_stable_in_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && cut_clk_en[domain] |-> $stable(
        scan_en[domain]
    ));

    a_settle_every_capture :
    assert property (@(posedge clk) disable iff (!rst_n)
      capture_pulse[domain] |-> low_run_prev[domain] >= settle);

    // The rise leads the next shift pulse by at least N + 3 cycles
    a_margin_before_shift :
    assert property (@(posedge clk) disable iff (!rst_n)
      cut_clk_en[domain] && scan_en[domain] |-> high_run_prev[domain] >= shift_cycles + 3);

    a_pulse_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      after_last && armed && since_last == window_end
      |-> capture_count[domain] == (enabled[domain] ? pulses_per_domain : 0));
  end

  // Session end and idle
  a_end_without_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
    after_last && !armed && since_last >= 1 |-> scan_en == '0 && cut_clk_en == '0);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    !session_on |-> scan_en == '0 && cut_clk_en == '0);

  a_start_raises :
  assert property (@(posedge clk) disable iff (!rst_n)
    start && !clear |=> scan_en == '1 && cut_clk_en == '0);

  a_clear_idles :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear |=> scan_en == '0 && cut_clk_en == '0 && !shift_ready);

  a_clear_quiet_until_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear |=> (scan_en == '0 && cut_clk_en == '0 && !shift_ready) until start);

  // shift_ready N cycles after each rise
  a_ready_after_rise :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
    rise_tracking && since_rise == shift_cycles |-> shift_ready);

  a_ready_only_after_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
    shift_ready |-> rise_tracking && since_rise == shift_cycles);

endmodule

bind rlb_capture_seq rlb_capture_checker #(
    .NUM_DOMAINS(NUM_DOMAINS)
) u_capture_checker (
    .clk(clk),
    .rst_n(rst_n),
    .settle_cycles(cfg.cfg.settle),
    .domain_en(cfg.cfg.domain_en[NUM_DOMAINS-1:0]),
    .pulses(cfg.cfg.pulses),
    .stagger(cfg.cfg.stagger),
    .gap(cfg.cfg.gap),
    .shift_div(cfg.cfg.shift_div),
    .start(ctl.start),
    .clear(ctl.clear),
    .capture_arm(ctl.capture_arm),
    .shift_ready(ctl.shift_ready),
    .shift_adv(scan.shift_adv),
    .last_adv(scan.last_adv),
    .scan_en(scan_en),
    .cut_clk_en(cut_clk_en)
);
