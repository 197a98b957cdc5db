// History, in-field and corner-build tests at the top level

class rlb_tb_infield_tests extends rlb_tb_topup_tests;
  // Safety-manager view, by request cycle
  longint sm_done_at[longint];
  bit sm_pass_at[longint];
  bit sm_fail_at[longint];
  bit sm_active_at[longint];
  bit sm_given_up[longint];

  function new(virtual rlb_tb_if bus, build_t params);
    super.new(bus, params);
  endfunction

  function bit [15:0] hist_addr(int entry, bit high);
    return ADDR_HIST_BASE + 16'(8 * entry + (high ? 4 : 0));
  endfunction

  // Generous cycle bound of one session, for the watchdog
  function longint session_bound(session_cfg_t cfg);
    longint patterns = longint'(cfg.pattern_count) + 2;
    int divider = cfg.shift_div + 1;
    longint period = longint'(cfg.shift_length) * longint'(divider) + 300;
    return patterns * period + longint'(build.max_chain_length) * 8 + 20000;
  endfunction

  // Cycles from the first pulse of a shift phase to its middle pulse
  function int half_shift(session_cfg_t cfg);
    int pulses = cfg.shift_length / 2;
    return pulses * (cfg.shift_div + 1);
  endfunction

  task program_history(int exponent, bit enable);
    write(ADDR_HISTORY_CFG, 32'(exponent) | (32'(enable) << 8));
  endtask

  // Cycle whose end writes the snapshot of pattern p, from the model's timeline
  function longint snapshot_cycle(int pattern);
    return sess_b + rlb_model_last_pulse(pattern + 1) + longint'(unload_latency);
  endfunction

  // Read both words of one entry, which the predictor checks
  task read_entry(int entry, output bit [63:0] value);
    bit [31:0] low;
    bit [31:0] high;
    read(hist_addr(entry, 0), low);
    read(hist_addr(entry, 1), high);
    value = {high, low};
  endtask

  // Read HIST_COUNT and every entry, and check the count against the model's rule
  task check_history(int patterns, string what);
    bit [31:0] count;
    bit [31:0] status;
    bit [63:0] value;
    int expected = rlb_model_hist_expected(longint'(patterns));
    read(ADDR_HIST_COUNT, count);
    read(ADDR_STATUS, status);
    note($sformatf("%s: HIST_COUNT %0d, STATUS 0x%03h, model count %0d", what, count, status,
                   expected));
    if (count != 32'(expected)) begin
      fail($sformatf("%s: HIST_COUNT %0d, expected %0d for P = %0d", what, count, expected,
                     patterns));
    end
    if (status[ST_HIST_FULL] != (expected == HIST_ENTRIES)) begin
      fail($sformatf("%s: STATUS.HIST_FULL %0d with %0d snapshots", what, status[ST_HIST_FULL],
                     expected));
    end
    for (int h = 0; h < HIST_ENTRIES; h++) begin
      read_entry(h, value);
      if (h < expected && value != (64'(rlb_model_hist_entry(h)) & width_mask(build.misr_width))) begin
        fail($sformatf("%s: entry %0d is 0x%016h, model 0x%016h (pattern %0d)", what, h, value,
                       rlb_model_hist_entry(h), rlb_model_hist_pattern(h)));
      end
    end
  endtask

  // One access placed relative to the cycle whose end writes a snapshot, then plain reads
  task access_at_snapshot(int entry, int pattern, bit [15:0] addr, int offset);
    longint write_cycle = snapshot_cycle(pattern);
    int shown = (entry < HIST_ENTRIES) ? entry : HIST_ENTRIES - 1;
    bit [31:0] value;
    bit slverr;
    if (vif.cycle + 4 >= write_cycle + longint'(offset)) begin
      note($sformatf("snapshot %0d in cycle %0d comes too soon for a placed access, skipped", entry,
                     write_cycle));
      return;
    end
    note($sformatf("snapshot %0d of pattern %0d written at the end of cycle %0d, access 0x%04h at offset %0d",
                   entry, pattern, write_cycle, addr, offset));
    if (addr == ADDR_IRQ_STATUS) begin
      apb_write(addr, 32'(1 << IRQ_HIST_FULL), 4'hF, write_cycle + longint'(offset), slverr);
    end else begin
      read(addr, value, write_cycle + longint'(offset));
    end
    read(hist_addr(shown, 0), value, write_cycle + longint'(offset) + 3);
    read(ADDR_HIST_COUNT, value);
    read(hist_addr(shown, 1), value);
    read(ADDR_STATUS, value);
  endtask

  // One history session that crosses 64 snapshots at exponent K
  task history_full_session(int exponent, int probe_offset);
    session_cfg_t cfg = default_cfg();
    longint request;
    int interval = 1 << exponent;
    int picks[$];
    int pause;
    bit [31:0] value;
    cfg.pulses = int'($urandom_range(1));
    cfg.settle = int'($urandom_range(3, 1));
    cfg.pattern_count = (HIST_ENTRIES + 1) * interval + 1;
    cfg.golden = {$urandom, $urandom};
    note($sformatf("history K = %0d over P = %0d: %s", exponent, cfg.pattern_count, describe(cfg)));
    watchdog_cycles = vif.cycle + session_bound(cfg);
    program_cfg(cfg);
    program_history(exponent, 1);

    // Start by sm_start where STATUS is read in R + 1 or R + 2 after a full table
    if (probe_offset > 0) begin
      request = vif.cycle + 3;
      sm_start_pulse(request);
      read(ADDR_STATUS, value, request + longint'(probe_offset));
      if (value[ST_HIST_FULL] != (probe_offset < 2)) begin
        fail($sformatf("STATUS.HIST_FULL %0d in R + %0d after a full table", value[ST_HIST_FULL],
                       probe_offset));
      end
    end else begin
      start_apb(request);
    end
    wait_until(sess_r + 3);

    // Entries 0, 1, 31 and 63 and the dropped snapshot 64, each with one access placed in the
    // write cycle or the cycle after it, and random reads between them
    picks = '{0, 1, 31, 63, 64};
    foreach (picks[n]) begin
      int pattern = (picks[n] + 1) * interval - 1;
      longint target = snapshot_cycle(pattern);
      bit [15:0] addr;
      int offset = 0;
      while (vif.cycle + 40 < target) begin
        int entry = int'($urandom_range(HIST_ENTRIES - 1));
        read(hist_addr(entry, $urandom_range(1) != 0), value);
        if ($urandom_range(3) == 0) read(ADDR_HIST_COUNT, value);
        pause = int'($urandom_range(interval * rlb_model_period() / 4 + 1));
        if (vif.cycle + longint'(pause) + 40 > target) pause = 1;
        wait_cycles(pause);
      end
      case (picks[n])
        0: addr = hist_addr(0, 0);
        1: begin
          addr = ADDR_HIST_COUNT;
          offset = (exponent == 1) ? 0 : 1;
        end
        31: begin
          addr = hist_addr(31, 1);
          offset = (exponent == 1) ? 1 : 0;
        end
        63: begin
          addr = (exponent == 1) ? ADDR_IRQ_STATUS : ADDR_STATUS;
          offset = (exponent == 3) ? 1 : 0;
        end
        default: addr = hist_addr(HIST_ENTRIES - 1, 0);
      endcase
      access_at_snapshot(picks[n], pattern, addr, offset);
    end
    wait_session_end();
    read_results();
    read(ADDR_IRQ_STATUS, value);
    if (value[IRQ_HIST_FULL] !== 1'b1) fail($sformatf("IRQ_STATUS.HIST_FULL clear after K = %0d", exponent));
    check_history(cfg.pattern_count, $sformatf("K = %0d", exponent));
    write(ADDR_IRQ_STATUS, 32'h7F);
  endtask

  task test_history();
    session_cfg_t cfg = default_cfg();
    longint request;
    bit [31:0] value;
    int exponents[$];
    exponents = '{0, 1, 3};
    void'($value$plusargs("hist_k=%d", exponents[2]));
    write(ADDR_IRQ_ENABLE, 32'h7F);
    foreach (exponents[n]) history_full_session(exponents[n], n);

    note("HIST_EN clear: no snapshot, HIST_COUNT and HIST_FULL clear from R + 2");
    cfg.pattern_count = 3;
    program_cfg(cfg);
    program_history(0, 0);
    request = vif.cycle + 3;
    sm_start_pulse(request);
    read(ADDR_HIST_COUNT, value, request + 1);
    if (value != HIST_ENTRIES) fail($sformatf("HIST_COUNT %0d in R + 1 after a full table", value));
    read(ADDR_STATUS, value);
    wait_session_end();
    read_results();
    check_history(cfg.pattern_count, "HIST_EN clear");

    note("K = 3 over 21 patterns, then a refused start clears HIST_COUNT in R + 2");
    cfg.pattern_count = 21;
    program_cfg(cfg);
    program_history(3, 1);
    start_apb(request);
    wait_session_end();
    read_results();
    check_history(cfg.pattern_count, "K = 3 over 21 patterns");
    cfg.settle = 0;
    program_cfg(cfg);
    request = vif.cycle + 3;
    sm_start_pulse(request);
    read(ADDR_HIST_COUNT, value, request + 1);
    if (value != 2) fail($sformatf("HIST_COUNT %0d in R + 1, expected 2", value));
    wait_cycles(1);
    read(ADDR_HIST_COUNT, value);
    if (value != 0) fail($sformatf("HIST_COUNT %0d after a refused start, expected 0", value));
    wait_session_end();
    require_refused(32'h004, "SETTLE 0");
    check_history(0, "refused start");

    note("HIST_COUNT in R + 2 of an accepted start");
    cfg.settle = 2;
    cfg.pattern_count = 4;
    program_cfg(cfg);
    program_history(0, 1);
    start_apb(request);
    wait_session_end();
    request = vif.cycle + 3;
    sm_start_pulse(request);
    read(ADDR_HIST_COUNT, value, request + 2);
    if (value != 0) fail($sformatf("HIST_COUNT %0d in R + 2, expected 0", value));
    wait_session_end();
    check_history(cfg.pattern_count, "K = 0 over 4 patterns");

    history_abort();

    note("reset: HIST_COUNT and HIST_FULL clear, entries not reset");
    reset_pulse(vif.cycle + 2, 2);
    wait_cycles(6);
    read(ADDR_HIST_COUNT, value);
    read(ADDR_STATUS, value);
    read_entry(0, read_signature);
  endtask

  // Abort in mid-shift of S7, then restart with the same configuration
  task history_abort();
    session_cfg_t cfg = default_cfg();
    longint request;
    longint abort_cycle;
    bit [63:0] kept[HIST_ENTRIES];
    bit [63:0] value;
    bit [31:0] count;
    bit slverr;
    cfg.pattern_count = 12;
    cfg.pulses = 1;
    note("history after an abort in mid-shift of S7");
    program_cfg(cfg);
    program_history(0, 1);
    start_apb(request);
    wait_until(sess_r + 3);
    abort_cycle = sess_b + rlb_model_first_pulse(7) + longint'(half_shift(cfg));
    apb_write(ADDR_CTRL, 32'h2, 4'hF, abort_cycle, slverr);
    wait_until(abort_cycle + 6);
    if (!sess_aborted) fail("abort in S7 was not predicted to act");
    read(ADDR_HIST_COUNT, count);
    if (count != 6) fail($sformatf("HIST_COUNT %0d after an abort in S7, expected 6", count));
    for (int h = 0; h < HIST_ENTRIES; h++) begin
      read_entry(h, value);
      kept[h] = value;
    end
    for (int h = 0; h < 6; h++) begin
      if (kept[h] != (64'(rlb_model_hist_entry(h)) & width_mask(build.misr_width))) begin
        fail($sformatf("entry %0d after the abort is 0x%016h, model 0x%016h", h, kept[h],
                       rlb_model_hist_entry(h)));
      end
    end

    note("restart: the first six snapshots repeat bit for bit");
    start_apb(request);
    wait_session_end();
    read_results();
    check_history(cfg.pattern_count, "restart after abort");
    for (int h = 0; h < 6; h++) begin
      read_entry(h, value);
      if (value != kept[h]) begin
        fail($sformatf("entry %0d after the restart is 0x%016h, before 0x%016h", h, value,
                       kept[h]));
      end
    end
  endtask

  // Signature and history reads at random times while a session runs
  task test_hist_read_live();
    session_cfg_t cfg = random_cfg();
    longint request;
    bit [31:0] value;
    cfg.shift_div = int'($urandom_range(1));
    cfg.shift_length = build.longest_chain;
    cfg.pattern_count = 9;
    program_cfg(cfg);
    program_history(int'($urandom_range(1)), 1);
    start_apb(request);
    while (!session_over()) begin
      read(ADDR_SIG_LO, value);
      read(ADDR_SIG_HI, value);
      read(hist_addr(int'($urandom_range(7)), $urandom_range(1) != 0), value);
      if ($urandom_range(1) == 0) read(ADDR_HIST_COUNT, value);
      if ($urandom_range(3) == 0) read(ADDR_STATUS, value);
      wait_cycles(int'($urandom_range(40)));
    end
    read_results();
    check_history(cfg.pattern_count, "live reads");
  endtask

  // Safety manager: take the result at the first rise of done from cycle R + 2 on
  task sm_watch(longint request);
    bit done_prev = vif.done;
    sm_active_at[request] = 0;
    while (!sm_done_at.exists(request) && !sm_given_up.exists(request)) begin
      @(posedge vif.clk);
      #1;
      if (vif.cycle >= request + 2) begin
        if (vif.bist_active) sm_active_at[request] = 1;
        if (vif.done && !done_prev) begin
          sm_pass_at[request] = vif.pass;
          sm_fail_at[request] = vif.fail;
          sm_done_at[request] = vif.cycle;
        end
      end
      done_prev = vif.done;
    end
  endtask

  task sm_request_at(longint request);
    sm_start_pulse(request);
    fork
      sm_watch(request);
    join_none
  endtask

  // APB writes that LOCK must refuse, with reads of the live signature
  task locked_traffic();
    bit slverr;
    bit [31:0] value;
    bit [15:0] addrs[$];
    addrs = '{ADDR_CTRL, ADDR_SESSION_CFG, ADDR_CAPTURE_CFG, ADDR_PATTERN_COUNT, ADDR_HISTORY_CFG,
              ADDR_GOLDEN_LO, ADDR_GOLDEN_HI, ADDR_SEED_BASE, ADDR_SEED_BASE + 16'h4,
              mask_addr(0, 0)};
    foreach (addrs[n]) begin
      apb_write(addrs[n], (addrs[n] == ADDR_CTRL) ? 32'h1 : $urandom, 4'hF, -1, slverr);
      if (!slverr) fail($sformatf("write to 0x%03h accepted under LOCK", addrs[n]));
      read(ADDR_SIG_LO, value);
      read(ADDR_SIG_HI, value);
    end
    read(ADDR_STATUS, value);
    read(ADDR_HIST_COUNT, value);
  endtask

  // Compare the safety manager's view with the session of its request, in cycle E + 1
  task sm_check(longint request, longint end_cycle, string what);
    wait_until(end_cycle + 1);
    if (!sm_done_at.exists(request)) begin
      fail($sformatf("%s: no rise of done after the sm_start in cycle %0d", what, request));
    end
    note($sformatf("%s: safety manager sees done in cycle %0d, pass %0d fail %0d", what,
                   sm_done_at[request], sm_pass_at[request], sm_fail_at[request]));
    if (sm_done_at[request] != end_cycle) begin
      fail($sformatf("%s: the first rise of done from R + 2 is in cycle %0d, but the session of the request ends in %0d",
                     what, sm_done_at[request], end_cycle));
    end
    if (sm_pass_at[request] != final_pass || sm_fail_at[request] == final_pass) begin
      fail($sformatf("%s: safety manager took pass %0d fail %0d, the session's result is %s",
                     what, sm_pass_at[request], sm_fail_at[request],
                     final_pass ? "pass" : "fail"));
    end
    if (!sm_active_at[request]) fail($sformatf("%s: bist_active never rose", what));
  endtask

  // Require that the start of a request won and was accepted, and return its E
  task sm_session_of(longint request, string what, output longint end_cycle);
    wait_until(request + 3);
    if (sess_r != request || !sess_from_sm || !sess_accepted) begin
      fail($sformatf("%s: the sm_start in cycle %0d did not start a session", what, request));
    end
    end_cycle = sess_e;
  endtask

  // Boot, LOCK, then periodic sm_start sessions, an sm_abort and a restart
  task test_infield();
    session_cfg_t cfg = default_cfg();
    longint request;
    longint abort_cycle;
    longint end_cycle;
    bit [63:0] golden;
    bit [31:0] value;
    cfg.pattern_count = 3;
    cfg.pulses = 1;
    cfg.stagger = 1;
    cfg.gap = 1;
    cfg.weight0 = random_weights(build.num_groups);
    cfg.low_toggle = $urandom & 32'(width_mask(build.num_groups));

    note("golden signature from the model, as the tool flow would give it");
    program_history(1, 1);
    run_session(cfg);
    golden = final_signature;

    note("boot software: configuration, golden signature, interrupts, LOCK");
    cfg.golden = golden;
    program_cfg(cfg);
    write(ADDR_IRQ_ENABLE, 32'h7F);
    write(ADDR_CTRL, 32'h100);
    read(ADDR_CTRL, value);
    if (!value[8]) fail("CTRL.LOCK reads clear after it was set");
    read(ADDR_STATUS, value);

    // Back to back: the next request in E, then in E + 1, then after a pause
    request = vif.cycle + 4;
    sm_request_at(request);
    for (int n = 0; n < 4; n++) begin
      longint next_request = -1;
      string what = $sformatf("in-field session %0d", n);
      note($sformatf("%s, sm_start in cycle %0d", what, request));
      sm_session_of(request, what, end_cycle);
      locked_traffic();
      if (n == 0) next_request = end_cycle;
      else if (n == 1) next_request = end_cycle + 1;
      else if (n == 2) next_request = end_cycle + 40;
      if (next_request >= 0) sm_request_at(next_request);
      sm_check(request, end_cycle, what);
      if (!final_pass) fail($sformatf("%s fails", what));
      if (final_signature != golden) fail($sformatf("%s: signature differs from the golden", what));
      request = next_request;
    end
    read_results();
    check_history(cfg.pattern_count, "after four in-field sessions");

    note("sm_abort in mid-shift answers the request with done and fail, then a restart");
    request = vif.cycle + 4;
    sm_request_at(request);
    sm_session_of(request, "aborted session", end_cycle);
    abort_cycle = sess_b + rlb_model_first_pulse(2) + longint'(half_shift(cfg));
    sm_abort_pulse(abort_cycle);
    wait_until(abort_cycle + 6);
    if (!sess_aborted) fail("sm_abort did not act");
    if (!vif.done || vif.pass || !vif.fail || vif.bist_active) begin
      fail($sformatf("done/pass/fail %0d%0d%0d bist_active %0d after the abort", vif.done,
                     vif.pass, vif.fail, vif.bist_active));
    end
    locked_traffic();
    read(ADDR_STATUS, value);
    if (!value[ST_ABORTED] || !value[ST_DONE] || !value[ST_FAIL] || !value[ST_SM_SESSION]) begin
      fail($sformatf("STATUS 0x%03h after sm_abort", value));
    end
    if (!sm_done_at.exists(request) || sm_done_at[request] != abort_cycle + 2 ||
        sm_pass_at[request] || !sm_fail_at[request]) begin
      fail("the safety manager did not see done and fail in Q + 2 of its aborted session");
    end
    note($sformatf("safety manager sees done with fail in cycle %0d, Q + 2", sm_done_at[request]));

    request = vif.cycle + 4;
    sm_request_at(request);
    sm_session_of(request, "restart after sm_abort", end_cycle);
    sm_check(request, end_cycle, "restart after sm_abort");
    read_results();
    if (read_signature != (golden & width_mask(build.misr_width))) begin
      fail($sformatf("signature after the restart 0x%016h, golden 0x%016h", read_signature,
                     golden));
    end
    locked_traffic();
  endtask
  // A safety manager that requests in cycle E - 1 of a running session skips that session's done
  task test_sm_result_edge();
    session_cfg_t cfg = default_cfg();
    longint request;
    longint end_cycle;
    longint own_end;
    run_session(cfg);
    cfg.golden = final_signature;
    program_cfg(cfg);
    start_apb(request);
    wait_until(sess_r + 3);
    end_cycle = sess_e;
    write(ADDR_GOLDEN_LO, cfg.golden[31:0] ^ 32'h1);
    note($sformatf("APB session passes in cycle %0d, sm_start in E - 1 with a wrong golden", end_cycle));
    sm_request_at(end_cycle - 1);
    sm_session_of(end_cycle - 1, "sm_start in E - 1", own_end);
    sm_check(end_cycle - 1, own_end, "sm_start in E - 1");
  endtask

  // One short session on a corner build, then a masked one and a rerun against the model
  task test_corner();
    session_cfg_t cfg = default_cfg();
    bit [63:0] signature;
    int length = build.longest_chain;
    int patterns = (length >= 1024) ? 1 : 2;
    int entries = (build.mask_entries < 2) ? build.mask_entries : 2;
    void'($value$plusargs("patterns=%d", patterns));
    void'($value$plusargs("length=%d", length));
    cfg.shift_length = length;
    cfg.pattern_count = patterns;
    cfg.pulses = 1;
    cfg.stagger = (build.num_domains > 1) ? 1 : 0;
    cfg.weight0 = random_weights(build.num_groups);
    if (build.num_groups > 16) cfg.weight1 = random_weights(build.num_groups - 16);
    cfg.reseed_en = 1;
    cfg.seed_count = build.seed_entries;
    program_history(0, 1);
    run_session(cfg);
    check_history(patterns, "corner session");
    signature = final_signature;

    note($sformatf("masked session over %0d mask entries", entries));
    for (int m = 0; m < entries; m++) write_mask_entry(m, random_chains(30));
    set_mask_fields(1, entries);
    cfg.mask_en = 1;
    run_session(cfg, 1);

    note("rerun unmasked against the first signature");
    cfg.mask_en = 0;
    cfg.golden = signature;
    run_session(cfg, 1);
    require_result(1, "corner rerun against the model's signature");
  endtask

  `include "rlb_tb_header_test.svh"
  `include "rlb_tb_gap_tests.svh"
  `include "rlb_tb_cover_tests.svh"

  virtual task run_more(string test, output bit found);
    super.run_more(test, found);
    if (found) return;
    found = 1;
    case (test)
      "history": test_history();
      "hist_read_live": test_hist_read_live();
      "infield": test_infield();
      "sm_result_edge": test_sm_result_edge();
      "hist_abort_edge": test_hist_abort_edge();
      "corner": test_corner();
      "header": test_header();
      "reset_det": test_reset_det();
      "busy_start": test_busy_start();
      "reset_traffic": test_reset_traffic();
      "reset_mask_wait": test_reset_mask_wait();
      "reset_apb_edge": test_reset_apb_edge();
      default: run_cover_test(test, found);
    endcase
  endtask
endclass
