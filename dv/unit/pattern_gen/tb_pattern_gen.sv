// Pattern generator unit testbench

module tb_pattern_gen #(
    parameter int NUM_CHAINS = 64,
    parameter int NUM_CHANNELS = 4,
    parameter int PRPG_WIDTH = 32,
    parameter int DECOMP_WIDTH = 64,
    parameter int NUM_GROUPS = 8,
    parameter int SEED_ENTRIES = 16
);
  import rlb_model_pkg::*;

  localparam longint WATCHDOG_CYCLES = 20_000_000;
  localparam int MAX_REPORTED = 20;
  localparam int SEED_INDEX_WIDTH = (SEED_ENTRIES > 1) ? $clog2(SEED_ENTRIES) : 1;
  localparam longint unsigned PRPG_MASK = (PRPG_WIDTH == 64) ? '1 : (64'd1 << PRPG_WIDTH) - 1;

  // Session cut kinds
  localparam int CUT_NONE = 0;
  localparam int CUT_CLEAR = 1;
  localparam int CUT_RESET = 2;

  typedef logic [MODEL_MAX_CHAINS-1:0] model_vector_t;

  // Session fields that the pattern generator reads
  typedef struct {
    int prpg_poly;
    int reseed_en;
    int reseed_interval;
    int seed_count;
    int shift_div;
    int slack;
    bit [63:0] weight;
    bit [31:0] low_toggle;
  } pattern_cfg_t;

  // One cycle of session and chain-interface commands
  typedef struct packed {
    logic start;
    logic clear;
    logic reset;
    logic seed_load;
    logic [3:0] seed_index;
    logic pattern_step;
    logic shift_adv;
    logic first_adv;
    logic last_adv;
    logic capture_arm;
    logic [15:0] phase;
    logic [15:0] pulse;
  } drive_t;

  logic clk;
  logic rst_n;
  logic [NUM_CHANNELS-1:0] chan_in;

  rlb_cfg_if #(
      .SEED_ENTRIES(SEED_ENTRIES),
      .DECOMP_WIDTH(DECOMP_WIDTH)
  ) cfg_bus ();
  rlb_ctl_if #(.SEED_ENTRIES(SEED_ENTRIES)) ctl_bus ();
  rlb_scan_if #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_GROUPS(NUM_GROUPS)
  ) scan_bus ();

  rlb_pattern_gen #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .PRPG_WIDTH(PRPG_WIDTH),
      .DECOMP_WIDTH(DECOMP_WIDTH),
      .NUM_GROUPS(NUM_GROUPS),
      .SEED_ENTRIES(SEED_ENTRIES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .chan_in(chan_in),
      .cfg(cfg_bus.pattern),
      .ctl(ctl_bus.pattern),
      .scan(scan_bus.pattern)
  );

  // Tie off what other units would drive
  assign cfg_bus.shadow_load = 1'b0;
  assign ctl_bus.shift_go = 1'b0;
  assign ctl_bus.unload_en = 1'b0;
  assign ctl_bus.shift_ready = 1'b0;
  assign scan_bus.so_data = '0;
  assign scan_bus.so_valid = 1'b0;

  // Drive the lead to the first warm-up step as the specification states it,
  // SETTLE + C + N - W·N with C from the package function, apart from the session
  // controller's arithmetic
  function automatic int spec_warmup_lead(int settle, int window, int shift_div, int warmup);
    int n = shift_div + 1;
    return settle + window + n - warmup * n;
  endfunction

  assign ctl_bus.warmup_lead = rlb_pkg::WARMUP_LEAD_WIDTH'(spec_warmup_lead(
      int'(cfg_bus.cfg.settle),
      int'(rlb_pkg::capture_length(
          cfg_bus.cfg.domain_en, cfg_bus.cfg.pulses, cfg_bus.cfg.stagger, cfg_bus.cfg.gap
      )),
      int'(cfg_bus.cfg.shift_div),
      int'(cfg_bus.cfg.warmup)
  ));

  // Clock and cycle count
  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint cycle;
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Register-file seed port, data one cycle after the index
  logic [DECOMP_WIDTH-1:0] seed_table[SEED_ENTRIES];

  always @(posedge clk) begin
    if (int'(cfg_bus.seed_index) < SEED_ENTRIES)
      cfg_bus.seed_data <= seed_table[cfg_bus.seed_index];
    else cfg_bus.seed_data <= '0;
  end

  always_comb begin
    for (int e = 0; e < SEED_ENTRIES; e++)
      cfg_bus.seed_nonzero[e] = (64'(seed_table[e]) & PRPG_MASK) != 0;
  end

  string test_name;
  int errors;
  string first_error;
  int dump_file;
  longint pulses_checked;
  longint guard_pulses;

  function automatic void report(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= MAX_REPORTED) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Session state of the expectation
  longint unsigned prpg_state;
  logic [NUM_CHAINS-1:0] first_ps_data;
  logic [NUM_GROUPS-1:0] phase_hold;
  longint guard_due[$];
  pattern_cfg_t active_cfg;
  bit chan_forced;
  logic [NUM_CHANNELS-1:0] chan_word;
  bit det_checking;

  function automatic bit zero_entry(int entry);
    if (entry >= SEED_ENTRIES) return 0;
    return (64'(seed_table[entry]) & PRPG_MASK) == 0;
  endfunction

  // Drive one cycle at the falling edge, then check it
  task automatic drive(drive_t d);
    @(negedge clk);
    rst_n = !d.reset;
    ctl_bus.start = d.start;
    ctl_bus.clear = d.clear;
    ctl_bus.seed_load = d.seed_load;
    ctl_bus.seed_index = d.seed_load ? SEED_INDEX_WIDTH'(d.seed_index) :
        SEED_INDEX_WIDTH'($urandom);
    ctl_bus.pattern_step = d.pattern_step;
    scan_bus.shift_adv = d.shift_adv;
    scan_bus.first_adv = d.first_adv;
    scan_bus.last_adv = d.last_adv;
    ctl_bus.capture_arm = d.capture_arm;
    chan_in = chan_forced ? chan_word : NUM_CHANNELS'({$urandom, $urandom});

    // A zero entry reaches seed_data in the next cycle, whose closing edge loads 1 instead, and
    // the zero_guard flop pulses in the cycle after that
    if (d.seed_load && !d.reset && !d.clear && cfg_bus.cfg.mode == rlb_pkg::MODE_LBIST &&
        zero_entry(int'(d.seed_index)))
      guard_due.push_back(cycle + 2);
    #1;
    check_guard();
    if (d.shift_adv && !d.reset && !d.clear) begin
      if (det_checking) check_det_pulse(int'(d.phase), int'(d.pulse));
      else check_pulse(int'(d.phase), int'(d.pulse));
    end
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED %s: cycle watchdog at %0d", test_name, cycle);
      $fatal(1);
    end
  endtask

  // Check that zero_guard pulses exactly in the cycle after each guarded edge
  function automatic void check_guard();
    if (rst_n && ctl_bus.zero_guard === 1'b1) begin
      guard_pulses++;
      if (guard_due.size() == 0) report("zero_guard pulsed with no zero load");
      else if (guard_due[0] != cycle)
        report($sformatf("zero_guard pulsed, expected in cycle %0d after the guarded edge",
                         guard_due[0]));
      else void'(guard_due.pop_front());
    end else if (guard_due.size() > 0 && guard_due[0] <= cycle) begin
      report($sformatf("no zero_guard pulse in cycle %0d, after a guarded edge",
                       guard_due[0]));
      void'(guard_due.pop_front());
    end
  endfunction

  // Check ps_data and hold of one shift_adv against the model
  task automatic check_pulse(int phase, int pulse);
    // The model vectors are MODEL_MAX_CHAINS wide, and its raw outputs are unused
    /* verilator lint_off UNUSEDSIGNAL */
    model_vector_t model_load;
    model_vector_t data;
    model_vector_t weight;
    model_vector_t offered;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [NUM_CHAINS-1:0] chain_load;
    logic [NUM_GROUPS-1:0] exp_hold;
    int model_phase;
    int model_pulse;
    int entry;

    // Load or carry on the PRPG at the phase start
    if (pulse == 0) begin
      entry = rlb_model_reseed_entry(phase);
      if (entry >= 0) begin
        prpg_state = longint'(seed_table[entry]) & PRPG_MASK;
        if (prpg_state == 0) prpg_state = 1;
      end
      exp_hold = NUM_GROUPS'(rlb_model_hold_groups(phase));
      phase_hold = exp_hold;
    end
    exp_hold = phase_hold;

    rlb_model_expand(prpg_state, data, weight, offered);
    if (scan_bus.ps_data !== offered[NUM_CHAINS-1:0])
      report($sformatf("phase %0d pulse %0d state %h: ps_data expected %h seen %h", phase, pulse,
                       prpg_state, offered[NUM_CHAINS-1:0], scan_bus.ps_data));
    if (scan_bus.hold !== exp_hold)
      report($sformatf("phase %0d pulse %0d: hold expected %h seen %h", phase, pulse, exp_hold,
                       scan_bus.hold));

    // Load the chains as the chain interface does, and compare with the model session
    if (pulse == 0) first_ps_data = scan_bus.ps_data;
    for (int i = 0; i < NUM_CHAINS; i++)
      chain_load[i] = scan_bus.hold[i%NUM_GROUPS] ? first_ps_data[i] : scan_bus.ps_data[i];
    if (rlb_model_next_load(model_load, model_phase, model_pulse) != 1 ||
        model_phase != phase || model_pulse != pulse)
      report($sformatf("model session at phase %0d pulse %0d, testbench at %0d %0d", model_phase,
                       model_pulse, phase, pulse));
    else if (chain_load !== model_load[NUM_CHAINS-1:0])
      report($sformatf("phase %0d pulse %0d: chain load expected %h seen %h", phase, pulse,
                       model_load[NUM_CHAINS-1:0], chain_load));
    if (dump_file != 0) $fwrite(dump_file, "load %0d %0d %h\n", phase, pulse, chain_load);

    // Step after the pulse
    prpg_state = longint'(rlb_model_galois_step(prpg_state, rlb_model_poly(
                          PRPG_WIDTH, active_cfg.prpg_poly), PRPG_WIDTH));
    if (prpg_state == 0) prpg_state = 1;
    pulses_checked++;
  endtask

  // Check ps_data and hold of one deterministic shift_adv against the model's trajectory
  function automatic void check_det_pulse(int phase, int pulse);
    // The model vector is MODEL_MAX_CHAINS wide
    /* verilator lint_off UNUSEDSIGNAL */
    model_vector_t expected;
    /* verilator lint_on UNUSEDSIGNAL */
    void'(rlb_model_det_pulse(phase, pulse, expected));
    if (scan_bus.ps_data !== expected[NUM_CHAINS-1:0])
      report($sformatf("deterministic phase %0d pulse %0d: ps_data expected %h seen %h", phase,
                       pulse, expected[NUM_CHAINS-1:0], scan_bus.ps_data));
    if (scan_bus.hold !== '0)
      report($sformatf("deterministic phase %0d pulse %0d: hold %h, expected zero", phase, pulse,
                       scan_bus.hold));
    pulses_checked++;
  endfunction

  // Load the shadow configuration and tell the model
  task automatic set_cfg(pattern_cfg_t c, int length, int patterns);
    rlb_pkg::session_cfg_t s;
    logic [$bits(rlb_pkg::session_cfg_t)-1:0] noise;
    for (int i = 0; i < $bits(noise); i++) noise[i] = 1'($urandom);
    s = rlb_pkg::session_cfg_t'(noise);
    s.mode = rlb_pkg::MODE_LBIST;
    s.mask_en = 1'b0;
    s.prpg_poly = 2'(c.prpg_poly);
    s.reseed_en = 1'(c.reseed_en);
    s.reseed_interval = 24'(c.reseed_interval);
    s.seed_count = 5'(c.seed_count);
    s.shift_div = 3'(c.shift_div);
    s.shift_length = 13'(length);
    s.pattern_count = 25'(patterns);
    s.weight = c.weight;
    s.low_toggle = c.low_toggle;
    cfg_bus.cfg = s;
    active_cfg = c;
    rlb_model_set_config(0, c.prpg_poly, 0, c.reseed_en, 0, c.shift_div, 1, 1, 0, 0, 0, length,
                       patterns, c.reseed_interval, c.seed_count, int'(c.weight[31:0]),
                       int'(c.weight[63:32]), int'(c.low_toggle), 64'd0);
  endtask

  // Fill the seed table, upper bits random, low PRPG_WIDTH bits nonzero
  task automatic random_seeds();
    for (int e = 0; e < SEED_ENTRIES; e++) begin
      longint unsigned value = {$urandom, $urandom};
      while ((value & PRPG_MASK) == 0) value = {$urandom, $urandom};
      seed_table[e] = DECOMP_WIDTH'(value);
      rlb_model_set_seed(e, longint'(value));
    end
  endtask

  task automatic set_seed(int entry, longint unsigned value);
    seed_table[entry] = DECOMP_WIDTH'(value);
    rlb_model_set_seed(entry, longint'(value));
  endtask

  // Play one session as the session controller and chain interface would
  task automatic run_session(pattern_cfg_t c, int length, int patterns, int cut_kind = CUT_NONE,
                             int lead = 2);
    drive_t plan[$];
    longint adv_cycles[$];
    longint gap_cycles[$];
    int n = c.shift_div + 1;
    longint first;
    longint cut = -1;
    drive_t empty = '0;

    $display(
        "session: poly %0d N %0d L %0d P %0d reseed %0d RI %0d SC %0d weight %h LT %h slack %0d cut %0d",
             c.prpg_poly, n, length, patterns, c.reseed_en, c.reseed_interval, c.seed_count,
             c.weight, c.low_toggle, c.slack, cut_kind);
    set_cfg(c, length, patterns);

    // Build the schedule, offsets from the start cycle
    plan.push_back(empty);
    plan[0].start = 1'b1;
    plan[0].seed_load = 1'b1;
    plan[0].seed_index = '0;
    first = 1 + n + 2;
    for (int p = 0; p <= patterns; p++) begin
      longint last = first + longint'(length - 1) * n;
      int entry;
      while (plan.size() <= last + 2) plan.push_back(empty);
      for (int k = 0; k < length; k++) begin
        longint t = first + longint'(k) * n;
        plan[t].shift_adv = 1'b1;
        plan[t].first_adv = (k == 0);
        plan[t].last_adv = (k == length - 1);
        plan[t].phase = 16'(p);
        plan[t].pulse = 16'(k);
        adv_cycles.push_back(t);
      end

      // Reseed and step the hold select after the last strobe
      plan[last+1].pattern_step = 1'b1;
      entry = (p < patterns) ? rlb_model_reseed_entry(p + 1) : -1;
      if (entry >= 0) begin
        plan[last+1].seed_load = 1'b1;
        plan[last+1].seed_index = 4'(entry);
      end
      for (longint t = last + 1; t < last + 1 + c.slack + n + 3; t++) gap_cycles.push_back(t);
      first = last + 1 + c.slack + n + 3;
    end
    repeat (3 + ($urandom % 5)) plan.push_back(empty);

    // Pick the cut cycle, mid-shift or between phases
    if (cut_kind != CUT_NONE) begin
      case ($urandom % 5)
        0: cut = 0;
        1, 2: cut = adv_cycles[$urandom%adv_cycles.size()];
        default: cut = gap_cycles[$urandom%gap_cycles.size()];
      endcase
      while (plan.size() > cut + 1) void'(plan.pop_back());
      if (cut_kind == CUT_CLEAR) begin
        plan[cut].clear = 1'b1;
        repeat (3 + ($urandom % 4)) plan.push_back(empty);
      end else begin
        plan[cut].reset = 1'b1;
        repeat ($urandom % 3) begin
          plan.push_back(empty);
          plan[plan.size()-1].reset = 1'b1;
        end
      end
      $display("  cut at offset %0d", cut);
    end

    idle(lead);
    rlb_model_start();
    foreach (plan[i]) drive(plan[i]);
    if (guard_due.size() > 0) begin
      report($sformatf("session ended with %0d zero loads not guarded", guard_due.size()));
      guard_due.delete();
    end
  endtask

  // Drive a deterministic ring to zero in warm-up step 1. The sync rise in cycle Y puts that
  // step's channel sample in Y + N and its ring update at the end of Y + N + 1.
  task automatic det_zero_step(int shift_div);
    rlb_pkg::session_cfg_t s;
    logic [$bits(rlb_pkg::session_cfg_t)-1:0] noise;
    drive_t d = '0;
    int n = shift_div + 1;
    int stage = rlb_model_inj_stage(0);
    longint rise;
    for (int i = 0; i < $bits(noise); i++) noise[i] = 1'($urandom);
    s = rlb_pkg::session_cfg_t'(noise);
    s.mode = rlb_pkg::MODE_DETERMINISTIC;
    s.shift_div = 3'(shift_div);
    s.warmup = 2;
    s.shift_length = 4;
    s.pattern_count = 1;
    s.settle = 60;
    s.pulses = 0;
    s.stagger = 1'b0;
    s.reseed_en = 1'b0;
    cfg_bus.cfg = s;
    $display("deterministic session: poly %0d N %0d, seed stage %0d, channel 0 at stage %0d",
             s.prpg_poly, n, stage - 1, stage);
    random_seeds();
    set_seed(0, 64'd1 << (stage - 1));
    chan_forced = 1;
    chan_word = '0;
    idle(6);

    // Start, then raise chan_in[0] and hold channel 0 alone through the step 1 sample
    d.start = 1'b1;
    d.seed_load = 1'b1;
    drive(d);
    idle(3);
    rise = cycle + 1;
    guard_due.push_back(rise + longint'(n) + 2);
    chan_word = NUM_CHANNELS'(1);
    idle(n + 1);
    chan_forced = 0;
    idle(8);

    // End the session as an abort would
    d = '0;
    d.clear = 1'b1;
    drive(d);
    idle(4);
    if (guard_due.size() > 0) begin
      report($sformatf("deterministic zero step in cycle %0d not guarded", guard_due[0]));
      guard_due.delete();
    end
  endtask

  // Seed entry 0 of a deterministic session
  localparam int SEED_RANDOM = 0;
  localparam int SEED_ZERO = 1;
  localparam int SEED_ZERO_LOW = 2;

  // Play one deterministic session on the step schedule of the unit contract, with offsets
  // from the start cycle B - 1. A load or step that would leave the ring zero expects the
  // state 1 and a zero_guard pulse in the next cycle.
  task automatic run_det_session(int shift_div, int warmup, int length, int patterns,
                                 int sync_delay, int seed_kind);
    rlb_pkg::session_cfg_t s;
    logic [$bits(rlb_pkg::session_cfg_t)-1:0] noise;
    drive_t plan[$];
    logic [NUM_CHANNELS-1:0] chan_plan[$];
    longint guard_at[$];
    drive_t empty = '0;
    int n = shift_div + 1;
    int pulses = $urandom % 4;
    int window = pulses + 1;
    int settle = 1 + ($urandom % 8);
    int poly = $urandom % 4;
    int expected_guards;
    longint sync;
    longint first;
    longint last;
    longint sync_ready_at;
    longint start_cycle;
    longint unsigned seed;
    longint unsigned state;

    // Raise SETTLE until the warm-up fits in SETTLE + C
    if ((warmup - 1) * n > settle + window) settle = (warmup - 1) * n - window;
    for (int i = 0; i < $bits(noise); i++) noise[i] = 1'($urandom);
    s = rlb_pkg::session_cfg_t'(noise);
    s.mode = rlb_pkg::MODE_DETERMINISTIC;
    s.prpg_poly = 2'(poly);
    s.reseed_en = 1'b0;
    s.shift_div = 3'(shift_div);
    s.settle = 8'(settle);
    s.pulses = 2'(pulses);
    s.stagger = 1'b0;
    s.shift_length = 13'(length);
    s.pattern_count = 25'(patterns);
    s.warmup = 7'(warmup);
    cfg_bus.cfg = s;
    rlb_model_set_config(1, poly, 0, 0, 0, shift_div, settle, int'(s.domain_en), pulses, 0, 0,
                         length, patterns, 1, 1, 0, 0, 0, 64'd0);
    rlb_model_set_warmup(warmup);
    rlb_model_clear_channels();

    // Seed entry 0: random, all zero, or zero in the LBIST bits only
    random_seeds();
    seed = 64'(seed_table[0]);
    if (seed_kind == SEED_ZERO) seed = 0;
    if (seed_kind == SEED_ZERO_LOW) seed &= ~PRPG_MASK;
    set_seed(0, seed);
    $display(
        "deterministic session: poly %0d N %0d W %0d L %0d P %0d SETTLE %0d C %0d sync B+%0d seed %h",
             poly, n, warmup, length, patterns, settle, window, sync_delay + 1, seed);

    // Start with the seed load, and hold chan_in[0] low until it rises in Y
    sync = 2 + longint'(sync_delay);
    first = sync + longint'((warmup + 1) * n + 4);
    sync_ready_at = first - 3;
    plan.push_back(empty);
    plan[0].start = 1'b1;
    plan[0].seed_load = 1'b1;
    plan[0].seed_index = '0;

    // Random channel data, with the sync rise in Y
    last = first;
    for (int p = 0; p <= patterns; p++) begin
      last += longint'((length - 1) * n);
      if (p < patterns) last += longint'(settle + window + n + 4);
    end
    for (longint t = 0; t <= last + 8; t++) begin
      logic [NUM_CHANNELS-1:0] word = NUM_CHANNELS'({$urandom, $urandom});
      if (t < sync) word[0] = 1'b0;
      if (t == sync) word[0] = 1'b1;
      chan_plan.push_back(word);
      if (t > 0) plan.push_back(empty);
    end

    // Load the ring from the seed copy in Y + 1 and in every T of a captured phase
    for (int p = 0; p <= patterns; p++) begin
      longint final_pulse = first + longint'((length - 1) * n);
      state = seed;
      if (state == 0) begin
        state = 1;
        guard_at.push_back((p == 0) ? sync + 2 : first - longint'(settle + window + n + 4) + 1);
      end

      // Step n samples chan_in in F + (n - W - 1)·N - 4 and updates the ring one cycle later
      for (int step = 1; step <= warmup + length; step++) begin
        longint sample = first + longint'((step - warmup - 1) * n) - 4;
        rlb_model_set_channels(p, step, int'(chan_plan[sample]));
        state = longint'(rlb_model_det_step(state, int'(chan_plan[sample])));
        if (state == 0) begin
          state = 1;
          guard_at.push_back(sample + 2);
        end
      end

      // Shift strobes, the hold-select step after the last, and capture_arm before SP
      for (int k = 0; k < length; k++) begin
        longint t = first + longint'(k * n) - 1;
        plan[t].shift_adv = 1'b1;
        plan[t].first_adv = (k == 0);
        plan[t].last_adv = (k == length - 1);
        plan[t].phase = 16'(p);
        plan[t].pulse = 16'(k);
      end
      plan[final_pulse].pattern_step = 1'b1;
      if (p < patterns)
        for (longint t = first - 2; t < final_pulse; t++) plan[t].capture_arm = 1'b1;
      first = final_pulse + longint'(settle + window + n + 4);
    end
    expected_guards = guard_at.size();
    guard_at.sort();

    // Let the local copies of the configuration settle, then run the plan
    idle(6);
    start_cycle = cycle + 1;
    foreach (guard_at[i]) guard_due.push_back(start_cycle + guard_at[i]);
    guard_pulses = 0;
    det_checking = 1;
    chan_forced = 1;
    rlb_model_start();
    foreach (plan[i]) begin
      chan_word = chan_plan[i];
      drive(plan[i]);
      if (cycle != start_cycle + i) report("deterministic plan out of step with the clock");
      if (ctl_bus.sync_ready !== 1'(longint'(i) == sync_ready_at))
        report($sformatf("sync_ready %0d at offset %0d, expected only at F0 - 3 = %0d",
                         ctl_bus.sync_ready, i, sync_ready_at));
    end
    chan_forced = 0;
    det_checking = 0;
    if (guard_due.size() > 0) begin
      report($sformatf("deterministic session ended with %0d guarded edges not seen",
                       guard_due.size()));
      guard_due.delete();
    end
    if (guard_pulses != expected_guards)
      report($sformatf("deterministic session: %0d zero_guard pulses, expected %0d", guard_pulses,
                       expected_guards));
    $display("  %0d zero_guard pulses, %0d expected", guard_pulses, expected_guards);
  endtask

  task automatic idle(int cycles);
    drive_t d = '0;
    repeat (cycles) drive(d);
  endtask

  // Draw a random session configuration
  function automatic pattern_cfg_t random_cfg();
    pattern_cfg_t c;
    c.prpg_poly = $urandom % 4;
    c.reseed_en = $urandom % 2;
    c.reseed_interval = 1 + ($urandom % 4);
    c.seed_count = 1 + ($urandom % SEED_ENTRIES);
    c.shift_div = $urandom % 8;
    c.slack = ($urandom % 4 == 0) ? 2 : 2 + ($urandom % 40);
    if ($urandom % 10 == 0) c.slack = 2 + ($urandom % 300);
    c.weight = '0;
    if ($urandom % 4 != 0)
      for (int g = 0; g < NUM_GROUPS; g++) c.weight[2*g+:2] = 2'($urandom % 3);
    c.low_toggle = ($urandom % 4 == 0) ? 0 : $urandom & group_mask();
    return c;
  endfunction

  function automatic bit [31:0] group_mask();
    return (NUM_GROUPS >= 32) ? 32'hFFFF_FFFF : (32'd1 << NUM_GROUPS) - 1;
  endfunction

  function automatic int random_length();
    case ($urandom % 8)
      0: return 1;
      1: return 2 + ($urandom % 300);
      default: return 1 + ($urandom % 40);
    endcase
  endfunction

  // Weight code for every group
  function automatic bit [63:0] all_weights(bit [1:0] code);
    bit [63:0] w = '0;
    for (int g = 0; g < NUM_GROUPS; g++) w[2*g+:2] = code;
    return w;
  endfunction

  // Run sessions for the galois check: one per seed from the list, entry 0 only
  task automatic run_dump();
    string dump_path;
    string seeds_path;
    int seeds_file;
    int poly;
    int length;
    int patterns;
    int low_toggle;
    longint unsigned seed;
    pattern_cfg_t c;
    if (!$value$plusargs("DUMP=%s", dump_path) || !$value$plusargs("DUMP_SEEDS=%s", seeds_path))
      begin
      report("dump mode needs +DUMP and +DUMP_SEEDS");
      return;
    end
    if (!$value$plusargs("DUMP_POLY=%d", poly)) poly = 0;
    if (!$value$plusargs("DUMP_L=%d", length)) length = 8;
    if (!$value$plusargs("DUMP_P=%d", patterns)) patterns = 3;
    if (!$value$plusargs("DUMP_LOW_TOGGLE=%h", low_toggle)) low_toggle = 0;
    seeds_file = $fopen(seeds_path, "r");
    dump_file = $fopen(dump_path, "w");
    if (seeds_file == 0 || dump_file == 0) begin
      report("cannot open the dump files");
      return;
    end
    c = random_cfg();
    c.prpg_poly = poly;
    c.reseed_en = 0;
    c.weight = '0;
    c.low_toggle = low_toggle & group_mask();
    $fwrite(dump_file, "config %0d %0d %0d %0d %0d %h\n", NUM_CHAINS, PRPG_WIDTH, poly, length,
            patterns, c.low_toggle);
    while ($fscanf(seeds_file, "%h", seed) == 1) begin
      random_seeds();
      set_seed(0, seed);
      $fwrite(dump_file, "seed %h\n", seed);
      run_session(c, length, patterns);
    end
    $fwrite(dump_file, "end\n");
    $fclose(dump_file);
    $fclose(seeds_file);
    dump_file = 0;
  endtask

  // Directed and random cases
  task automatic run_test();
    pattern_cfg_t c;
    int sessions;
    case (test_name)
      "pg_poly": begin
        for (int poly = 0; poly < 4; poly++) begin
          c = random_cfg();
          c.prpg_poly = poly;
          random_seeds();
          run_session(c, random_length(), 1 + ($urandom % 4));
        end
      end
      "pg_weight": begin
        for (int code = 0; code < 4; code++) begin
          c = random_cfg();
          c.weight = (code < 3) ? all_weights(2'(code)) : c.weight;
          if (code == 3)
            for (int g = 0; g < NUM_GROUPS; g++) c.weight[2*g+:2] = 2'(g % 3);
          random_seeds();
          run_session(c, random_length(), 2);
        end
      end
      "pg_low_toggle": begin
        for (int i = 0; i < 4; i++) begin
          c = random_cfg();
          c.low_toggle = (i == 0) ? group_mask() : $urandom & group_mask();
          if (i == 1) c.weight = '0;
          random_seeds();
          run_session(c, 1 + ($urandom % 24), 10);
        end
      end
      "pg_reseed": begin
        for (int interval = 1; interval <= 3; interval++) begin
          for (int k = 0; k < 3; k++) begin
            c = random_cfg();
            c.reseed_en = 1;
            c.reseed_interval = interval;
            c.seed_count = (k == 0) ? 1 : (k == 1) ? ((SEED_ENTRIES > 1) ? 2 : 1) : SEED_ENTRIES;
            random_seeds();
            run_session(c, 1 + ($urandom % 20), 7);
          end
        end
      end
      "pg_clear": begin
        for (int i = 0; i < 8; i++) begin
          c = random_cfg();
          random_seeds();
          run_session(c, 1 + ($urandom % 30), 1 + ($urandom % 4), CUT_CLEAR);
          c = random_cfg();
          run_session(c, 1 + ($urandom % 30), 1 + ($urandom % 3));
        end
      end
      "pg_reset": begin
        for (int i = 0; i < 8; i++) begin
          c = random_cfg();
          random_seeds();
          run_session(c, 1 + ($urandom % 30), 1 + ($urandom % 4), CUT_RESET);
          c = random_cfg();
          run_session(c, 1 + ($urandom % 30), 1 + ($urandom % 3), CUT_NONE, 0);
        end
      end
      "pg_zero_guard": begin
        longint unsigned upper = (PRPG_WIDTH < DECOMP_WIDTH) ? ~PRPG_MASK : 0;

        // A zero seed in use never reaches the unit in a session, because the
        // start check refuses it, and the bound checker asserts exactly that.
        // Turn the assert directives off for the zero-seed sessions only. Verilator
        // ignores scope arguments, so this is every assertion. Cover directives stay
        // on, so the zero-guard cover points count these sessions.
        $display("assertions off for the zero-seed sessions");
        $assertcontrol(4, 15, 1);
        c = random_cfg();
        c.reseed_en = 0;
        random_seeds();
        set_seed(0, upper & {$urandom, $urandom});
        run_session(c, 1 + ($urandom % 20), 2);
        if (guard_pulses != 1)
          report($sformatf("zero seed at start: %0d zero_guard pulses", guard_pulses));

        // Reseed into a zero entry
        if (SEED_ENTRIES > 1) begin
          guard_pulses = 0;
          c = random_cfg();
          c.reseed_en = 1;
          c.reseed_interval = 1;
          c.seed_count = 2;
          random_seeds();
          set_seed(1, upper & {$urandom, $urandom});
          run_session(c, 1 + ($urandom % 20), 2);
          if (guard_pulses != 1)
            report($sformatf("zero seed at reseed: %0d zero_guard pulses", guard_pulses));
        end

        // Zero step in deterministic mode, where a one-hot seed can reach it. Assertions stay
        // off because these sessions end with clear before any shift strobe.
        if (rlb_model_inj_stage(0) > 0) begin
          for (int shift_div = 0; shift_div < 8; shift_div += 7) begin
            guard_pulses = 0;
            det_zero_step(shift_div);
            if (guard_pulses != 1)
              report($sformatf("deterministic zero step: %0d zero_guard pulses", guard_pulses));
          end
        end else $display("no deterministic zero step: channel 0 is injected at stage 0");
        $assertcontrol(3, 15, 1);
        $display("assertions on");
        guard_pulses = 0;
        c = random_cfg();
        random_seeds();
        run_session(c, 1 + ($urandom % 20), 2);
      end
      "pg_det_zero_seed": begin
        // Seed kinds in order: random, all zero, zero in the LBIST bits only
        for (int kind = SEED_RANDOM; kind <= SEED_ZERO_LOW; kind++) begin
          if (kind == SEED_ZERO_LOW && PRPG_WIDTH == DECOMP_WIDTH) continue;
          for (int shift_div = 0; shift_div < 8; shift_div += 7) begin
            run_det_session(shift_div, 0, 1 + ($urandom % 6), 2, 0, kind);
            run_det_session(shift_div, 1 + ($urandom % 12), 1 + ($urandom % 6), 2, $urandom % 6,
                            kind);
          end
        end

        // An LBIST session after the deterministic ones
        c = random_cfg();
        random_seeds();
        run_session(c, 1 + ($urandom % 20), 2);
      end
      "pg_random": begin
        if (!$value$plusargs("SESSIONS=%d", sessions)) sessions = 100;
        for (int i = 0; i < sessions; i++) begin
          c = random_cfg();
          if ($urandom % 2 == 0) random_seeds();
          run_session(c, random_length(), 1 + ($urandom % 6), CUT_NONE, 2 + ($urandom % 3));
          $display("progress: %0d sessions, %0d pulses checked, %0d errors", i + 1,
                   pulses_checked, errors);
        end
      end
      "pg_dump": run_dump();
      default: begin
        $display("TEST FAILED %s: unknown test name", test_name);
        $fatal(1);
      end
    endcase
  endtask

  initial begin
    drive_t reset_cycle;
    int seed;
    reset_cycle = '0;
    reset_cycle.reset = 1'b1;
    errors = 0;
    dump_file = 0;
    pulses_checked = 0;
    guard_pulses = 0;
    chan_forced = 0;
    chan_word = '0;
    det_checking = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "pg_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (rlb_model_build(NUM_CHAINS, 4096, 1, NUM_CHANNELS, PRPG_WIDTH, DECOMP_WIDTH, 32, 8,
                      NUM_GROUPS, SEED_ENTRIES, 64) != 0) begin
      $display("TEST FAILED %s: model build refused the parameter set", test_name);
      $fatal(1);
    end
    $display("test %s: chains %0d PRPG %0d DECOMP %0d groups %0d seed entries %0d seed %0d",
             test_name, NUM_CHAINS, PRPG_WIDTH, DECOMP_WIDTH, NUM_GROUPS, SEED_ENTRIES, seed);

    // Reset with a live seed table
    for (int e = 0; e < SEED_ENTRIES; e++) set_seed(e, rlb_model_seed_reset_value(e));
    rst_n = 1'b0;
    ctl_bus.start = 1'b0;
    ctl_bus.clear = 1'b0;
    ctl_bus.seed_load = 1'b0;
    ctl_bus.seed_index = '0;
    ctl_bus.pattern_step = 1'b0;
    ctl_bus.capture_arm = 1'b0;
    scan_bus.shift_adv = 1'b0;
    scan_bus.first_adv = 1'b0;
    scan_bus.last_adv = 1'b0;
    chan_in = '0;
    repeat (4) drive(reset_cycle);

    run_test();
    idle(4);

    $display("%0d shift strobes checked", pulses_checked);
    if (errors == 0 && pulses_checked > 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      if (errors == 0) first_error = "no shift strobe was checked";
      $display("%0d errors", errors);
      $display("TEST FAILED %s: %s", test_name, first_error);
      $fatal(1);
    end
  end

endmodule
