// Pattern generator assertions

module rlb_pattern_checker #(
    parameter int NUM_CHAINS   = 64,
    parameter int PRPG_WIDTH   = 32,
    parameter int DECOMP_WIDTH = 64,
    parameter int NUM_DOMAINS  = 8,
    parameter int NUM_GROUPS   = 8
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic clear,
    input logic seed_load,
    input logic pattern_step,
    input logic zero_guard,
    input logic capture_arm,
    input logic sync_ready,
    input rlb_pkg::mode_e mode,
    input logic [rlb_pkg::SHIFT_DIV_WIDTH-1:0] shift_div,
    input logic [rlb_pkg::WARMUP_WIDTH-1:0] warmup,
    input logic [rlb_pkg::SHIFT_LENGTH_WIDTH-1:0] shift_length,
    input logic [rlb_pkg::SETTLE_WIDTH-1:0] settle,
    input logic [NUM_DOMAINS-1:0] domain_en,
    input logic [rlb_pkg::PULSES_WIDTH-1:0] pulses,
    input logic stagger,
    input logic [rlb_pkg::GAP_WIDTH-1:0] gap,
    input logic sync_channel,
    input logic shift_adv,
    input logic first_adv,
    input logic last_adv,
    input logic [NUM_CHAINS-1:0] ps_data,
    input logic [NUM_GROUPS-1:0] hold,
    input logic [DECOMP_WIDTH-1:0] ring,
    input logic [$bits(rlb_pkg::HOLD_SELECT_INIT)-1:0] hold_select,
    input logic det_step,
    input logic det_step_done,
    input logic shift_step,
    input logic det_reload
);

  // Track the shift phase and the session
  logic phase_open;
  logic started;
  logic lbist_loaded;
  logic seed_load_d1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_open <= 1'b0;
      started <= 1'b0;
      lbist_loaded <= 1'b0;
      seed_load_d1 <= 1'b0;
    end else begin
      seed_load_d1 <= seed_load;
      if (clear || (shift_adv && last_adv)) begin
        phase_open <= 1'b0;
      end else if (shift_adv && first_adv) begin
        phase_open <= 1'b1;
      end
      if (start) begin
        started <= 1'b1;
      end
      // The ring holds an LBIST state from the first LBIST load until the next start
      if (start || clear) begin
        lbist_loaded <= 1'b0;
      end else if (started && mode == rlb_pkg::MODE_LBIST && seed_load_d1) begin
        lbist_loaded <= 1'b1;
      end
    end
  end

  // Ring never all zero
  property p_ring_nonzero;
    @(posedge clk) disable iff (!rst_n) ring != '0;
  endproperty
  a_ring_nonzero :
  assert property (p_ring_nonzero)
  else $error("ring is all zero");

  // Check that every start loads a seed
  // The deterministic seed copy has no reset, so a reload before its first load would
  // bypass the zero guard.
  property p_start_seed_load;
    @(posedge clk) disable iff (!rst_n) start && !clear |-> seed_load;
  endproperty
  a_start_seed_load :
  assert property (p_start_seed_load)
  else $error("start without seed_load");

  // PRPG stages never all zero in an LBIST session
  property p_prpg_nonzero;
    @(posedge clk) disable iff (!rst_n) lbist_loaded |-> ring[PRPG_WIDTH-1:0] != '0;
  endproperty
  a_prpg_nonzero :
  assert property (p_prpg_nonzero)
  else $error("PRPG stages are all zero");

  // Stages above PRPG_WIDTH stay zero in LBIST mode
  property p_upper_zero;
    @(posedge clk) disable iff (!rst_n) lbist_loaded |-> (ring >> PRPG_WIDTH) == '0;
  endproperty
  a_upper_zero :
  assert property (p_upper_zero)
  else $error("ring stages above PRPG_WIDTH are not zero");

  // Ring changes only on a shift advance, a seed load or a deterministic step or reload
  property p_ring_cause;
    @(posedge clk) disable iff (!rst_n) !$stable(
        ring
    ) |-> !$past(
        rst_n
    ) || $past(
        shift_adv
    ) || $past(
        seed_load, 2
    ) || $past(
        seed_load, 3
    ) || $past(
        det_step
    ) || $past(
        det_reload
    );
  endproperty
  a_ring_cause :
  assert property (p_ring_cause)
  else $error("ring changed without shift_adv, seed_load or a deterministic step");

  // ps_data changes only on a shift advance, a seed load or after a deterministic step
  property p_ps_data_cause;
    @(posedge clk) disable iff (!rst_n) !$stable(
        ps_data
    ) |-> $past(
        shift_adv
    ) || $past(
        seed_load, 3
    ) || $past(
        det_step_done
    );
  endproperty
  a_ps_data_cause :
  assert property (p_ps_data_cause)
  else $error("ps_data changed without shift_adv, seed_load or a deterministic step");

  // No shift advance while an LBIST seed load is in flight
  property p_load_quiet;
    @(posedge clk) disable iff (!rst_n)
        seed_load && mode == rlb_pkg::MODE_LBIST |-> !shift_adv [* 3];
  endproperty
  a_load_quiet :
  assert property (p_load_quiet)
  else $error("shift_adv within three cycles of seed_load");

  // Hold flags stay put within a phase
  property p_hold_stable;
    @(posedge clk) disable iff (!rst_n) phase_open |-> $stable(
        hold
    );
  endproperty
  a_hold_stable :
  assert property (p_hold_stable)
  else $error("hold changed within a shift phase");

  // Hold select steps only between phases
  property p_step_between_phases;
    @(posedge clk) disable iff (!rst_n) pattern_step |-> !phase_open;
  endproperty
  a_step_between_phases :
  assert property (p_step_between_phases)
  else $error("pattern_step within a shift phase");

  // Hold-select register never all zero
  property p_hold_select_nonzero;
    @(posedge clk) disable iff (!rst_n) hold_select != '0;
  endproperty
  a_hold_select_nonzero :
  assert property (p_hold_select_nonzero)
  else $error("hold-select register is zero");

  // Zero guard stays quiet in LBIST sessions
  property p_no_zero_guard;
    @(posedge clk) disable iff (!rst_n) started && mode == rlb_pkg::MODE_LBIST |-> !zero_guard;
  endproperty
  a_no_zero_guard :
  assert property (p_no_zero_guard)
  else $error("zero guard fired in LBIST mode");

  // Expected deterministic schedule, from the port-level rules
  // Cycle numbers count edges. The sync event is found in the cycle Y in which chan_in[0]
  // is seen high after a low cycle, at least one cycle after B. Then F0 = Y + (W+1)N + 4,
  // F(p+1) = T(p) + SETTLE + C + N + 4, and step n of pattern p ends cycle
  // F(p) + (n - W - 1)N - 3, one cycle after its channel sample.
  longint cycle;
  logic   det_session;
  logic   await_sync;
  logic   chan0_prev;
  longint b_cycle;
  longint first_adv_cycle;
  longint next_step_cycle;
  longint steps_left;
  longint shift_n;
  longint warmup_w;
  longint length_l;
  longint window_c;
  logic   sync_now;
  logic   step_expected;
  logic   next_pattern;

  always_comb begin
    longint enabled;
    longint pcap;
    shift_n  = longint'(shift_div) + 1;
    warmup_w = longint'(warmup);
    length_l = longint'(shift_length);
    enabled  = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (domain_en[d]) enabled++;
    end
    pcap = longint'(pulses) + 1;
    window_c = stagger ? enabled * pcap + (enabled - 1) * longint'(gap) : pcap;
  end

  assign sync_now = det_session && await_sync && cycle > b_cycle && sync_channel && !chan0_prev;
  assign step_expected = det_session && steps_left > 0 && cycle == next_step_cycle;
  assign next_pattern = det_session && shift_adv && last_adv && capture_arm;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      det_session <= 1'b0;
      await_sync <= 1'b0;
      chan0_prev <= 1'b0;
      b_cycle <= 0;
      first_adv_cycle <= 0;
      next_step_cycle <= 0;
      steps_left <= 0;
    end else begin
      cycle <= cycle + 1;
      chan0_prev <= sync_channel;
      if (clear) begin
        det_session <= 1'b0;
        await_sync  <= 1'b0;
        steps_left  <= 0;
      end else if (start) begin
        det_session <= mode == rlb_pkg::MODE_DETERMINISTIC;
        await_sync <= mode == rlb_pkg::MODE_DETERMINISTIC;
        b_cycle <= cycle + 1;
        steps_left <= 0;
      end else if (sync_now) begin
        await_sync <= 1'b0;
        first_adv_cycle <= cycle + (warmup_w + 1) * shift_n + 3;
        next_step_cycle <= cycle + shift_n + 1;
        steps_left <= warmup_w + length_l;
      end else if (next_pattern) begin
        next_step_cycle <= cycle + 2 + longint'(settle) + window_c + shift_n - warmup_w * shift_n;
        steps_left <= warmup_w + length_l;
      end else if (step_expected) begin
        next_step_cycle <= next_step_cycle + shift_n;
        steps_left <= steps_left - 1;
      end
    end
  end

  // No shift pulse before the sync event and its offset
  property p_sync_wait;
    @(posedge clk) disable iff (!rst_n || clear)
        det_session && (await_sync || cycle < first_adv_cycle) |-> !shift_adv;
  endproperty
  a_sync_wait :
  assert property (p_sync_wait)
  else $error("shift strobe before F0 of a deterministic session");

  // The first strobe comes exactly at F0 - 1
  property p_sync_first_pulse;
    @(posedge clk) disable iff (!rst_n || clear)
        det_session && !await_sync && cycle == first_adv_cycle |-> shift_adv && first_adv;
  endproperty
  a_sync_first_pulse :
  assert property (p_sync_first_pulse)
  else $error("first shift strobe of a deterministic session is not at F0 - 1");

  // Ring steps exactly at the sample schedule
  property p_warmup_schedule;
    @(posedge clk) disable iff (!rst_n || clear || start) det_session |-> det_step == step_expected;
  endproperty
  a_warmup_schedule :
  assert property (p_warmup_schedule)
  else $error("deterministic ring step off the sample schedule");

  // Every shift strobe follows its shift step by two cycles
  property p_shift_step_lead;
    @(posedge clk) disable iff (!rst_n || clear) det_session && shift_adv |-> $past(
        shift_step, 2
    );
  endproperty
  a_shift_step_lead :
  assert property (p_shift_step_lead)
  else $error("shift strobe without its ring step two cycles earlier");

  // The first shift step of the session is announced to the session controller
  property p_sync_ready_first;
    @(posedge clk) disable iff (!rst_n || clear) sync_ready |-> shift_step && det_session &&
        !phase_open;
  endproperty
  a_sync_ready_first :
  assert property (p_sync_ready_first)
  else $error("sync_ready outside the first shift step");

  // Steps and reloads never meet, and LBIST sessions never take either
  property p_reload_alone;
    @(posedge clk) disable iff (!rst_n) det_reload |-> !det_step;
  endproperty
  a_reload_alone :
  assert property (p_reload_alone)
  else $error("ring reload and ring step in one cycle");

  property p_lbist_no_det_step;
    @(posedge clk) disable iff (!rst_n) started && mode == rlb_pkg::MODE_LBIST |-> !det_step &&
        !det_reload && !sync_ready;
  endproperty
  a_lbist_no_det_step :
  assert property (p_lbist_no_det_step)
  else $error("deterministic ring activity in an LBIST session");

  // Hold flags never set in deterministic mode
  property p_det_no_hold;
    @(posedge clk) disable iff (!rst_n) det_session && phase_open |-> hold == '0;
  endproperty
  a_det_no_hold :
  assert property (p_det_no_hold)
  else $error("hold flag set in a deterministic session");

endmodule

bind rlb_pattern_gen rlb_pattern_checker #(
    .NUM_CHAINS  (NUM_CHAINS),
    .PRPG_WIDTH  (PRPG_WIDTH),
    .DECOMP_WIDTH(DECOMP_WIDTH),
    .NUM_DOMAINS (NUM_DOMAINS),
    .NUM_GROUPS  (NUM_GROUPS)
) u_pattern_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start(ctl.start),
    .clear(ctl.clear),
    .seed_load(ctl.seed_load),
    .pattern_step(ctl.pattern_step),
    .zero_guard(ctl.zero_guard),
    .capture_arm(ctl.capture_arm),
    .sync_ready(ctl.sync_ready),
    .mode(cfg.cfg.mode),
    .shift_div(cfg.cfg.shift_div),
    .warmup(cfg.cfg.warmup),
    .shift_length(cfg.cfg.shift_length),
    .settle(cfg.cfg.settle),
    .domain_en(cfg.cfg.domain_en[NUM_DOMAINS-1:0]),
    .pulses(cfg.cfg.pulses),
    .stagger(cfg.cfg.stagger),
    .gap(cfg.cfg.gap),
    .sync_channel(chan_in[0]),
    .shift_adv(scan.shift_adv),
    .first_adv(scan.first_adv),
    .last_adv(scan.last_adv),
    .ps_data(scan.ps_data),
    .hold(scan.hold),
    .ring(ring),
    .hold_select(hold_select),
    .det_step(det_step),
    .det_step_done(det_step_done),
    .shift_step(shift_step),
    .det_reload(det_reload)
);
