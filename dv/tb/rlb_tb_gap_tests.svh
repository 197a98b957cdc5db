  // Resets, aborts and starts that meet a running session

  // Hold rst_n low and drive requests that the reset must swallow: an sm_abort in the first
  // cycle, an sm_start that ends before the reset does, and writes of SESSION_CFG and of
  // CTRL.START with LOCK
  function void reset_with_requests(longint from_cycle, int cycles, bit start_follows);
    longint last = from_cycle + longint'(cycles) - 1;
    reset_pulse(from_cycle, cycles);
    sm_abort_pulse(from_cycle);

    // Keep sm_start low in the last reset cycle when a request follows the reset
    if (!start_follows) sm_start_pulse(last);
    else if (cycles >= 2) sm_start_pulse(last - 1);

    // Place writes from the second low cycle, after the master has dropped its own access
    if (cycles >= 3) reset_write(last - 1, ADDR_CTRL, 32'h101);
    if (cycles >= 5) reset_write(from_cycle + 1, ADDR_SESSION_CFG, $urandom);
    note($sformatf("reset in cycles %0d to %0d with sm_abort, sm_start%s", from_cycle, last,
                   (cycles >= 3) ? " and APB writes" : ""));
  endfunction

  // Read the registers that a reset clears, from the first cycle after it on
  task read_after_reset(longint first_cycle, bit [15:0] first_addr);
    bit [31:0] value;
    read(first_addr, value, first_cycle + 1);
    note($sformatf("access to 0x%04h set up in the first cycle after the reset served", first_addr));
    read(ADDR_STATUS, value);
    read(ADDR_CTRL, value);
    read(ADDR_SESSION_CFG, value);
    read(ADDR_IRQ_STATUS, value);
    read(ADDR_CFG_ERROR, value);
    read(ADDR_HIST_COUNT, value);
    read(ADDR_SIG_LO, value);
  endtask

  // Check the result registers of an ended session bit by bit against the rules
  task check_result_flags(bit want_pass, bit sm_missed, bit ignored, string what);
    bit [31:0] status;
    bit [31:0] irq;
    bit [31:0] causes;
    read(ADDR_STATUS, status);
    read(ADDR_IRQ_STATUS, irq);
    read(ADDR_CFG_ERROR, causes);
    if (status[ST_BUSY] || !status[ST_DONE] || status[ST_PASS] != want_pass ||
        status[ST_FAIL] == want_pass || !status[ST_SIG_MATCH] ||
        status[ST_SM_MISSED] != sm_missed || status[ST_ABORTED] || status[ST_CFG_ERR]) begin
      fail($sformatf("%s: STATUS 0x%03h", what, status));
    end
    if (!irq[IRQ_DONE] || irq[IRQ_FAIL] == want_pass || irq[IRQ_START_IGNORED] != ignored) begin
      fail($sformatf("%s: IRQ_STATUS 0x%02h", what, irq));
    end
    if (causes != 0) fail($sformatf("%s: CFG_ERROR 0x%03h", what, causes));
    if (vif.done !== 1'b1 || vif.pass !== want_pass || vif.fail === want_pass) begin
      fail($sformatf("%s: done/pass/fail %0d%0d%0d", what, vif.done, vif.pass, vif.fail));
    end
    write(ADDR_IRQ_STATUS, 32'h7F);
  endtask

  // Reset during the sync wait and in mid-shift of a deterministic session
  task test_reset_det();
    session_cfg_t cfg = default_cfg();
    int warmup = encoder_warmup(build.longest_chain);
    bit [63:0] reference_signature;
    longint request;
    longint from_cycle;
    int cycles;
    bit slverr;
    cfg.mode = 1;
    cfg.pattern_count = 2;
    cfg.pulses = 1;
    cfg.shift_div = int'($urandom_range(1));
    fit_warmup(cfg, warmup);
    write(ADDR_IRQ_ENABLE, 32'h7F);
    det_run(cfg, warmup);
    reference_signature = read_signature;
    if (reference_signature != (final_signature & width_mask(build.misr_width))) begin
      fail("reference signature differs from the model");
    end

    note("reset while the block waits for the sync event");
    det_start(cfg, warmup, 1, 60, request);
    wait_until(request + 3);
    from_cycle = sess_b + longint'($urandom_range(3, 1));
    cycles = int'($urandom_range(5, 1));
    if (pad_sync_at <= from_cycle) pad_sync_at = from_cycle + longint'($urandom_range(cycles + 2, 1));
    reset_with_requests(from_cycle, cycles, 0);
    wait_until(from_cycle);
    if (det_synced) fail("the sync event came before the reset");
    read_after_reset(from_cycle + longint'(cycles), ADDR_STATUS);
    pad_armed = 0;

    note("restart after the reset matches the model");
    write(ADDR_IRQ_ENABLE, 32'h7F);
    det_run(cfg, warmup, 1);
    if (read_signature != reference_signature) fail("signature after the reset in the sync wait differs");

    note("reset in mid-shift of S1, then CTRL.START in the first cycle after it");
    det_start(cfg, warmup, 1, 60, request);
    while (!det_synced) begin
      @(posedge vif.clk);
      #1;
    end
    from_cycle = sess_b + rlb_model_first_pulse(1) + longint'(half_shift(cfg));
    cycles = int'($urandom_range(5, 1));
    reset_with_requests(from_cycle, cycles, 0);
    apb_write(ADDR_CTRL, 32'h1, 4'hF, from_cycle + longint'(cycles) + 1, slverr);
    if (slverr) fail("CTRL.START in the first cycle after the reset was refused");
    if (sess_r != from_cycle + longint'(cycles) + 1) fail("the start after the reset did not win");
    wait_session_end();
    read_results();
    require_refused(32'h00F, "start with the reset configuration");
    pad_armed = 0;

    note("full session after the reset matches the model, then passes against it");
    det_run(cfg, warmup, 1);
    if (read_signature != reference_signature) fail("signature after the reset in mid-shift differs");
    cfg.golden = final_signature;
    det_run(cfg, warmup, 1);
    require_result(1, "deterministic session after two resets");
  endtask

  // Snapshots written by the rule for a snapshot that meets an abort: due in Q + 1 or earlier
  function int hist_count_rule(int patterns, int exponent, longint q);
    int count = 0;
    for (int p = 0; p < patterns && count < HIST_ENTRIES; p++) begin
      if ((p + 1) % (1 << exponent) == 0 && snapshot_cycle(p) <= q + 1) count++;
    end
    return count;
  endfunction

  // One session aborted at a cycle relative to the snapshot of a pattern
  task hist_abort_case(session_cfg_t cfg, int exponent, int pattern, int delta, bit by_sm);
    longint request;
    longint abort_cycle;
    int expected;
    bit [31:0] count;
    bit [31:0] status;
    bit [31:0] irq;
    bit [63:0] value;
    bit slverr;

    write(ADDR_IRQ_STATUS, 32'h7F);

    // Change the signatures from case to case, so that a dropped snapshot leaves a visible entry
    cfg.prpg_poly = int'($urandom_range(3));
    cfg.misr_poly = int'($urandom_range(3));
    program_cfg(cfg);
    watchdog_cycles = vif.cycle + session_bound(cfg);
    start_apb(request);
    wait_until(sess_r + 3);
    abort_cycle = snapshot_cycle(pattern) + longint'(delta);
    expected = hist_count_rule(cfg.pattern_count, exponent, abort_cycle);
    note($sformatf("abort by %s in Q = %0d, snapshot %0d due in %0d (Q%s%0d), %0d entries expected",
                   by_sm ? "sm_abort" : "APB", abort_cycle, pattern, snapshot_cycle(pattern),
                   (delta > 0) ? "-" : "+", (delta > 0) ? delta : -delta, expected));
    if (by_sm) sm_abort_pulse(abort_cycle);
    else apb_write(ADDR_CTRL, 32'h2, 4'hF, abort_cycle, slverr);
    wait_until(abort_cycle + 5);
    if (!sess_aborted) fail("the abort was not predicted to act");

    // Check the count, the full flag and its interrupt against the rule
    read(ADDR_HIST_COUNT, count);
    read(ADDR_STATUS, status);
    read(ADDR_IRQ_STATUS, irq);
    if (count != 32'(expected)) begin
      fail($sformatf("HIST_COUNT %0d, the rule gives %0d", count, expected));
    end
    if (status[ST_HIST_FULL] != (expected == HIST_ENTRIES) ||
        irq[IRQ_HIST_FULL] != (expected == HIST_ENTRIES)) begin
      fail($sformatf("STATUS.HIST_FULL %0d IRQ_STATUS.HIST_FULL %0d with %0d entries",
                     status[ST_HIST_FULL], irq[IRQ_HIST_FULL], expected));
    end
    if (!status[ST_ABORTED] || status[ST_DONE] || !irq[IRQ_ABORT] || irq[IRQ_DONE]) begin
      fail($sformatf("after the abort STATUS 0x%03h IRQ_STATUS 0x%02h", status, irq));
    end

    // Read the entries around the count, which the predictor checks
    for (int h = (expected > 2) ? expected - 2 : 0; h <= expected && h < HIST_ENTRIES; h++) begin
      read_entry(h, value);
      if (h < expected && value != (64'(rlb_model_hist_entry(h)) & width_mask(build.misr_width))) begin
        fail($sformatf("entry %0d is 0x%016h, model 0x%016h", h, value, rlb_model_hist_entry(h)));
      end
    end
    read_results();
    write(ADDR_IRQ_STATUS, 32'h7F);
  endtask

  // Aborts swept over the cycles around a snapshot, and around the snapshot that fills the table
  task test_hist_abort_edge();
    session_cfg_t cfg = default_cfg();
    int full_patterns = HIST_ENTRIES + 2;
    void'($value$plusargs("full_patterns=%d", full_patterns));
    cfg.pattern_count = 4;
    cfg.pulses = int'($urandom_range(1));
    cfg.settle = int'($urandom_range(3, 1));
    write(ADDR_IRQ_ENABLE, 32'h7F);
    program_cfg(cfg);
    program_history(0, 1);
    for (int delta = -4; delta <= 2; delta++) begin
      hist_abort_case(cfg, 0, 1, delta, 0);
      hist_abort_case(cfg, 0, 1, delta, 1);
    end

    note("K = 1: aborts around the snapshot of pattern 3");
    program_history(1, 1);
    for (int delta = -2; delta <= -1; delta++) hist_abort_case(cfg, 1, 3, delta, delta == -2);
    program_history(0, 1);

    note("restart after the aborts gives every snapshot of the model");
    start_apb_session(cfg);
    check_history(cfg.pattern_count, "restart after the aborts");

    note($sformatf("aborts around the write of entry 63 over P = %0d", full_patterns));
    cfg.pattern_count = full_patterns;
    program_cfg(cfg);
    for (int delta = -2; delta <= 0; delta++) begin
      hist_abort_case(cfg, 0, HIST_ENTRIES - 1, delta, delta == -1);
    end
    start_apb_session(cfg);
    check_history(cfg.pattern_count, "full table after the aborts");
  endtask

  task start_apb_session(session_cfg_t cfg);
    longint request;
    watchdog_cycles = vif.cycle + session_bound(cfg);
    start_apb(request);
    wait_session_end();
    read_results();
  endtask

  // A second start while busy, from APB or sm_start, in the first, a middle or the last busy cycle
  task busy_start_case(session_cfg_t cfg, string point, bit second_sm);
    longint request = vif.cycle + 4;
    longint second = -1;
    bit slverr;
    note($sformatf("%s start in the %s busy cycle of a session started by %s",
                   second_sm ? "sm" : "APB", point, second_sm ? "APB" : "sm_start"));

    // Start from the other source, so that both requests can fall one cycle apart
    if (point == "first") second = request + 1;
    if (second_sm) begin
      fork
        apb_write(ADDR_CTRL, 32'h1, 4'hF, request, slverr);
      join_none
      if (second >= 0) sm_start_pulse(second);
    end else begin
      sm_start_pulse(request);
      if (second >= 0) begin
        fork
          apb_write(ADDR_CTRL, 32'h1, 4'hF, second, slverr);
        join_none
      end
    end
    wait_until(request + 3);
    if (sess_r != request || !sess_accepted) fail("the first start did not begin a session");

    // Place the second request of the other points once E is known
    if (second < 0) begin
      if (point == "last") second = sess_e - 2;
      else second = sess_b + longint'($urandom_range(int'(sess_e - sess_b) - 4));
      if (second < vif.cycle + 2) second = vif.cycle + 2;
      if (second_sm) sm_start_pulse(second);
      else apb_write(ADDR_CTRL, 32'h1, 4'hF, second, slverr);
    end
    wait_session_end();
    if (sess_r != request) fail("the start while busy began a session");
    if (final_signature != cfg.golden) fail("the signature differs from the first session");
    check_result_flags(!second_sm, second_sm, 1, $sformatf("%s start in the %s busy cycle",
                                                            second_sm ? "sm" : "APB", point));
    read_results();
  endtask

  // Starts refused as busy, and a mask change on the last pattern
  task test_busy_start();
    session_cfg_t cfg = random_cfg();
    string points[$];
    points = '{"first", "middle", "last"};
    cfg.shift_div = int'($urandom_range(1));
    cfg.pattern_count = int'($urandom_range(3, 1));
    run_session(cfg);
    cfg.golden = final_signature;
    program_cfg(cfg);
    write(ADDR_IRQ_STATUS, 32'h7F);
    foreach (points[n]) begin
      busy_start_case(cfg, points[n], 0);
      busy_start_case(cfg, points[n], 1);
    end
    mask_last_pattern();
  endtask

  // Mask entry 1 takes over on the last pattern only, so it masks the unload of SP
  task mask_last_pattern();
    session_cfg_t cfg = random_cfg();
    int patterns = int'($urandom_range(4, 2));
    cfg.shift_div = int'($urandom_range(1));
    cfg.pattern_count = patterns;
    cfg.mask_en = 1;
    write_mask_entry(0, random_chains(30));
    write_mask_entry(1, random_chains(60));
    set_mask_fields(patterns - 1, 2);
    masked_session(cfg, 1'($urandom_range(1)));
    if (!sess_accepted) fail("the masked start was refused");
    if (rlb_model_mask_entry(patterns - 1) != 1 || rlb_model_mask_entry(patterns - 2) != 0) begin
      fail("the model does not change the mask on the last pattern");
    end
    cfg.golden = final_signature;
    write(ADDR_IRQ_STATUS, 32'h7F);
    masked_session(cfg, 1'($urandom_range(1)));
    require_result(1, "mask change on the last pattern against the model's signature");
    check_result_flags(1, 0, 0, "mask change on the last pattern");
  endtask

  // Run one access and pull rst_n low in a wait state of it, if it is still waiting then
  task access_into_reset(apb_txn t, int wait_index, int cycles, output bit hit,
                         output longint first_after);
    longint target = t.at_cycle + longint'(wait_index);
    hit = 0;
    first_after = target + longint'(cycles);
    apb_queue.push_back(t);
    if (wait_index == 0) begin
      reset_with_requests(target, cycles, 0);
      hit = 1;
    end else begin
      // Stop just after the edge that starts the target cycle, before its inputs are driven
      while (vif.cycle < target) begin
        @(posedge vif.clk);
        #1;
      end
      if (vif.cycle == target && !t.complete && vif.pready === 1'b0) begin
        reset_with_requests(target, cycles, 0);
        hit = 1;
      end
    end
    while (!t.complete) @(posedge vif.clk);
    #1;
  endtask

  function apb_txn placed_access(bit [15:0] addr, bit write_access, bit [31:0] data,
                                 longint decision);
    apb_txn t = new();
    t.addr = addr;
    t.write = write_access;
    t.data = data;
    t.strb = 4'hF;
    t.at_cycle = decision;
    return t;
  endfunction

  // Reset during a mask-table write, during a mask read while busy, during an in-field session
  // and during a history read, each followed by an access in the first cycle after it
  task test_reset_traffic();
    session_cfg_t cfg = default_cfg();
    longint request;
    longint first_after;
    longint end_cycle;
    bit hit;
    bit [31:0] value;
    int caught = 0;
    cfg.pattern_count = 3;
    cfg.pulses = 1;
    cfg.mask_en = 1;
    write(ADDR_IRQ_ENABLE, 32'h7F);
    for (int e = 0; e < 2; e++) write_mask_entry(e, random_chains(40));

    // Reset in the decision cycle of a mask write or read, which drops the access
    for (int n = 0; n < 2; n++) begin
      apb_txn t = placed_access(mask_addr(1, 0), n == 0, $urandom, vif.cycle + 4);
      note($sformatf("mask %s decided in cycle %0d, reset from that cycle", (n == 0) ? "write" :
                     "read", t.at_cycle));
      access_into_reset(t, 0, int'($urandom_range(4, 1)), hit, first_after);
      read(mask_addr(1, 0), value, first_after + 1);
      note("mask read in the first cycle after the reset returns the predicted word");
      read_after_reset(vif.cycle + 1, mask_addr(0, 0));
    end

    // Reset while a mask read waits for the session's own table read
    program_cfg(cfg);
    set_mask_fields(1, 2);
    program_history(0, 1);
    for (int attempt = 0; attempt < 40 && caught == 0; attempt++) begin
      apb_txn t;
      start_apb(request);
      wait_until(sess_b + longint'($urandom_range(int'(rlb_model_period()) * 2)));
      while (caught == 0 && !session_over() && vif.cycle + 30 < sess_e) begin
        t = placed_access(mask_addr(int'($urandom_range(1)), 0), 0, 0, vif.cycle + 2);
        access_into_reset(t, 1, int'($urandom_range(4, 1)), hit, first_after);
        if (hit) begin
          caught++;
          note($sformatf("reset in an extra wait state of a mask read while busy, attempt %0d",
                         attempt));
          read_after_reset(first_after, mask_addr(0, 0));
        end
      end
      if (caught == 0) wait_session_end();
    end
    if (caught == 0) fail("no mask read while busy had a second wait state to reset in");

    note("in-field session by sm_start, LOCK set, reset in mid-shift of S1");
    cfg.mask_en = 0;
    run_session(cfg);
    cfg.golden = final_signature;
    program_cfg(cfg);
    write(ADDR_CTRL, 32'h100);
    request = vif.cycle + 3;
    sm_request_at(request);
    sm_session_of(request, "in-field session before the reset", end_cycle);
    begin
      longint from_cycle = sess_b + rlb_model_first_pulse(1) + longint'(half_shift(cfg));
      int cycles = int'($urandom_range(5, 1));
      sm_given_up[request] = 1;
      reset_with_requests(from_cycle, cycles, 1);
      first_after = from_cycle + longint'(cycles);
      sm_start_pulse(first_after);
      read(ADDR_CTRL, value, first_after + 1);
      if (value[8]) fail("LOCK survived the reset");
      wait_until(first_after + 3);
      if (sess_r != first_after || !sess_from_sm) fail("sm_start in the first cycle after the reset not served");
      wait_session_end();
      require_refused(32'h00F, "sm_start with the reset configuration");
      read_results();
    end

    note("in-field session after the reset passes against the model");
    program_cfg(cfg);
    write(ADDR_IRQ_ENABLE, 32'h7F);
    write(ADDR_IRQ_STATUS, 32'h7F);
    write(ADDR_CTRL, 32'h100);
    request = vif.cycle + 3;
    sm_request_at(request);
    sm_session_of(request, "in-field session after the reset", end_cycle);
    sm_check(request, end_cycle, "in-field session after the reset");
    check_result_flags(1, 0, 0, "in-field session after the reset");

    note("reset in the wait state of a history read while a session runs");
    reset_pulse(vif.cycle + 2, 1);
    wait_cycles(4);
    program_cfg(cfg);
    program_history(0, 1);
    start_apb(request);
    wait_until(sess_b + rlb_model_first_pulse(2) + longint'(half_shift(cfg)));
    begin
      apb_txn t = placed_access(hist_addr(0, 0), 0, 0, vif.cycle + 2);
      access_into_reset(t, 0, int'($urandom_range(4, 1)), hit, first_after);
      read_after_reset(first_after, hist_addr(0, 0));
    end

    note("reset in the wait state of a history read while idle");
    program_cfg(cfg);
    program_history(0, 1);
    start_apb_session(cfg);
    check_history(cfg.pattern_count, "history before the idle reset");
    begin
      apb_txn t = placed_access(hist_addr(1, 1), 0, 0, vif.cycle + 3);
      access_into_reset(t, 0, int'($urandom_range(4, 1)), hit, first_after);
      read_after_reset(first_after, hist_addr(1, 0));
    end

    note("history session after the resets matches the model");
    program_cfg(cfg);
    program_history(0, 1);
    start_apb_session(cfg);
    check_history(cfg.pattern_count, "history after the resets");
    require_result(1, "session after the resets against the model's signature");
  endtask

  // Reset in each wait state after the decision cycle of a mask write, which keeps the write
  task test_reset_mask_wait();
    longint first_after;
    bit hit = 1;
    bit [31:0] value;
    write_mask_entry(2, random_chains(50));
    for (int wait_index = 1; wait_index <= MASK_MAX_WAITS && hit; wait_index++) begin
      apb_txn t = placed_access(mask_addr(2, 0), 1, $urandom, vif.cycle + 4);
      note($sformatf("mask write of 0x%08h decided in cycle %0d, reset from the cycle after it + %0d",
                     t.data, t.at_cycle, wait_index - 1));
      access_into_reset(t, wait_index, int'($urandom_range(4, 1)), hit, first_after);
      if (!hit) begin
        note($sformatf("the write completed before wait cycle %0d", wait_index));
        break;
      end
      read(mask_addr(2, 0), value, first_after + 1);
      note($sformatf("mask read in the first cycle after the reset returns 0x%08h", value));
    end
  endtask

  // A setup phase in the last cycle of a reset, then in the first cycle after it the master
  // idle, the same setup again, or the setup of another transfer. The master is reset with
  // rst_n, so it never drives the access phase of the setup that it showed in reset.
  task reset_edge_case(string kind, string follow);
    int cycles = int'($urandom_range(4, 1));
    longint from_cycle;
    longint first_after;
    bit [15:0] stray_addr;
    bit [15:0] other_addr;
    bit [31:0] stray_data = $urandom;
    bit [31:0] other_data = $urandom;
    bit stray_write = (kind != "read");
    bit [31:0] value;
    bit slverr;

    // Pick the stray transfer and the one that follows it
    case (kind)
      "write": begin
        stray_addr = ADDR_GOLDEN_LO;
        other_addr = ADDR_GOLDEN_HI;
      end
      "start": begin
        stray_addr = ADDR_CTRL;
        stray_data = 32'h1;
        other_addr = ADDR_IRQ_ENABLE;
        other_data &= 32'h7F;
      end
      default: begin
        stray_addr = ADDR_ID;
        other_addr = ADDR_BUILD0;
      end
    endcase

    // Plan the reset and the stray setup in its last cycle
    from_cycle = vif.cycle + 3;
    first_after = from_cycle + longint'(cycles);
    reset_pulse(from_cycle, cycles);
    reset_edge_setup(first_after - 1, stray_addr, stray_write, stray_data);
    note($sformatf("reset in cycles %0d to %0d, %s setup of 0x%03h in its last cycle, then %s",
                   from_cycle, first_after - 1, kind, stray_addr, follow));

    // Follow in the first cycle after the reset
    case (follow)
      "again": begin
        if (stray_write) apb_write(stray_addr, stray_data, 4'hF, first_after + 1, slverr);
        else read(stray_addr, value, first_after + 1);
        if (slverr) fail("the transfer set up again after the reset was refused");
      end
      "other": begin
        if (stray_write) apb_write(other_addr, other_data, 4'hF, first_after + 1, slverr);
        else read(other_addr, value, first_after + 1);
        if (slverr) fail("the transfer set up in the first cycle after the reset was refused");
      end
      default: wait_until(first_after + 2);
    endcase

    // Wait past any cycle B, then check the registers
    wait_until(first_after + 8);
    case (kind)
      "write": begin
        read(ADDR_GOLDEN_LO, value);
        if (value != ((follow == "again") ? stray_data : 0)) begin
          fail($sformatf("GOLDEN_LO 0x%08h after a write set up in reset, then %s", value,
                         follow));
        end
        read(ADDR_GOLDEN_HI, value);
        if (value != ((follow == "other") ? other_data : 0)) begin
          fail($sformatf("GOLDEN_HI 0x%08h after the write set up after the reset", value));
        end
      end
      "start": begin
        read(ADDR_IRQ_ENABLE, value);
        if (value != ((follow == "other") ? other_data : 0)) begin
          fail($sformatf("IRQ_ENABLE 0x%02h after the write set up after the reset", value));
        end
        if (follow == "again") begin
          if (!sess_valid || sess_r != first_after + 1) begin
            fail("CTRL.START set up again after the reset did not request in its decision cycle");
          end
          wait_session_end();
          require_refused(32'h00F, "start set up again after the reset");
        end else if (sess_valid) begin
          fail("CTRL.START set up in reset started a session");
        end
      end
      default: ;
    endcase
    read(ADDR_STATUS, value);
    read(ADDR_CFG_ERROR, value);
    read(ADDR_IRQ_STATUS, value);
  endtask

  // APB transfers that cross the end of a reset, then a session that passes against the model
  task test_reset_apb_edge();
    session_cfg_t cfg = default_cfg();
    string kinds[$];
    string follows[$];
    kinds = '{"write", "start", "read"};
    follows = '{"idle", "again", "other"};
    foreach (kinds[k]) foreach (follows[f]) reset_edge_case(kinds[k], follows[f]);

    note("session after the resets matches the model, then passes against it");
    cfg.pattern_count = 2;
    run_session(cfg);
    cfg.golden = final_signature;
    run_session(cfg, 1);
    require_result(1, "session after the resets at the end of a transfer");
  endtask
