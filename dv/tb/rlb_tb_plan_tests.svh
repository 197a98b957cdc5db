// Test-plan scenarios at the top level

class rlb_tb_plan_tests extends rlb_tb_infield_tests;
  // Shift pulses of the recorded session, by pulse index from S0 pulse 0
  bit [2047:0] pulse_si[$];
  bit [2047:0] pulse_so[$];
  bit recording;
  bit recorder_running;

  function new(virtual rlb_tb_if bus, build_t params);
    super.new(bus, params);
  endfunction

  // Chain length in the generic CUT model (rlb_tb_cut)
  function int cut_length(int chain);
    if (build.longest_chain == 1) return 1;
    if (chain % 5 == 0) return build.longest_chain;
    if (chain % 7 == 1) return 1;
    return 1 + ((chain * 97 + 13) % build.longest_chain);
  endfunction

  // Record chain_si and chain_so of every shift pulse of a running session
  task record_pulses();
    int scan_en;
    int clk_en;
    int active;
    int done_flag;
    int kind;
    int phase;
    int index;
    recorder_running = 1;
    forever begin
      @(negedge vif.clk);
      #2;
      if (recording && running(vif.cycle) && !sess_aborted) begin
        void'(rlb_model_cycle(vif.cycle - sess_b, scan_en, clk_en, active, done_flag, kind, phase,
                              index));
        if (kind == PULSE_SHIFT) begin
          pulse_si.push_back(vif.chain_si);
          pulse_so.push_back(vif.chain_so);
        end
      end
    end
  endtask

  task start_recording();
    if (!recorder_running) begin
      fork
        record_pulses();
      join_none
    end
    pulse_si.delete();
    pulse_so.delete();
    recording = 1;
  endtask

  // Per-pattern period from the first shift pulses against L*N + SETTLE + C + 4
  function void check_period(session_cfg_t cfg, string what);
    int budget = cfg.shift_length * (cfg.shift_div + 1) + cfg.settle + capture_length(cfg) + 4;
    if (first_pulses.size() != cfg.pattern_count + 1) begin
      fail($sformatf("%s: saw %0d shift phases, expected %0d", what, first_pulses.size(),
                     cfg.pattern_count + 1));
    end
    for (int p = 1; p < first_pulses.size(); p++) begin
      if (first_pulses[p] - first_pulses[p-1] != longint'(budget)) begin
        fail($sformatf("%s: period %0d before S%0d, expected %0d", what,
                       first_pulses[p] - first_pulses[p-1], p, budget));
      end
    end
    note($sformatf("%s: %0d phases, period %0d", what, first_pulses.size(), budget));
  endfunction

  // A chain of length l unloads, in pulse k >= l of a phase, the bit loaded l pulses before.
  // A chain in a domain that does not capture is a delay line of l pulses across phases.
  function void check_fall_through(session_cfg_t cfg, string what);
    int length = cfg.shift_length;
    int total = pulse_si.size();
    int shortest_checked = 0;
    int longest_checked = 0;
    longint bits_checked = 0;
    if (total != (cfg.pattern_count + 1) * length) begin
      fail($sformatf("%s: recorded %0d shift pulses, expected %0d", what, total,
                     (cfg.pattern_count + 1) * length));
    end
    for (int i = 0; i < build.num_chains; i++) begin
      int chain_length = cut_length(i);
      bit captured = cfg.domain_en[cut_domain(i)];
      int checked = 0;
      for (int g = chain_length; g < total; g++) begin
        if (captured && g % length < chain_length) continue;
        if (pulse_so[g][i] != pulse_si[g-chain_length][i]) begin
          fail($sformatf("%s: chain %0d (length %0d) unloads %0d in pulse %0d of S%0d, loaded %0d",
                         what, i, chain_length, pulse_so[g][i], g % length, g / length,
                         pulse_si[g-chain_length][i]));
        end
        checked++;
      end
      bits_checked += longint'(checked);
      if (checked > 0 && chain_length == 1) shortest_checked++;
      if (checked > 0 && chain_length == build.longest_chain) longest_checked++;
    end
    note($sformatf("%s: %0d pad and hold bits checked, %0d chains of length 1 and %0d of length %0d",
                   what, bits_checked, shortest_checked, longest_checked, build.longest_chain));
    if (shortest_checked == 0) fail($sformatf("%s: no chain of length 1 was checked", what));
    if (longest_checked == 0 && !cfg.domain_en[cut_domain(0)]) begin
      fail($sformatf("%s: no chain of length %0d was checked", what, build.longest_chain));
    end
  endfunction

  // Chains of length 1 beside chains of the longest length, at L = LONGEST_CHAIN and above
  task test_plan_chain_lengths();
    session_cfg_t cfg = default_cfg();
    int lengths[$];
    lengths.push_back(build.longest_chain);
    if (build.max_chain_length > build.longest_chain) lengths.push_back(build.max_chain_length);
    cfg.pulses = 1;
    cfg.weight0 = random_weights(build.num_groups);
    foreach (lengths[n]) begin
      for (int captured_all = 0; captured_all < 2; captured_all++) begin
        cfg.shift_length = lengths[n];
        cfg.domain_en = int'(domain_mask());
        if (captured_all == 0) cfg.domain_en &= ~(1 << cut_domain(0));
        cfg.golden = 0;
        start_recording();
        run_session(cfg);
        recording = 0;
        if (!sess_accepted) fail("chain-length session refused");
        check_fall_through(cfg, $sformatf("L %0d DOMAIN_EN %02h", lengths[n], cfg.domain_en));
        cfg.golden = final_signature;
        run_session(cfg, 1);
        require_result(1, "chain-length rerun against the model's signature");
      end
    end
  endtask

  // Cycle halfway through the running session
  function longint mid_session();
    return sess_b + rlb_model_end_cycle() / 2;
  endfunction

  // Request a start and an abort from the given sources with one request cycle
  task collide(bit abort_by_sm, bit start_by_sm, longint request);
    bit slverr;
    if (abort_by_sm) sm_abort_pulse(request);
    if (start_by_sm) sm_start_pulse(request);
    if (!abort_by_sm && !start_by_sm) begin
      apb_write(ADDR_CTRL, 32'h3, 4'hF, request, slverr);
    end else if (!abort_by_sm) begin
      apb_write(ADDR_CTRL, 32'h2, 4'hF, request, slverr);
    end else if (!start_by_sm) begin
      apb_write(ADDR_CTRL, 32'h1, 4'hF, request, slverr);
    end
    wait_until(request + 3);
  endtask

  // Start and abort in one request cycle from each pair of sources, idle and busy
  task test_plan_collisions();
    session_cfg_t cfg = default_cfg();
    longint request;
    bit [31:0] value;
    int ignored;
    cfg.pattern_count = (build.longest_chain < 8) ? 20 : 1;
    run_session(cfg);
    cfg.golden = final_signature;
    program_cfg(cfg);

    for (int pair = 0; pair < 4; pair++) begin
      bit abort_by_sm = pair[1];
      bit start_by_sm = pair[0];
      string sources = $sformatf("%s abort and %s start", abort_by_sm ? "sm" : "APB",
                                 start_by_sm ? "sm" : "APB");

      note({sources, " while busy: the abort acts and the start is ignored",
            start_by_sm ? ", so done and fail rise in Q + 2" : ""});
      write(ADDR_IRQ_STATUS, 32'h7F);
      start_apb(request);
      wait_until(sess_r + 3);
      ignored = starts_ignored;
      collide(abort_by_sm, start_by_sm, mid_session());
      if (!sess_aborted) fail({sources, " while busy: the abort did not act"});
      if (sess_r != request) fail({sources, " while busy: the start opened a session"});
      if (starts_ignored != ignored + 1) fail({sources, " while busy: the start was not ignored"});
      wait_cycles(4);
      read(ADDR_STATUS, value);
      if (!value[ST_ABORTED] || value[ST_SM_MISSED] != start_by_sm ||
          value[ST_DONE] != start_by_sm || value[ST_FAIL] != start_by_sm || value[ST_PASS] ||
          value[ST_BUSY]) begin
        fail($sformatf("%s while busy: STATUS 0x%03h", sources, value));
      end
      read(ADDR_IRQ_STATUS, value);
      if (!value[IRQ_ABORT] || !value[IRQ_START_IGNORED] || value[IRQ_DONE] != start_by_sm ||
          value[IRQ_FAIL] != start_by_sm) begin
        fail($sformatf("%s while busy: IRQ_STATUS 0x%02h", sources, value));
      end

      note({sources, " while idle: the abort does nothing and the start is served"});
      request = vif.cycle + 3;
      collide(abort_by_sm, start_by_sm, request);
      if (sess_r != request || sess_aborted || sess_from_sm != start_by_sm) begin
        fail({sources, " while idle: the start was not served"});
      end
      wait_session_end();
      read_results();
      require_result(1, {sources, " while idle"});
    end

    note("APB start and sm_start in one cycle while busy: both are ignored, the session fails");
    start_apb(request);
    wait_until(sess_r + 3);
    ignored = starts_ignored;
    begin
      longint both = mid_session();
      bit slverr;
      sm_start_pulse(both);
      apb_write(ADDR_CTRL, 32'h1, 4'hF, both, slverr);
    end
    if (sess_r != request) fail("a start while busy opened a session");
    wait_session_end();
    read_results();
    if (starts_ignored != ignored + 2) fail("two starts while busy were not both ignored");
    require_result(0, "session with a missed sm_start beside an APB start");

    note("APB start and sm_start in one cycle while idle: sm_start wins");
    request = vif.cycle + 3;
    sm_start_pulse(request);
    begin
      bit slverr;
      apb_write(ADDR_CTRL, 32'h1, 4'hF, request, slverr);
    end
    wait_until(request + 3);
    if (sess_r != request || !sess_from_sm) fail("sm_start did not win the tie while idle");
    wait_session_end();
    read_results();
    require_result(1, "sm_start that won a tie");

    // Requests arbitrated in E - 1 and E, with E the cycle in which done rises
    for (int source = 0; source < 2; source++) begin
      for (int offset = 2; offset >= 1; offset--) begin
        string what = $sformatf("%s arbitrated in %s", (source != 0) ? "sm_start" : "APB start",
                                (offset == 2) ? "E - 1" : "E");
        longint end_cycle;
        bit slverr;
        note(what);
        start_apb(request);
        wait_until(sess_r + 3);
        end_cycle = sess_e;
        ignored = starts_ignored;
        if (source != 0) sm_start_pulse(end_cycle - longint'(offset));
        else apb_write(ADDR_CTRL, 32'h1, 4'hF, end_cycle - longint'(offset), slverr);
        wait_until(end_cycle + 3);
        if (offset == 2 && (starts_ignored != ignored + 1 || sess_r != request)) begin
          fail({what, ": not ignored"});
        end
        if (offset == 1 && sess_r != end_cycle - 1) fail({what, ": not served"});
        wait_session_end();
        read_results();
        require_result(offset == 1 || source == 0, what);
      end
    end

    note("abort in E - 1 of an APB session acts and done stays low, in E it finds the block idle");
    for (int offset = 2; offset >= 1; offset--) begin
      bit slverr;
      start_apb(request);
      wait_until(sess_r + 3);
      apb_write(ADDR_CTRL, 32'h2, 4'hF, sess_e - longint'(offset), slverr);
      wait_session_end();
      read_results();
      if (sess_aborted != (offset == 2)) begin
        fail($sformatf("abort arbitrated in %s: aborted %0d", (offset == 2) ? "E - 1" : "E",
                       sess_aborted));
      end
      if (offset == 1) require_result(1, "session with an abort arbitrated in E");
    end
  endtask

  // One refused start for each CFG_ERROR cause alone
  task refuse_alone(session_cfg_t cfg, bit use_sm, int cause, string what);
    run_session(cfg, use_sm);
    if (sess_accepted || sess_cfg_error != (32'd1 << cause)) begin
      fail($sformatf("%s: CFG_ERROR 0x%03h, expected bit %0d alone", what, sess_cfg_error, cause));
    end
    if (!exp_done || !exp_fail) fail($sformatf("%s: done and fail not raised", what));
  endtask

  task test_plan_cfg_causes();
    session_cfg_t cfg = default_cfg();
    session_cfg_t bad;
    bit [63:0] entry0 = seeds[0];
    int warmup = encoder_warmup(build.longest_chain);
    cfg.pattern_count = 1;
    write(ADDR_WARMUP, 0);

    note("bit 0: shift length out of range");
    bad = cfg;
    bad.shift_length = build.max_chain_length + 1;
    refuse_alone(bad, 0, 0, "L above MAX_CHAIN_LENGTH");
    if (build.longest_chain > 1) begin
      bad.shift_length = build.longest_chain - 1;
      refuse_alone(bad, 1, 0, "L below LONGEST_CHAIN");
    end

    note("bit 1: pattern count out of range");
    bad = cfg;
    bad.pattern_count = 0;
    refuse_alone(bad, 1, 1, "P = 0");
    bad.pattern_count = (1 << 24) + 1;
    refuse_alone(bad, 0, 1, "P = 2^24 + 1");

    note("bit 2: SETTLE 0");
    bad = cfg;
    bad.settle = 0;
    refuse_alone(bad, 0, 2, "SETTLE 0");

    note("bit 3: no domain enabled");
    bad = cfg;
    bad.domain_en = 0;
    refuse_alone(bad, 1, 3, "DOMAIN_EN 0");

    note("bit 4: reseed fields");
    bad = cfg;
    bad.reseed_en = 1;
    bad.reseed_interval = 0;
    bad.seed_count = 1;
    refuse_alone(bad, 0, 4, "RESEED_INTERVAL 0");
    bad.reseed_interval = 1;
    bad.seed_count = 0;
    refuse_alone(bad, 1, 4, "SEED_COUNT 0");
    bad.seed_count = build.seed_entries + 1;
    refuse_alone(bad, 0, 4, "SEED_COUNT above SEED_ENTRIES");

    note("bit 5: a zero seed in use");
    write_seed(0, (build.prpg_width < 64) ? (64'd1 << build.prpg_width) : 64'd0);
    refuse_alone(cfg, 0, 5, "entry 0 zero in its low PRPG_WIDTH bits");
    write_seed(0, 0);
    bad = cfg;
    bad.mode = 1;
    fit_warmup(bad, warmup);
    write(ADDR_WARMUP, 32'(warmup));
    refuse_alone(bad, 0, 5, "entry 0 zero in deterministic mode");
    write(ADDR_WARMUP, 0);
    write_seed(0, entry0);
    if (build.seed_entries > 1) begin
      bit [63:0] entry1 = seeds[1];
      write_seed(1, 0);
      bad = cfg;
      bad.reseed_en = 1;
      bad.seed_count = 2;
      refuse_alone(bad, 1, 5, "entry 1 zero within the seed count");
      write_seed(1, entry1);
    end

    note("bit 6: weight code 3");
    bad = cfg;
    bad.weight0 = 32'h3 << (2 * (build.num_groups - 1 < 15 ? build.num_groups - 1 : 15));
    refuse_alone(bad, 0, 6, "weight code 3 in WEIGHT0");
    if (build.num_groups > 16) begin
      bad = cfg;
      bad.weight1 = 32'h3 << (2 * (build.num_groups - 17));
      refuse_alone(bad, 1, 6, "weight code 3 in WEIGHT1");
    end

    note("bit 7: deterministic mode from sm_start");
    bad = cfg;
    bad.mode = 1;
    refuse_alone(bad, 1, 7, "MODE 1 from sm_start");

    note("bit 8: mask fields");
    bad = cfg;
    bad.mask_en = 1;
    set_mask_fields(0, 1);
    refuse_alone(bad, 0, 8, "MASK_INTERVAL 0");
    set_mask_fields(1, 0);

    note("bit 9: warm-up does not fit");
    bad = cfg;
    bad.mode = 1;
    bad.settle = 255;
    bad.pulses = 3;
    write(ADDR_WARMUP, 32'(build.decomp_width + 1));
    refuse_alone(bad, 0, 9, "WARMUP above DECOMP_WIDTH");
    bad.settle = 1;
    bad.pulses = 0;
    bad.stagger = 0;
    write(ADDR_WARMUP, 4);
    refuse_alone(bad, 0, 9, "(W - 1)N above SETTLE + C");
    write(ADDR_WARMUP, 0);

    note("the unchanged configuration runs from both sources");
    run_session(cfg, 0);
    if (!sess_accepted) fail("valid configuration refused from APB");
    run_session(cfg, 1);
    if (!sess_accepted) fail("valid configuration refused from sm_start");
  endtask

  // State of the hold-select register in S_p, from its definition
  function bit [31:0] hold_select(int phase);
    bit [31:0] value = 32'h9E37_79B9;
    repeat (phase) value = {value[30:0], 1'b0} ^ (value[31] ? 32'h0040_0007 : 32'h0);
    return value;
  endfunction

  // Fraction of ones per weight code, and held groups constant through each phase
  function void check_weights(session_cfg_t cfg, string what);
    int length = cfg.shift_length;
    longint ones[3];
    longint bits[3];
    for (int p = 0; p <= cfg.pattern_count; p++) begin
      bit [31:0] hold = hold_select(p) & cfg.low_toggle;
      for (int i = 0; i < build.num_chains; i++) begin
        int group = i % build.num_groups;
        int code = (group < 16) ? int'(cfg.weight0[2*group+:2]) : int'(cfg.weight1[2*(group-16)+:2]);
        bit first = pulse_si[p*length][i];
        bit constant = 1;
        for (int k = 0; k < length; k++) begin
          bit value = pulse_si[p*length+k][i];
          if (value != first) constant = 0;
          if (code < 3) begin
            ones[code] += longint'(value);
            bits[code]++;
          end
        end
        if (hold[group] && !constant) begin
          fail($sformatf("%s: chain %0d of held group %0d changes in S%0d", what, i, group, p));
        end
        if (!hold[group] && constant && length >= 64) begin
          fail($sformatf("%s: chain %0d of group %0d is constant through S%0d without a hold",
                         what, i, group, p));
        end
      end
    end
    for (int code = 0; code < 3; code++) begin
      real expected = (code == 0) ? 0.5 : (code == 1) ? 0.25 : 0.75;
      real seen;
      if (bits[code] == 0) continue;
      seen = real'(ones[code]) / real'(bits[code]);
      note($sformatf("%s: code %0d gives %0.4f ones over %0d bits, expected %0.2f", what, code,
                     seen, bits[code], expected));
      if (cfg.low_toggle == 0 && bits[code] >= 4096 && (seen < expected - 0.03 || seen > expected + 0.03)) begin
        fail($sformatf("%s: weight code %0d gives a fraction of ones of %0.4f", what, code, seen));
      end
    end
  endfunction

  // Each weight code on every group, a mix, and low-toggle with each code
  task test_plan_weights();
    session_cfg_t cfg = default_cfg();
    bit [31:0] all_groups = 32'(width_mask(build.num_groups));
    cfg.pattern_count = 3;
    for (int step = 0; step < 6; step++) begin
      string what;
      cfg.weight0 = 0;
      cfg.weight1 = 0;
      cfg.low_toggle = 0;
      for (int g = 0; g < build.num_groups; g++) begin
        int code = (step < 3) ? step : g % 3;
        if (g < 16) cfg.weight0[2*g+:2] = 2'(code);
        else cfg.weight1[2*(g-16)+:2] = 2'(code);
      end
      if (step == 4) cfg.low_toggle = all_groups;
      if (step == 5) cfg.low_toggle = 32'h1;
      what = $sformatf("W0 %08h W1 %08h LT %08h", cfg.weight0, cfg.weight1, cfg.low_toggle);
      cfg.golden = 0;
      start_recording();
      run_session(cfg);
      recording = 0;
      if (!sess_accepted) fail({what, ": refused"});
      check_weights(cfg, what);
      cfg.golden = final_signature;
      run_session(cfg, 1);
      require_result(1, {what, ": rerun against the model's signature"});
    end
  endtask

  // Every shift divider
  task test_plan_shift_div();
    session_cfg_t cfg = default_cfg();
    for (int divider = 0; divider < 8; divider++) begin
      cfg.shift_div = divider;
      cfg.pattern_count = 2;
      cfg.prpg_poly = int'($urandom_range(3));
      cfg.golden = 0;
      run_session(cfg);
      check_period(cfg, $sformatf("N = %0d", divider + 1));
      cfg.golden = final_signature;
      run_session(cfg, 1);
      require_result(1, $sformatf("N = %0d against the model's signature", divider + 1));
    end
  endtask

  // Pulses 1 to 4, SETTLE 1 and 255, GAP 0 and 15
  task test_plan_capture();
    session_cfg_t cfg = default_cfg();
    int settles[2] = '{1, 255};
    cfg.pattern_count = 2;
    for (int pulses = 0; pulses < 4; pulses++) begin
      foreach (settles[s]) begin
        cfg.pulses = pulses;
        cfg.settle = settles[s];
        cfg.stagger = 0;
        cfg.domain_en = int'($urandom_range(255, 1)) & int'(domain_mask());
        if (cfg.domain_en == 0) cfg.domain_en = 1;
        run_session(cfg);
        check_period(cfg, $sformatf("simultaneous PCAP %0d SETTLE %0d", pulses + 1, cfg.settle));
      end
    end
    for (int gap = 0; gap <= 15; gap += 15) begin
      foreach (settles[s]) begin
        cfg.pulses = int'($urandom_range(3));
        cfg.settle = settles[s];
        cfg.stagger = 1;
        cfg.gap = gap;
        cfg.domain_en = int'(domain_mask());
        if (build.num_domains > 2) cfg.domain_en &= ~2;
        run_session(cfg);
        check_period(cfg, $sformatf("staggered PCAP %0d GAP %0d SETTLE %0d", cfg.pulses + 1, gap,
                                    cfg.settle));
        cfg.golden = final_signature;
        run_session(cfg, 1);
        require_result(1, "staggered session against the model's signature");
        cfg.golden = 0;
      end
    end
  endtask

  // Deterministic mode at W = 0 and at the largest W that the start check accepts
  task test_plan_warmup();
    session_cfg_t cfg = default_cfg();
    cfg.mode = 1;
    cfg.pattern_count = 2;
    cfg.pulses = 0;
    cfg.stagger = 0;
    apb_max_idle = 12;

    note("W = 0 at N = 1 and N = 8");
    pad_care_min = 2;
    pad_care_max = 10;
    for (int divider = 0; divider < 8; divider += 7) begin
      cfg.shift_div = divider;
      cfg.settle = 1;
      det_run(cfg, 0);
      if (!sess_accepted) fail("W = 0 refused");
      check_period(cfg, $sformatf("deterministic W = 0, N = %0d", divider + 1));
    end
    pad_care_min = 10;
    pad_care_max = 90;

    // The largest W with (W - 1)N <= SETTLE + C at SETTLE 255 and C 1, capped by DECOMP_WIDTH
    for (int divider = 0; divider < 8; divider += 7) begin
      int largest = 256 / (divider + 1) + 1;
      if (largest > build.decomp_width) largest = build.decomp_width;
      cfg.shift_div = divider;
      cfg.settle = (largest - 1) * (divider + 1) - 1;
      if (cfg.settle < 1) cfg.settle = 1;
      note($sformatf("largest accepted W = %0d at N = %0d, SETTLE %0d", largest, divider + 1,
                     cfg.settle));
      det_run(cfg, largest);
      if (!sess_accepted) fail($sformatf("W = %0d at its fit limit refused", largest));
      check_period(cfg, $sformatf("deterministic W = %0d, N = %0d", largest, divider + 1));
      cfg.golden = final_signature;
      det_run(cfg, largest, 1);
      require_result(1, "deterministic rerun at the largest W");
      cfg.golden = 0;
      det_refused(cfg, largest + 1, 32'h200, "one step beyond the largest W");
    end
    write(ADDR_WARMUP, 0);
  endtask

  // Word 1 of each listed pattern zeroes a ring that holds the one-hot seed. Word 1 of every
  // other pattern also injects channel 1, which keeps its ring nonzero.
  function void zero_guard_words(session_cfg_t cfg, int warmup, int zero_patterns[$]);
    int steps = warmup + cfg.shift_length;
    pad_words.delete();
    care_mask.delete();
    care_value.delete();
    for (int p = 0; p <= cfg.pattern_count; p++) begin
      bit zero = 0;
      foreach (zero_patterns[z]) if (zero_patterns[z] == p) zero = 1;
      for (int n = 1; n <= steps; n++) begin
        int key = p * steps + n - 1;
        bit [31:0] word = $urandom & 32'(width_mask(build.num_channels));
        if (n == 1) word = zero ? 32'h1 : (word | 32'h2);
        pad_words[longint'(key)] = word;
      end
    end
  endfunction

  // One deterministic session whose ring is driven to zero in the given patterns
  task zero_guard_session(session_cfg_t cfg, int warmup, int zero_patterns[$], string what);
    bit [31:0] value;
    int steps = warmup + cfg.shift_length;
    note($sformatf("%s: ring zero in step 1 of %0d patterns", what, zero_patterns.size()));
    zero_guard_words(cfg, warmup, zero_patterns);

    // Confirm the zero steps with the model's unguarded step
    for (int p = 0; p <= cfg.pattern_count; p++) begin
      int entry = (cfg.reseed_en != 0) ? (p / cfg.reseed_interval) % cfg.seed_count : 0;
      longint unsigned seed = longint'(seeds[entry]);
      int key = p * steps;
      bit zero = rlb_model_det_step(seed, int'(pad_words[longint'(key)])) == 0;
      bit wanted = 0;
      foreach (zero_patterns[z]) if (zero_patterns[z] == p) wanted = 1;
      if (zero != wanted) fail($sformatf("%s: step 1 of pattern %0d zero %0d", what, p, zero));
    end
    write(ADDR_IRQ_STATUS, 32'h7F);
    det_run(cfg, warmup, 1);
    if (!sess_accepted) fail({what, ": refused"});
    if ((rlb_model_zero_guard() != 0) != (zero_patterns.size() > 0)) begin
      fail($sformatf("%s: the model's zero guard is %0d", what, rlb_model_zero_guard()));
    end
    read(ADDR_STATUS, value);
    if (value[ST_ZERO_GUARD] != (zero_patterns.size() > 0)) begin
      fail($sformatf("%s: STATUS.ZERO_GUARD %0d", what, value[ST_ZERO_GUARD]));
    end
    read(ADDR_IRQ_STATUS, value);
    if (value[IRQ_ZERO_GUARD] != (zero_patterns.size() > 0)) begin
      fail($sformatf("%s: IRQ_STATUS.ZERO_GUARD %0d", what, value[IRQ_ZERO_GUARD]));
    end
  endtask

  // Zero guard after the first ring load and after reloads, in warm-up and in shift steps
  task test_plan_zero_guard();
    session_cfg_t cfg = default_cfg();
    int warmup = encoder_warmup(build.longest_chain);
    int stage = rlb_model_inj_stage(0);
    bit [63:0] seed_hot;
    int none[$];
    int first[$];
    int reload[$];
    int last[$];
    cfg.mode = 1;
    cfg.pattern_count = 3;
    fit_warmup(cfg, warmup);
    if (stage == 0) fail("channel 0 is injected at stage 0, so a one-hot seed cannot step to zero");
    seed_hot = 64'h1 << (stage - 1);
    first = '{0};
    reload = '{2};
    last = '{cfg.pattern_count};

    note("seed with one stage set, no zero step: the guard stays quiet");
    write_seed(0, seed_hot);
    zero_guard_session(cfg, warmup, none, "no zero step");
    zero_guard_session(cfg, warmup, first, "zero after the first ring load");
    zero_guard_session(cfg, warmup, reload, "zero after the reload of pattern 2");
    zero_guard_session(cfg, warmup, last, "zero after the reload of SP");

    note("reseed into the one-hot entry at pattern 1");
    write_seed(0, {$urandom, $urandom} | 64'h1);
    write_seed(1, seed_hot);
    cfg.reseed_en = 1;
    cfg.reseed_interval = 1;
    cfg.seed_count = 2;
    reload = '{1};
    zero_guard_session(cfg, warmup, reload, "zero after a reseed");

    note("W = 0, so step 1 is the first shift step");
    cfg.reseed_en = 0;
    write_seed(0, seed_hot);
    zero_guard_session(cfg, 0, first, "zero in the first shift step");
    write(ADDR_WARMUP, 0);
  endtask

  // Hold sm_abort for several cycles, which is one request acting in its first cycle only
  task test_sm_abort_held();
    session_cfg_t cfg = default_cfg();
    longint request;
    bit slverr;
    cfg.pattern_count = 2;
    run_session(cfg);
    cfg.golden = final_signature;
    program_cfg(cfg);

    note("sm_abort high for three cycles from an sm_start, APB start in the second: one session runs");
    request = vif.cycle + 3;
    for (int n = 0; n < 3; n++) sm_abort_pulse(request + longint'(n));
    sm_start_pulse(request);
    apb_write(ADDR_CTRL, 32'h1, 4'hF, request + 1, slverr);
    wait_until(request + 3);
    if (sess_r != request || sess_aborted || !sess_from_sm) begin
      fail("the sm_start beside a held sm_abort was not served");
    end
    wait_session_end();
    read_results();
    require_result(1, "session beside a held sm_abort");

    note("sm_abort high for four cycles in a session: it aborts once, and a start after it runs");
    write(ADDR_IRQ_STATUS, 32'h7F);
    start_apb(request);
    wait_until(sess_r + 3);
    request = mid_session();
    for (int n = 0; n < 4; n++) sm_abort_pulse(request + longint'(n));
    wait_until(request + 3);
    if (!sess_aborted) fail("a held sm_abort did not act");
    start_apb(request);
    wait_until(sess_r + 3);
    if (sess_aborted) fail("the start after a held sm_abort was aborted");
    wait_session_end();
    read_results();
    require_result(1, "session after a held sm_abort");

    note("sm_start high in the last reset cycle and the first cycle after it: a request there");
    request = vif.cycle + 6;
    reset_pulse(request - 3, 3);
    sm_start_pulse(request - 1);
    sm_start_pulse(request);
    wait_until(request + 3);
    if (sess_r != request) fail("an sm_start held across the end of a reset was not a request");
  endtask

  virtual task run_more(string test, output bit found);
    super.run_more(test, found);
    if (found) return;
    found = 1;
    case (test)
      "plan_chain_lengths": test_plan_chain_lengths();
      "plan_collisions": test_plan_collisions();
      "plan_cfg_causes": test_plan_cfg_causes();
      "plan_weights": test_plan_weights();
      "plan_shift_div": test_plan_shift_div();
      "plan_capture": test_plan_capture();
      "plan_warmup": test_plan_warmup();
      "plan_zero_guard": test_plan_zero_guard();
      "sm_abort_held": test_sm_abort_held();
      default: found = 0;
    endcase
  endtask
endclass
