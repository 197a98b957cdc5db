// Top-level test sequences

class rlb_tb_tests extends rlb_tb_env;
  bit [63:0] read_signature;

  function new(virtual rlb_tb_if bus, build_t params);
    super.new(bus, params);
  endfunction

  // Configurations
  function session_cfg_t default_cfg();
    session_cfg_t cfg;
    cfg.mode = 0;
    cfg.prpg_poly = 0;
    cfg.misr_poly = 0;
    cfg.reseed_en = 0;
    cfg.mask_en = 0;
    cfg.shift_div = 0;
    cfg.settle = 2;
    cfg.domain_en = int'(domain_mask());
    cfg.pulses = 0;
    cfg.stagger = 0;
    cfg.gap = 0;
    cfg.shift_length = build.longest_chain;
    cfg.pattern_count = 2;
    cfg.reseed_interval = 1;
    cfg.seed_count = 1;
    cfg.weight0 = 0;
    cfg.weight1 = 0;
    cfg.low_toggle = 0;
    cfg.golden = 0;
    return cfg;
  endfunction

  function bit [31:0] random_weights(int groups);
    bit [31:0] value = 0;
    for (int g = 0; g < groups && g < 16; g++) value[2*g+:2] = 2'($urandom_range(2));
    return value;
  endfunction

  function session_cfg_t random_cfg();
    session_cfg_t cfg = default_cfg();
    int domains;
    cfg.prpg_poly = int'($urandom_range(3));
    cfg.misr_poly = int'($urandom_range(3));
    cfg.shift_div = int'($urandom_range(7));
    cfg.settle = ($urandom_range(3) == 0) ? int'($urandom_range(255, 1)) : int'($urandom_range(6, 1));
    do domains = int'($urandom_range(255)) & int'(domain_mask()); while (domains == 0);
    cfg.domain_en = domains;
    cfg.pulses = int'($urandom_range(3));
    cfg.stagger = int'($urandom_range(1));
    cfg.gap = int'($urandom_range(15));
    cfg.shift_length = int'($urandom_range(build.max_chain_length, build.longest_chain));
    if ($urandom_range(1) != 0) cfg.shift_length = build.longest_chain;
    cfg.pattern_count = (cfg.shift_div > 3) ? int'($urandom_range(2, 1)) : int'($urandom_range(4, 1));
    cfg.reseed_en = int'($urandom_range(1));
    cfg.reseed_interval = int'($urandom_range(3, 1));
    cfg.seed_count = int'($urandom_range(build.seed_entries, 1));
    cfg.weight0 = ($urandom_range(1) != 0) ? random_weights(build.num_groups) : 0;
    cfg.weight1 = (build.num_groups > 16 && $urandom_range(1) != 0) ? random_weights(build.num_groups - 16) : 0;
    cfg.low_toggle = ($urandom_range(1) != 0) ? $urandom & 32'(width_mask(build.num_groups)) : 0;
    cfg.golden = {$urandom, $urandom};
    return cfg;
  endfunction

  function string describe(session_cfg_t cfg);
    return $sformatf({"N=%0d SETTLE=%0d DOMAIN_EN=%02h PCAP=%0d STAGGER=%0d GAP=%0d L=%0d P=%0d ",
                      "RESEED=%0d RI=%0d SC=%0d W0=%08h W1=%08h LT=%08h POLY=%0d/%0d"},
                     cfg.shift_div + 1, cfg.settle, cfg.domain_en, cfg.pulses + 1, cfg.stagger,
                     cfg.gap, cfg.shift_length, cfg.pattern_count, cfg.reseed_en,
                     cfg.reseed_interval, cfg.seed_count, cfg.weight0, cfg.weight1,
                     cfg.low_toggle, cfg.prpg_poly, cfg.misr_poly);
  endfunction

  // Write every session register in a random order
  task program_cfg(session_cfg_t cfg);
    bit [15:0] addrs[$];
    bit [31:0] values[$];
    int order[$];
    addrs = '{ADDR_SESSION_CFG, ADDR_CAPTURE_CFG, ADDR_SHIFT_LENGTH, ADDR_PATTERN_COUNT,
              ADDR_RESEED_INTERVAL, ADDR_SEED_COUNT, ADDR_WEIGHT0, ADDR_WEIGHT1, ADDR_LOW_TOGGLE,
              ADDR_GOLDEN_LO, ADDR_GOLDEN_HI};
    values = '{
        32'(cfg.mode) | (32'(cfg.prpg_poly) << 4) | (32'(cfg.misr_poly) << 6) |
            (32'(cfg.reseed_en) << 8) | (32'(cfg.mask_en) << 9) | (32'(cfg.shift_div) << 16),
        32'(cfg.settle) | (32'(cfg.domain_en) << 8) | (32'(cfg.pulses) << 16) |
            (32'(cfg.stagger) << 20) | (32'(cfg.gap) << 24),
        32'(cfg.shift_length),
        32'(cfg.pattern_count),
        32'(cfg.reseed_interval),
        32'(cfg.seed_count),
        cfg.weight0,
        cfg.weight1,
        cfg.low_toggle,
        cfg.golden[31:0],
        cfg.golden[63:32]
    };
    for (int n = 0; n < addrs.size(); n++) order.push_back(n);
    order.shuffle();
    foreach (order[n]) write(addrs[order[n]], values[order[n]]);
  endtask

  // Start by APB and return the request cycle
  task start_apb(output longint request);
    apb_txn t = new();
    t.addr = ADDR_CTRL;
    t.write = 1;
    t.data = 32'h1;
    t.strb = 4'hF;
    apb_access(t);
    request = t.decision;
  endtask

  // Start by sm_start in the next cycle and return the request cycle
  task start_sm(output longint request);
    request = vif.cycle + 1;
    sm_start_pulse(request);
    wait_until(request + 2);
  endtask

  function bit session_over();
    if (!sess_valid || !sess_checked) return 0;
    if (sess_aborted) return vif.cycle > sess_q + 3;
    if (sess_accepted) return vif.cycle > sess_e;
    return vif.cycle > sess_b;
  endfunction

  task wait_session_end();
    wait_until(sess_r + 3);
    while (!session_over()) @(posedge vif.clk);
    #1;
  endtask

  // Read the result registers, each checked against the expectation
  task read_results();
    bit [31:0] low;
    bit [31:0] high;
    bit [31:0] value;
    read(ADDR_STATUS, value);
    read(ADDR_CFG_ERROR, value);
    read(ADDR_SIG_LO, low);
    read(ADDR_SIG_HI, high);
    read(ADDR_IRQ_STATUS, value);
    read_signature = {high, low};
  endtask

  task run_session(session_cfg_t cfg, bit use_sm = 0);
    longint request;
    note($sformatf("session %s start: %s", use_sm ? "sm" : "APB", describe(cfg)));
    program_cfg(cfg);
    if (use_sm) start_sm(request);
    else start_apb(request);
    wait_session_end();
    read_results();
    note($sformatf("signature read 0x%016h", read_signature));
  endtask

  // Require a pass or a fail from the model's expectation
  function void require_result(bit want_pass, string what);
    if (!sess_accepted) fail({what, ": the start was refused"});
    if (final_pass != want_pass) begin
      fail($sformatf("%s: expected %s, the model predicts %s", what, want_pass ? "pass" : "fail",
                     final_pass ? "pass" : "fail"));
    end
  endfunction

  function void require_refused(bit [31:0] causes, string what);
    if (sess_accepted) fail({what, ": the start was accepted"});
    if ((sess_cfg_error & causes) != causes) begin
      fail($sformatf("%s: model causes 0x%03h lack 0x%03h", what, sess_cfg_error, causes));
    end
  endfunction

  // Registers, reset values, strobes and the address map
  task test_registers();
    bit [31:0] value;
    bit slverr;
    bit [15:0] staged[$];
    staged = '{ADDR_SESSION_CFG, ADDR_CAPTURE_CFG, ADDR_SHIFT_LENGTH, ADDR_PATTERN_COUNT,
               ADDR_RESEED_INTERVAL, ADDR_SEED_COUNT, ADDR_MASK_INTERVAL, ADDR_MASK_COUNT,
               ADDR_WARMUP, ADDR_HISTORY_CFG, ADDR_WEIGHT0, ADDR_WEIGHT1, ADDR_LOW_TOGGLE,
               ADDR_GOLDEN_LO, ADDR_GOLDEN_HI};
    note("read identification, build and reset values");
    for (bit [15:0] addr = 0; addr <= ADDR_BUILD3; addr += 4) read(addr, value);
    foreach (staged[n]) read(staged[n], value);
    for (int e = 0; e < build.seed_entries; e++) begin
      read(ADDR_SEED_BASE + 16'(8 * e), value);
      read(ADDR_SEED_BASE + 16'(8 * e + 4), value);
    end
    read(ADDR_CTRL, value);
    read(ADDR_STATUS, value);
    read(ADDR_SIG_LO, value);
    read(ADDR_SIG_HI, value);

    note("write every staging register with random data and strobes");
    repeat (3) begin
      foreach (staged[n]) begin
        apb_write(staged[n], $urandom, 4'($urandom), -1, slverr);
        read(staged[n], value);
      end
    end
    apb_write(ADDR_IRQ_ENABLE, $urandom, 4'hF, -1, slverr);
    read(ADDR_IRQ_ENABLE, value);
    apb_write(ADDR_IRQ_ENABLE, 0, 4'hF, -1, slverr);

    note("read-only writes are ignored, unmapped addresses are refused");
    apb_write(ADDR_ID, $urandom, 4'hF, -1, slverr);
    apb_write(ADDR_STATUS, $urandom, 4'hF, -1, slverr);
    apb_write(ADDR_SIG_LO, $urandom, 4'hF, -1, slverr);
    read(ADDR_ID, value);
    foreach (staged[n]) begin
      bit [15:0] holes[$];
      holes = '{16'h014, 16'h018, 16'h01C, 16'h02C, 16'h038, 16'h03C, 16'h068, 16'h06C, 16'h07C,
                16'h090, 16'h0FC, ADDR_SEED_BASE + 16'(8 * build.seed_entries), 16'hFFFC};
      if (n < holes.size()) begin
        read(holes[n], value);
        apb_write(holes[n], $urandom, 4'hF, -1, slverr);
      end
    end

    note("seed writes with partial strobes");
    for (int e = 0; e < build.seed_entries; e += 5) begin
      apb_write(ADDR_SEED_BASE + 16'(8 * e), $urandom, 4'($urandom), -1, slverr);
      apb_write(ADDR_SEED_BASE + 16'(8 * e + 4), $urandom, 4'($urandom), -1, slverr);
      read(ADDR_SEED_BASE + 16'(8 * e), value);
      read(ADDR_SEED_BASE + 16'(8 * e + 4), value);
    end
  endtask

  // Random LBIST sessions, then a rerun against the model's signature
  task test_lbist_random();
    int count = 6;
    void'($value$plusargs("sessions=%d", count));
    for (int n = 0; n < count; n++) begin
      session_cfg_t cfg = random_cfg();
      run_session(cfg, 1'($urandom_range(1)));
      if (n == count - 1 && sess_accepted) begin
        cfg.golden = final_signature;
        run_session(cfg, 1'($urandom_range(1)));
        require_result(1, "rerun with the model's signature as golden");
      end
    end
  endtask

  // Four capture pulses across eight staggered domains
  task test_capture_stagger8();
    session_cfg_t cfg = default_cfg();
    cfg.pulses = 3;
    cfg.stagger = 1;
    cfg.domain_en = int'(domain_mask());
    for (int gap = 0; gap <= 15; gap += 15) begin
      cfg.gap = gap;
      cfg.settle = int'($urandom_range(4, 1));
      cfg.shift_div = int'($urandom_range(1));
      cfg.weight0 = random_weights(build.num_groups);
      run_session(cfg);
    end
  endtask

  // Abort at one point of a session, then restart and compare signatures
  task abort_and_restart(session_cfg_t cfg, string point, bit by_sm, bit [63:0] reference_signature);
    longint request;
    longint offset;
    longint abort_cycle;
    int n = cfg.shift_div + 1;
    int mid_shift = cfg.shift_length / 2 * n;
    int half_settle = cfg.settle / 2;
    int into_window = cfg.settle + 2;
    program_cfg(cfg);
    start_apb(request);
    wait_until(sess_r + 3);
    case (point)
      "shift": offset = rlb_model_first_pulse(1) + longint'(mid_shift);
      "settle": offset = rlb_model_last_pulse(1) + 1 + longint'(half_settle);
      "capture": offset = rlb_model_last_pulse(1) + longint'(into_window);
      "unload": offset = rlb_model_first_pulse(cfg.pattern_count) + longint'(mid_shift);
      default: offset = rlb_model_end_cycle() - 2;
    endcase
    abort_cycle = sess_b + offset;
    note($sformatf("abort %s by %s in cycle %0d (B+%0d)", point, by_sm ? "sm_abort" : "APB",
                   abort_cycle, offset));
    if (by_sm) begin
      sm_abort_pulse(abort_cycle);
    end else begin
      bit slverr;
      apb_write(ADDR_CTRL, 32'h2, 4'hF, abort_cycle, slverr);
    end
    wait_until(abort_cycle + 5);
    if (!sess_aborted) fail($sformatf("abort %s was not predicted to act", point));
    read_results();
    run_session(cfg);
    if (read_signature != reference_signature) begin
      fail($sformatf("restart after abort %s: signature 0x%016h, reference 0x%016h", point,
                     read_signature, reference_signature));
    end
    note($sformatf("restart after abort %s gives the reference_signature signature", point));
  endtask

  // Abort requested in R + 1 to R + 4, so that the clear meets B - 1 to B + 2, then a restart.
  // The start and the abort come from different sources, so they can be one cycle apart. A
  // session started by sm_start carries a claim, so its abort raises done and fail.
  task early_abort_and_restart(session_cfg_t cfg, int offset, bit by_sm,
                               bit [63:0] reference_signature);
    longint request;
    longint abort_cycle;
    bit [31:0] status;
    bit [31:0] irq;
    bit slverr;
    bit claim = !by_sm;
    program_cfg(cfg);
    write(ADDR_IRQ_STATUS, 32'h7F);
    request = vif.cycle + 4;
    abort_cycle = request + longint'(offset);
    if (by_sm) note($sformatf("APB start in %0d, sm_abort in R + %0d", request, offset));
    else note($sformatf("sm_start in %0d, APB abort in R + %0d", request, offset));
    if (by_sm) begin
      fork
        apb_write(ADDR_CTRL, 32'h1, 4'hF, request, slverr);
      join_none
      sm_abort_pulse(abort_cycle);
    end else begin
      sm_start_pulse(request);
      fork
        apb_write(ADDR_CTRL, 32'h2, 4'hF, abort_cycle, slverr);
      join_none
    end

    // Check the flags after the abort
    wait_until(abort_cycle + 8);
    if (sess_r != request || !sess_aborted || sess_q != abort_cycle) begin
      fail($sformatf("abort in R + %0d was not predicted to act in its own cycle", offset));
    end
    read(ADDR_STATUS, status);
    read(ADDR_IRQ_STATUS, irq);
    if (!status[ST_ABORTED] || status[ST_BUSY] || status[ST_DONE] != claim ||
        status[ST_FAIL] != claim || status[ST_PASS] || status[ST_SM_SESSION] != claim ||
        !irq[IRQ_ABORT] || irq[IRQ_DONE] != claim || irq[IRQ_FAIL] != claim) begin
      fail($sformatf("abort in R + %0d: STATUS 0x%03h IRQ_STATUS 0x%02h", offset, status, irq));
    end
    read_results();
    run_session(cfg);
    if (read_signature != reference_signature) begin
      fail($sformatf("restart after an abort in R + %0d: signature 0x%016h, reference 0x%016h",
                     offset, read_signature, reference_signature));
    end
  endtask

  // The early aborts take the shift rates N of 2, 3 and 8 in turn from a seeded start, and
  // each restart is compared with the reference session of its own N. A second start in B
  // shows at the ports only as a late first shift pulse, which needs N above 1.
  task test_abort_restart();
    session_cfg_t cfg = default_cfg();
    int rates[4] = '{1, 2, 3, 8};
    bit [63:0] reference_signature[4];
    int rate = 1 + int'($urandom_range(2));
    string points[$];
    points = '{"shift", "settle", "capture", "unload", "before_done"};
    write(ADDR_IRQ_ENABLE, 32'h7F);
    cfg.settle = 4;
    cfg.pulses = 2;
    cfg.domain_en = int'(domain_mask()) & ~(1 << (build.num_domains - 1));
    cfg.weight0 = random_weights(build.num_groups);
    cfg.low_toggle = $urandom & 32'(width_mask(build.num_groups));
    cfg.reseed_en = 1;
    cfg.seed_count = 2;

    // Run a reference session at every shift rate
    foreach (rates[i]) begin
      note($sformatf("reference session at N = %0d", rates[i]));
      cfg.shift_div = rates[i] - 1;
      run_session(cfg);
      reference_signature[i] = read_signature;
      if (reference_signature[i] != (final_signature & width_mask(build.misr_width))) begin
        fail($sformatf("reference signature at N = %0d differs from the model", rates[i]));
      end
    end

    // Abort at each point from both sources at N = 1
    cfg.shift_div = 0;
    foreach (points[p]) begin
      abort_and_restart(cfg, points[p], 1'(p % 2), reference_signature[0]);
      abort_and_restart(cfg, points[p], 1'((p + 1) % 2), reference_signature[0]);
    end

    // Abort in R + 1 to R + 4 from both sources at N above 1
    for (int offset = 1; offset <= 4; offset++) begin
      for (int source = 0; source < 2; source++) begin
        cfg.shift_div = rates[rate] - 1;
        note($sformatf("early abort case at N = %0d", rates[rate]));
        early_abort_and_restart(cfg, offset, 1'((offset + source) % 2), reference_signature[rate]);
        rate = 1 + rate % 3;
      end
    end
  endtask

  // Reset in mid-session, then an access and an sm_start in the first cycle after it
  task test_reset_mid_session();
    session_cfg_t cfg = default_cfg();
    longint request;
    longint reset_cycle;
    bit [31:0] value;
    cfg.pulses = 1;
    program_cfg(cfg);
    start_apb(request);
    wait_until(sess_r + 3);
    reset_cycle = sess_b + rlb_model_first_pulse(1) + 5;
    note($sformatf("reset from cycle %0d for 3 cycles", reset_cycle));
    reset_pulse(reset_cycle, 3);
    read(ADDR_ID, value, reset_cycle + 4);
    note("APB read in the first cycle after reset served");
    read(ADDR_SHIFT_LENGTH, value);
    read(ADDR_SEED_BASE, value);
    read(ADDR_STATUS, value);

    note("reset during an APB transfer-free gap, then sm_start right after it");
    reset_cycle = vif.cycle + 3;
    reset_pulse(reset_cycle, 2);
    sm_start_pulse(reset_cycle + 2);
    wait_until(reset_cycle + 10);
    require_refused(32'h00F, "sm_start after reset with the reset configuration");
    read_results();

    note("program and run again after the reset");
    cfg.golden = 0;
    run_session(cfg);
    cfg.golden = final_signature;
    run_session(cfg, 1);
    require_result(1, "session after reset");
  endtask

  // APB start arbitrated while busy. Enabled interrupts, the history and a golden changed in
  // staging after R make a second shadow load or a cleared flag visible.
  task busy_apb_start_case(session_cfg_t cfg, bit first_by_sm, string place, bit missed_sm);
    longint request;
    longint decision;
    longint snapshot;
    bit [31:0] value;
    bit slverr;
    string source = "APB";
    if (first_by_sm) source = "sm_start";
    note($sformatf("APB start at the %s point of the busy window, session started by %s", place,
                   source));
    if (missed_sm) note("an sm_start is missed before the APB start");
    write(ADDR_IRQ_STATUS, 32'h7F);
    write(ADDR_IRQ_ENABLE, 32'h7F);
    program_cfg(cfg);
    write(ADDR_HISTORY_CFG, 32'h100);

    // Start, and change the golden in staging in the first cycle that the port allows
    if (first_by_sm) begin
      request = vif.cycle + 4;
      sm_start_pulse(request);
      if (place == "first") begin
        fork
          apb_write(ADDR_CTRL, 32'h1, 4'hF, request + 1, slverr);
        join_none
      end else begin
        apb_write(ADDR_GOLDEN_LO, ~cfg.golden[31:0], 4'hF, request + 1, slverr);
      end
    end else begin
      start_apb(request);
      apb_write(ADDR_GOLDEN_LO, ~cfg.golden[31:0], 4'hF, -1, slverr);
    end
    wait_until(request + 3);
    if (sess_r != request || !sess_accepted) fail("the first start did not begin a session");

    // Miss an sm_start early in the session, then place the APB start
    snapshot = sess_b + rlb_model_last_pulse(1) + longint'(unload_latency);
    if (missed_sm) sm_start_pulse(sess_b + 4);
    case (place)
      "first": decision = request + 1;
      "early": decision = sess_b + 8;
      "late": decision = snapshot + 2;
      default: decision = sess_e - 2;
    endcase
    if (place != "first") apb_write(ADDR_CTRL, 32'h1, 4'hF, decision, slverr);
    else wait_until(decision + 2);
    note($sformatf("APB start decided in cycle %0d, arbitrated while busy", decision));

    // Read what a winning start would clear
    read(ADDR_STATUS, value);
    if (value[ST_SM_SESSION] != first_by_sm) fail("STATUS.SM_SESSION changed by a start while busy");
    read(ADDR_HIST_COUNT, value);
    read(ADDR_IRQ_STATUS, value);
    if (!value[IRQ_START_IGNORED]) fail("IRQ_STATUS.START_IGNORED not set by a start while busy");
    read(ADDR_CFG_ERROR, value);

    // Check the session's own result
    wait_session_end();
    read_results();
    if (sess_r != request) fail("the start while busy began a session");
    require_result(!missed_sm, "session with an APB start while busy");
    read(ADDR_STATUS, value);
    if (!value[ST_SIG_MATCH] || value[ST_SM_SESSION] != first_by_sm ||
        value[ST_SM_MISSED] != missed_sm) begin
      fail($sformatf("STATUS 0x%03h after a session with an APB start while busy", value));
    end
    read(ADDR_HIST_COUNT, value);
    if (value != 32'(cfg.pattern_count)) begin
      fail($sformatf("HIST_COUNT %0d after %0d patterns with an APB start while busy", value,
                     cfg.pattern_count));
    end
    write(ADDR_GOLDEN_LO, cfg.golden[31:0]);
    write(ADDR_HISTORY_CFG, 32'h0);
    write(ADDR_IRQ_ENABLE, 32'h0);
  endtask

  // Starts that meet a busy block or each other
  task test_start_busy();
    session_cfg_t cfg = default_cfg();
    longint request;
    bit slverr;
    cfg.pulses = 1;
    run_session(cfg);
    cfg.golden = final_signature;

    note("APB start while busy is ignored and the session still passes");
    program_cfg(cfg);
    start_apb(request);
    wait_until(sess_b + 20);
    apb_write(ADDR_CTRL, 32'h1, 4'hF, -1, slverr);
    wait_session_end();
    read_results();
    require_result(1, "session with an ignored APB start");

    note("sm_start while busy is ignored and fails the session");
    start_apb(request);
    wait_until(sess_b + 30);
    sm_start_pulse(vif.cycle + 1);
    wait_session_end();
    read_results();
    require_result(0, "session with a missed sm_start");

    note("APB start and sm_start in one cycle: sm_start wins");
    wait_cycles(3);
    request = vif.cycle + 3;
    sm_start_pulse(request);
    apb_write(ADDR_CTRL, 32'h1, 4'hF, request, slverr);
    wait_until(request + 3);
    if (!sess_from_sm) fail("sm_start did not win the tie");
    wait_session_end();
    read_results();

    note("sm_start arbitrated in cycle E - 1 is ignored and fails the session");
    start_apb(request);
    wait_until(sess_r + 3);
    sm_start_pulse(sess_e - 2);
    wait_session_end();
    read_results();
    require_result(0, "session with sm_start arbitrated in E - 1");

    note("sm_start arbitrated in cycle E is served");
    start_apb(request);
    wait_until(sess_r + 3);
    request = sess_e - 1;
    sm_start_pulse(request);
    wait_until(request + 3);
    if (sess_r != request) fail("sm_start arbitrated in cycle E was not served");
    wait_session_end();
    read_results();
    require_result(1, "session started in cycle E");

    note("APB starts while busy leave the flags, history, shadow and result of the session");
    cfg.pattern_count = 3;
    run_session(cfg);
    cfg.golden = final_signature;
    busy_apb_start_case(cfg, 1, "first", 0);
    busy_apb_start_case(cfg, 1, "early", 0);
    busy_apb_start_case(cfg, 1, "late", 0);
    busy_apb_start_case(cfg, 0, "late", 1);
    busy_apb_start_case(cfg, 0, "last", 0);
  endtask

  // Writes and starts that meet around the request cycle
  task test_request_timing();
    session_cfg_t cfg = default_cfg();
    bit [63:0] golden;
    longint request;
    bit slverr;
    bit [31:0] value;
    cfg.pattern_count = 1;
    run_session(cfg);
    golden = final_signature;

    note("golden written in the request cycle of sm_start is used");
    request = vif.cycle + 4;
    sm_start_pulse(request);
    apb_write(ADDR_GOLDEN_LO, golden[31:0], 4'hF, request, slverr);
    wait_session_end();
    read_results();
    require_result(1, "golden written in cycle R");

    note("golden written in cycle R + 1 is kept for the next session");
    write(ADDR_GOLDEN_LO, ~golden[31:0]);
    request = vif.cycle + 4;
    sm_start_pulse(request);
    apb_write(ADDR_GOLDEN_LO, golden[31:0], 4'hF, request + 1, slverr);
    wait_session_end();
    read_results();
    require_result(0, "golden written in cycle R + 1");
    start_sm(request);
    wait_session_end();
    read_results();
    require_result(1, "next session with the golden of cycle R + 1");

    note("seed write in cycle R + 1 is used, in cycle R + 4 it is refused");
    cfg.golden = 0;
    program_cfg(cfg);
    request = vif.cycle + 4;
    sm_start_pulse(request);
    apb_write(ADDR_SEED_BASE, 32'h0BAD_F00D, 4'hF, request + 1, slverr);
    if (slverr) fail("seed write in cycle R + 1 refused");
    apb_write(ADDR_SEED_BASE + 4, 32'h0, 4'hF, request + 4, slverr);
    if (!slverr) fail("seed write in cycle R + 4 accepted");
    wait_session_end();
    read_results();
    read(ADDR_SEED_BASE, value);

    note("CTRL with START and ABORT while idle: the abort does nothing and the start is served");
    apb_write(ADDR_CTRL, 32'h3, 4'hF, -1, slverr);
    wait_cycles(2);
    if (session_over()) fail("CTRL START and ABORT while idle started nothing");
    wait_session_end();
    read(ADDR_STATUS, value);
    read(ADDR_IRQ_STATUS, value);

    note("sm_abort and sm_start in one cycle while busy: the abort acts, the sm_start is missed");
    program_cfg(cfg);
    start_apb(request);
    wait_until(sess_b + 40);
    request = vif.cycle + 2;
    sm_abort_pulse(request);
    sm_start_pulse(request);
    wait_until(request + 8);
    if (!sess_aborted) fail("abort with a same-cycle start did not act");
    read(ADDR_STATUS, value);
    if (value[10:0] != 11'h11A) begin
      fail($sformatf("STATUS 0x%03h after a tie of sm_abort and sm_start, expected 0x11A", value));
    end
    read_results();

    note("abort while idle does nothing");
    sm_abort_pulse(vif.cycle + 2);
    write(ADDR_CTRL, 32'h2);
    wait_cycles(6);
    read(ADDR_STATUS, value);
  endtask

  // Long session with reseeding on every pattern
  task test_long_session();
    session_cfg_t cfg = random_cfg();
    cfg.shift_div = 0;
    cfg.pattern_count = 48;
    cfg.reseed_en = 1;
    cfg.reseed_interval = int'($urandom_range(5, 1));
    run_session(cfg);
    cfg.golden = final_signature;
    run_session(cfg, 1);
    require_result(1, "long session against the model's signature");
  endtask

  // sm_start with refused configurations
  task test_sm_bad_config();
    session_cfg_t cfg = default_cfg();
    session_cfg_t bad;
    bad = cfg;
    bad.settle = 0;
    run_session(bad, 1);
    require_refused(32'h004, "SETTLE 0 under sm_start");
    bad = cfg;
    bad.mode = 1;
    run_session(bad, 1);
    require_refused(32'h080, "deterministic mode under sm_start");
    bad = cfg;
    bad.mode = 1;
    run_session(bad, 0);
    if (!sess_accepted) fail("deterministic mode under APB start refused");
    bad = cfg;
    bad.mask_en = 1;
    bad.weight0 = 32'h3 << 2;
    run_session(bad, 1);
    require_refused(32'h140, "mask enable and weight code 3");
    bad = cfg;
    bad.reseed_en = 1;
    bad.seed_count = 0;
    bad.domain_en = 0;
    run_session(bad, 1);
    require_refused(32'h018, "seed count 0 and no domain");
    run_session(cfg, 1);
    if (!sess_accepted) fail("valid configuration refused under sm_start");
  endtask

  // Seed table word order, zero seeds and busy writes
  task test_seed_table();
    session_cfg_t cfg = default_cfg();
    bit [31:0] value;
    bit slverr;
    longint request;
    cfg.pattern_count = 3;
    cfg.reseed_en = 1;
    cfg.reseed_interval = 1;
    cfg.seed_count = 2;

    note("entry 0 written low word first to 0x00000001_00000000");
    write(ADDR_SEED_BASE, 0);
    write(ADDR_SEED_BASE + 4, 1);
    read(ADDR_SEED_BASE, value);
    run_session(cfg);
    if (build.prpg_width <= 32) require_refused(32'h020, "zero low PRPG_WIDTH bits in entry 0");
    else if (!sess_accepted) fail("nonzero 64-bit seed refused");

    note("entry 0 written high word first to 0x00000000_00000001");
    write(ADDR_SEED_BASE + 4, 0);
    write(ADDR_SEED_BASE, 1);
    write(ADDR_SEED_BASE + 8, $urandom);
    write(ADDR_SEED_BASE + 12, $urandom);
    run_session(cfg);
    if (!sess_accepted) fail("seed 1 refused");

    note("zero entry 2 beyond the seed count is accepted, within it refused");
    write(ADDR_SEED_BASE + 16, 0);
    write(ADDR_SEED_BASE + 20, 0);
    run_session(cfg);
    if (!sess_accepted) fail("zero seed beyond the seed count refused");
    cfg.seed_count = 3;
    run_session(cfg);
    require_refused(32'h020, "zero seed within the seed count");
    cfg.reseed_en = 0;
    run_session(cfg);
    if (!sess_accepted) fail("zero entry 2 refused without reseeding");

    note("seed writes while busy are refused");
    cfg.reseed_en = 1;
    cfg.seed_count = 2;
    program_cfg(cfg);
    start_apb(request);
    apb_write(ADDR_SEED_BASE + 8, 32'hDEAD_BEEF, 4'hF, -1, slverr);
    if (!slverr) fail("seed write in the busy window accepted");
    wait_until(sess_b + 40);
    apb_write(ADDR_SEED_BASE + 12, 32'h1234_5678, 4'hF, -1, slverr);
    read(ADDR_SEED_BASE + 8, value);
    wait_session_end();
    read_results();
  endtask

  // Shift length and pattern count limits
  task test_shift_length();
    session_cfg_t cfg = default_cfg();
    session_cfg_t bad;
    bad = cfg;
    bad.shift_length = build.longest_chain - 1;
    run_session(bad);
    require_refused(32'h001, "L below LONGEST_CHAIN");
    bad.shift_length = build.max_chain_length + 1;
    run_session(bad);
    require_refused(32'h001, "L above MAX_CHAIN_LENGTH");
    bad = cfg;
    bad.pattern_count = 0;
    run_session(bad);
    require_refused(32'h002, "P = 0");
    bad.pattern_count = (1 << 24) + 1;
    run_session(bad);
    require_refused(32'h002, "P above 2^24");
    cfg.pattern_count = 1;
    run_session(cfg);
    if (!sess_accepted) fail("L = LONGEST_CHAIN refused");
    if (build.longest_chain < build.max_chain_length) begin
      cfg.shift_length = build.max_chain_length;
      run_session(cfg);
      if (!sess_accepted) fail("L = MAX_CHAIN_LENGTH refused");
    end
  endtask

  // Golden comparison
  task test_golden();
    session_cfg_t cfg = random_cfg();
    int flip_bit;
    cfg.shift_div = int'($urandom_range(1));
    cfg.pattern_count = 2;
    cfg.golden = 0;
    run_session(cfg);
    cfg.golden = final_signature;
    run_session(cfg);
    require_result(1, "golden equal to the signature");
    flip_bit = int'($urandom_range(build.misr_width - 1));
    cfg.golden[flip_bit] = !cfg.golden[flip_bit];
    run_session(cfg);
    require_result(0, "golden one bit off");
    if (build.misr_width < 64) begin
      cfg.golden = final_signature | (64'hA5A5_A5A5_A5A5_A5A5 & ~width_mask(build.misr_width));
      run_session(cfg);
      require_result(1, "golden with bits above MISR_WIDTH");
    end
  endtask

  // One flipped scan-out bit changes the signature
  task test_bit_flip();
    session_cfg_t cfg = default_cfg();
    bit [63:0] reference_signature;
    longint request;
    int phase;
    int pulse;
    int pulse_offset;
    cfg.pattern_count = 2;
    cfg.weight0 = random_weights(build.num_groups);
    run_session(cfg);
    reference_signature = read_signature;
    repeat (2) begin
      program_cfg(cfg);
      start_apb(request);
      wait_until(sess_r + 3);
      phase = int'($urandom_range(cfg.pattern_count, 1));
      pulse = int'($urandom_range(cfg.shift_length - 1));
      vif.flip_chain = int'($urandom_range(build.num_chains - 1));
      pulse_offset = pulse * (cfg.shift_div + 1);
      vif.flip_cycle = sess_b + rlb_model_first_pulse(phase) + longint'(pulse_offset);
      note($sformatf("flip chain %0d in S%0d pulse %0d, cycle %0d", vif.flip_chain, phase, pulse,
                     vif.flip_cycle));
      wait_session_end();
      read_results();
      vif.flip_cycle = -1;
      if (read_signature == reference_signature) fail("a flipped scan-out bit left the signature unchanged");
    end
  endtask

  // IRQ_STATUS clears meeting events
  task test_irq_w1c();
    session_cfg_t cfg = default_cfg();
    longint request;
    bit slverr;
    bit [31:0] value;
    write(ADDR_IRQ_ENABLE, 32'h3F);
    note("W1C of DONE and FAIL in the cycle before done rises");
    program_cfg(cfg);
    start_apb(request);
    wait_until(sess_r + 3);
    apb_write(ADDR_IRQ_STATUS, 32'h3, 4'hF, sess_e - 1, slverr);
    wait_session_end();
    read(ADDR_IRQ_STATUS, value);
    if (value[IRQ_DONE] !== 1'b1) fail("DONE event lost to a W1C in the same cycle");
    write(ADDR_IRQ_STATUS, 32'h3F);
    read(ADDR_IRQ_STATUS, value);

    note("W1C of ABORT in Q + 1, the cycle before the abort event");
    program_cfg(cfg);
    start_apb(request);
    wait_until(sess_b + 30);
    sm_abort_pulse(vif.cycle + 2);
    apb_write(ADDR_IRQ_STATUS, 32'h4, 4'hF, vif.cycle + 3, slverr);
    wait_cycles(4);
    read(ADDR_IRQ_STATUS, value);
    if (value[IRQ_ABORT] !== 1'b1) fail("ABORT event lost to a W1C in the same cycle");

    note("START_IGNORED and CFG_ERR events, then clear everything");
    program_cfg(cfg);
    start_apb(request);
    wait_until(sess_b + 10);
    apb_write(ADDR_CTRL, 32'h1, 4'hF, -1, slverr);
    wait_session_end();
    cfg.settle = 0;
    run_session(cfg);
    write(ADDR_IRQ_STATUS, 32'h3F);
    read(ADDR_IRQ_STATUS, value);
    write(ADDR_IRQ_ENABLE, 32'h0);
  endtask

  // Signature reads while a session runs
  task test_sig_read_live();
    session_cfg_t cfg = random_cfg();
    longint request;
    bit [31:0] value;
    cfg.shift_div = int'($urandom_range(2));
    cfg.pattern_count = 3;
    program_cfg(cfg);
    start_apb(request);
    while (!session_over()) begin
      read(ADDR_SIG_LO, value);
      read(ADDR_SIG_HI, value);
      if ($urandom_range(3) == 0) read(ADDR_STATUS, value);
      wait_cycles(int'($urandom_range(40)));
    end
    read_results();
  endtask

  // LOCK refuses APB starts and configuration writes
  task test_lock();
    session_cfg_t cfg = default_cfg();
    longint request;
    bit slverr;
    bit [31:0] value;
    run_session(cfg);
    cfg.golden = final_signature;
    program_cfg(cfg);
    note("START and LOCK in one write");
    apb_write(ADDR_CTRL, 32'h101, 4'hF, -1, slverr);
    wait_session_end();
    read_results();
    read(ADDR_CTRL, value);
    if (!lock) fail("LOCK was not set");

    note("writes under LOCK");
    apb_write(ADDR_CTRL, 32'h1, 4'hF, -1, slverr);
    apb_write(ADDR_CAPTURE_CFG, 32'h0000_FF01, 4'hF, -1, slverr);
    apb_write(ADDR_GOLDEN_LO, 32'h0, 4'hF, -1, slverr);
    apb_write(ADDR_SEED_BASE, 32'h0, 4'hF, -1, slverr);
    apb_write(ADDR_IRQ_ENABLE, 32'h1, 4'hF, -1, slverr);
    read(ADDR_CAPTURE_CFG, value);
    read(ADDR_STATUS, value);

    note("sm_start still runs the locked configuration");
    start_sm(request);
    wait_until(sess_b + 50);
    apb_write(ADDR_CTRL, 32'h2, 4'hF, -1, slverr);
    wait_session_end();
    read_results();
    require_result(1, "sm session under LOCK");
  endtask

  // Per-pattern period at N = 1 and N = 8, simultaneous and staggered
  task test_period();
    session_cfg_t cfg = default_cfg();
    for (int n = 0; n < 4; n++) begin
      int capture;
      int budget;
      int enabled;
      string mode;
      cfg.shift_div = (n < 2) ? 0 : 7;
      cfg.stagger = n % 2;
      cfg.settle = int'($urandom_range(9, 1));
      cfg.pulses = int'($urandom_range(3));
      cfg.gap = int'($urandom_range(15));
      cfg.domain_en = int'($urandom_range(255, 1)) & int'(domain_mask());
      if (cfg.domain_en == 0) cfg.domain_en = 1;
      cfg.pattern_count = 2;
      run_session(cfg);
      enabled = $countones(cfg.domain_en);
      mode = (cfg.stagger != 0) ? "staggered" : "simultaneous";
      capture = (cfg.stagger != 0) ? enabled * (cfg.pulses + 1) + (enabled - 1) * cfg.gap : cfg.pulses + 1;
      budget = cfg.shift_length * (cfg.shift_div + 1) + cfg.settle + capture + 4;
      if (first_pulses.size() != cfg.pattern_count + 1) begin
        fail($sformatf("saw %0d shift phases, expected %0d", first_pulses.size(),
                       cfg.pattern_count + 1));
      end
      for (int p = 1; p < first_pulses.size(); p++) begin
        longint measured = first_pulses[p] - first_pulses[p-1];
        $display("PERIOD n=%0d mode=%0s measured=%0d budget=%0d", cfg.shift_div + 1, mode,
                 measured, budget);
        if (measured > longint'(budget)) fail("per-pattern period above L*N+SETTLE+C+4");
        if (measured != longint'(budget)) fail("per-pattern period differs from the specified period");
      end
    end
  endtask

  // X sources in a domain that never captures leave the signature alone
  task test_x_sources();
    session_cfg_t cfg = default_cfg();
    bit [63:0] reference_signature;
    cfg.domain_en = int'(domain_mask()) & ~(1 << (build.num_domains - 1));
    vif.x_enable = 1;
    vif.x_domains = 8'(1 << (build.num_domains - 1));
    run_session(cfg);
    reference_signature = read_signature;
    vif.cut_seed = $urandom;
    vif.cut_reload = 1;
    run_session(cfg);
    if (read_signature != reference_signature) fail("X values in an uncaptured domain changed the signature");
    vif.x_enable = 0;
  endtask

  // Test sets in other files extend this class and serve their own names here
  virtual task run_more(string test, output bit found);
    found = 0;
  endtask

  task main();
    string test;
    int unsigned seed = 1;
    longint limit;
    if (!$value$plusargs("test=%s", test)) test = "registers";
    void'($value$plusargs("seed=%d", seed));
    verbose = $test$plusargs("verbose");
    name = test;
    void'($urandom(seed));
    if (rlb_model_build(build.num_chains, build.max_chain_length, build.longest_chain,
                      build.num_channels, build.prpg_width, build.decomp_width, build.misr_width,
                      build.num_domains, build.num_groups, build.seed_entries,
                      build.mask_entries) != 0) begin
      fail("the model refused the build parameters");
    end
    unload_latency = rlb_model_unload_latency();
    if ($value$plusargs("watchdog=%d", limit)) watchdog_cycles = limit;
    $display("[0] test %s seed %0d: %0d chains, longest chain %0d, shift length up to %0d, D = %0d",
             test, seed, build.num_chains, build.longest_chain, build.max_chain_length,
             unload_latency);

    vif.x_enable = 0;
    vif.x_domains = 0;
    vif.flip_cycle = -1;
    vif.flip_chain = 0;
    vif.cut_seed = seed;
    vif.cut_reload = 1;
    vif.chan_in = '0;
    vif.psel = 0;
    vif.penable = 0;
    vif.sm_start = 0;
    vif.sm_abort = 0;
    vif.rst_n = 0;
    reset_state();
    reset_pulse(0, 5);
    fork
      run();
    join_none
    wait_until(6);

    case (test)
      "registers": test_registers();
      "lbist_random": test_lbist_random();
      "capture_stagger8": test_capture_stagger8();
      "abort_restart": test_abort_restart();
      "reset_mid_session": test_reset_mid_session();
      "start_busy": test_start_busy();
      "sm_bad_config": test_sm_bad_config();
      "seed_table": test_seed_table();
      "shift_length": test_shift_length();
      "golden": test_golden();
      "bit_flip": test_bit_flip();
      "irq_w1c": test_irq_w1c();
      "sig_read_live": test_sig_read_live();
      "lock": test_lock();
      "period": test_period();
      "x_sources": test_x_sources();
      "request_timing": test_request_timing();
      "long_session": test_long_session();
      default: begin
        bit found;
        run_more(test, found);
        if (!found) fail($sformatf("unknown test %s", test));
      end
    endcase
    wait_cycles(5);
    $display("[%0d] %0d sessions accepted, %0d refused, %0d starts ignored, %0d shift pulses checked",
             vif.cycle, sessions_accepted, sessions_refused, starts_ignored, shift_pulses_checked);
    if (errors > 0) fail($sformatf("%0d errors, first: %s", errors, first_error));
    $display("TEST PASSED %s", name);
    $finish;
  endtask
endclass
