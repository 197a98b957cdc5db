// Claims of the safety manager at the top level

class rlb_tb_claim_tests extends rlb_tb_review_tests;
  // Rises of done and bist_active seen at the ports
  longint done_rises[$];
  bit done_pass[$];
  bit done_fail[$];
  bit active_rise_at[longint];
  bit monitor_running;

  // Requests of one random case, by request cycle
  longint sm_requests[$];
  longint abort_requests[$];

  function new(virtual rlb_tb_if bus, build_t params);
    super.new(bus, params);
  endfunction

  // Queue a write decided in a given cycle without waiting for it, ahead of later accesses
  function void queue_write(bit [15:0] addr, bit [31:0] data, longint at_cycle);
    apb_txn t = new();
    t.addr = addr;
    t.write = 1;
    t.data = data;
    t.strb = 4'hF;
    t.at_cycle = at_cycle;
    apb_queue.push_back(t);
  endfunction

  // Record every rise of done and of bist_active from the cycle after the call
  task watch_ports();
    bit done_prev = vif.done;
    bit active_prev = vif.bist_active;
    monitor_running = 1;
    forever begin
      @(posedge vif.clk);
      #1;
      if (vif.done && !done_prev) begin
        done_rises.push_back(vif.cycle);
        done_pass.push_back(vif.pass);
        done_fail.push_back(vif.fail);
      end
      if (vif.bist_active && !active_prev) active_rise_at[vif.cycle] = 1;
      done_prev = vif.done;
      active_prev = vif.bist_active;
    end
  endtask

  function void start_monitor();
    if (monitor_running) return;
    fork
      watch_ports();
    join_none
  endfunction

  // Index of the first rise of done in a cycle at or after the given one, or -1
  function int first_done(longint from_cycle);
    foreach (done_rises[n]) if (done_rises[n] >= from_cycle) return n;
    return -1;
  endfunction

  function void require_status(bit [31:0] value, bit [31:0] expected, string what);
    if (value[10:0] != expected[10:0]) begin
      fail($sformatf("%s: STATUS 0x%03h, expected 0x%03h", what, value, expected));
    end
  endfunction

  function void require_irq(bit [31:0] value, bit [31:0] expected, string what);
    if (value[6:0] != expected[6:0]) begin
      fail($sformatf("%s: IRQ_STATUS 0x%02h, expected 0x%02h", what, value, expected));
    end
  endfunction

  function string result_word(bit pass_bit);
    string word = "fail";
    if (pass_bit) word = "pass";
    return word;
  endfunction

  // Require one rise of done in the given cycle with the given result
  function void require_done(longint at_cycle, bit want_pass, string what);
    int n = first_done(at_cycle);
    if (n < 0 || done_rises[n] != at_cycle) begin
      fail($sformatf("%s: no rise of done in cycle %0d (next rise %0d)", what, at_cycle,
                     (n < 0) ? -1 : done_rises[n]));
    end
    if (done_pass[n] != want_pass || done_fail[n] == want_pass) begin
      fail($sformatf("%s: done rose in cycle %0d with pass %0d fail %0d, expected %s", what,
                     at_cycle, done_pass[n], done_fail[n], result_word(want_pass)));
    end
    note($sformatf("%s: done rises in cycle %0d with %s", what, at_cycle, result_word(want_pass)));
  endfunction

  function bit [31:0] status_bits(bit done_bit, bit pass_bit, bit aborted, bit cfg_err,
                                  bit sm_session, bit sig_match, bit missed);
    bit [31:0] value = 0;
    value[ST_DONE] = done_bit;
    value[ST_PASS] = pass_bit;
    value[ST_FAIL] = done_bit && !pass_bit;
    value[ST_ABORTED] = aborted;
    value[ST_CFG_ERR] = cfg_err;
    value[ST_SM_SESSION] = sm_session;
    value[ST_SIG_MATCH] = sig_match;
    value[ST_SM_MISSED] = missed;
    return value;
  endfunction

  function bit [31:0] irq_bits(bit done_bit, bit fail_bit, bit aborted, bit cfg_err, bit ignored);
    bit [31:0] value = 0;
    value[IRQ_DONE] = done_bit;
    value[IRQ_FAIL] = fail_bit;
    value[IRQ_ABORT] = aborted;
    value[IRQ_CFG_ERR] = cfg_err;
    value[IRQ_START_IGNORED] = ignored;
    return value;
  endfunction

  // One pattern of LONGEST_CHAIN shifts, with the golden equal to its signature
  task claim_cfg(output session_cfg_t cfg);
    cfg = default_cfg();
    cfg.pattern_count = 1;
    cfg.shift_length = build.longest_chain;
    run_session(cfg);
    cfg.golden = final_signature;
    note($sformatf("golden signature 0x%016h from the model", cfg.golden));
  endtask

  // APB start in R, sm_start in R + 46, CTRL.ABORT in R + 72 and CTRL.START in R + 80
  task test_sm_missed_abort();
    session_cfg_t cfg;
    longint request;
    longint second_end;
    bit [31:0] value;
    bit slverr;
    claim_cfg(cfg);
    program_cfg(cfg);
    write(ADDR_IRQ_STATUS, 32'h7F);
    read(ADDR_CTRL, value);
    if (value[8]) fail("LOCK is set");
    start_monitor();

    request = vif.cycle + 4;
    note($sformatf("APB start in R = %0d, sm_start in R + 46, abort in R + 72, start in R + 80",
                   request));
    queue_write(ADDR_CTRL, 32'h1, request);
    sm_start_pulse(request + 46);
    read(ADDR_STATUS, value, request + 4);
    require_status(value, 32'h1, "B of the APB start");

    // Read the flags of the sm_start ignored as busy, set in R + 48
    read(ADDR_STATUS, value, request + 47);
    require_status(value, 32'h1, "R + 47");
    read(ADDR_STATUS, value, request + 51);
    require_status(value, 32'h1 | status_bits(0, 0, 0, 0, 0, 0, 1), "after the missed sm_start");
    read(ADDR_IRQ_STATUS, value, request + 55);
    require_irq(value, irq_bits(0, 0, 0, 0, 1), "after the missed sm_start");

    // Abort, which ends the session with done and fail in Q + 2 = R + 74
    apb_write(ADDR_CTRL, 32'h2, 4'hF, request + 72, slverr);
    if (slverr) fail("CTRL.ABORT refused");
    read(ADDR_STATUS, value, request + 76);
    require_status(value, status_bits(1, 0, 1, 0, 0, 0, 1), "after the abort");
    require_done(request + 74, 0, "abort of a session with a missed sm_start");
    if (vif.bist_active) fail("bist_active high after the abort");

    // Start a second session, which has a rise of done of its own
    apb_write(ADDR_CTRL, 32'h1, 4'hF, request + 80, slverr);
    if (sess_r != request + 80 || sess_from_sm) fail("the APB start in R + 80 did not win");
    read(ADDR_STATUS, value, request + 84);
    require_status(value, 32'h1, "R + 2 of the second start");
    read(ADDR_IRQ_STATUS, value, request + 88);
    require_irq(value, irq_bits(1, 1, 1, 0, 1), "during the second session");
    wait_until(request + 85);
    second_end = sess_e;
    if (second_end != request + 84 + rlb_model_end_cycle()) fail("second session E differs");
    wait_session_end();
    require_done(second_end, 1, "second session");
    read(ADDR_STATUS, value);
    require_status(value, status_bits(1, 1, 0, 0, 0, 1, 0), "after the second session");

    // Take the safety manager's answer, the first rise of done from R + 48 on
    begin
      int n = first_done(request + 48);
      note($sformatf("safety manager: first done from cycle %0d rises in %0d with pass %0d fail %0d",
                     request + 48, done_rises[n], done_pass[n], done_fail[n]));
      if (done_rises[n] != request + 74 || done_pass[n] || !done_fail[n]) begin
        fail("the safety manager does not see fail for its missed request");
      end
      if (done_rises.size() != n + 2) fail($sformatf("%0d rises of done", done_rises.size()));
    end
  endtask

  // sm_start and an abort arbitrated together while busy, at three points of a session
  task tie_case(session_cfg_t cfg, string point, bit abort_by_sm);
    longint request;
    longint tie;
    bit [31:0] value;
    bit slverr;
    program_cfg(cfg);
    write(ADDR_IRQ_STATUS, 32'h7F);
    start_apb(request);
    wait_until(request + 3);
    case (point)
      "early": tie = sess_b + 6;
      "middle": tie = sess_b + rlb_model_end_cycle() / 2;
      default: tie = sess_e - 2;
    endcase
    note($sformatf("sm_start and %s in cycle %0d (%s), arbitrated in %0d", abort_by_sm ?
                   "sm_abort" : "CTRL.ABORT", tie, point, tie + 1));
    sm_start_pulse(tie);
    if (abort_by_sm) begin
      sm_abort_pulse(tie);
      wait_until(tie + 1);
    end else begin
      apb_write(ADDR_CTRL, 32'h2, 4'hF, tie, slverr);
    end
    read(ADDR_STATUS, value, tie + 4);
    require_status(value, status_bits(1, 0, 1, 0, 0, 0, 1), {point, " tie"});
    read(ADDR_IRQ_STATUS, value);
    require_irq(value, irq_bits(1, 1, 1, 0, 1), {point, " tie"});
    require_done(tie + 2, 0, {point, " tie"});
    if (sess_r != request || !sess_aborted) fail({point, " tie: the abort did not act"});
  endtask

  task test_sm_abort_tie();
    session_cfg_t cfg;
    string points[$];
    points = '{"early", "middle", "last"};
    claim_cfg(cfg);
    start_monitor();
    foreach (points[n]) begin
      tie_case(cfg, points[n], 0);
      tie_case(cfg, points[n], 1);
    end

    note("a session after the ties passes");
    run_session(cfg, 1);
    require_result(1, "session after the ties");
  endtask

  // CTRL.ABORT into a session that sm_start started, at a point given by its request offset
  task sm_session_abort_case(session_cfg_t cfg, string point);
    longint request;
    longint abort_cycle;
    bit [31:0] value;
    bit slverr;
    bit refused = cfg.settle == 0;
    program_cfg(cfg);
    write(ADDR_IRQ_STATUS, 32'h7F);
    request = vif.cycle + 4;
    sm_start_pulse(request);
    case (point)
      "R + 2": abort_cycle = request + 1;
      "R + 3": abort_cycle = request + 2;
      default: begin
        wait_until(request + 3);
        if (point == "E - 1") abort_cycle = sess_e - 2;
        else abort_cycle = sess_b + rlb_model_end_cycle() / 3;
      end
    endcase
    note($sformatf("sm_start in %0d with SETTLE %0d, CTRL.ABORT arbitrated in %s = %0d", request,
                   cfg.settle, point, abort_cycle + 1));
    apb_write(ADDR_CTRL, 32'h2, 4'hF, abort_cycle, slverr);
    if (slverr) fail("CTRL.ABORT refused");
    read(ADDR_STATUS, value);
    if (refused && point == "R + 3") begin
      require_status(value, status_bits(1, 0, 1, 1, 1, 0, 0), {point, " abort of a refusal"});
      read(ADDR_CFG_ERROR, value);
      if (value != 32'h4) fail($sformatf("CFG_ERROR 0x%03h, expected 0x004", value));
      read(ADDR_IRQ_STATUS, value);
      require_irq(value, irq_bits(1, 1, 1, 1, 0), {point, " abort of a refusal"});
    end else begin
      require_status(value, status_bits(1, 0, 1, 0, 1, 0, 0), {point, " abort"});
      read(ADDR_CFG_ERROR, value);
      if (value != 0) fail($sformatf("CFG_ERROR 0x%03h, expected 0", value));
      read(ADDR_IRQ_STATUS, value);
      require_irq(value, irq_bits(1, 1, 1, 0, 0), {point, " abort"});
    end
    require_done(abort_cycle + 2, 0, {point, " abort of an sm session"});
  endtask

  task test_sm_session_abort();
    session_cfg_t cfg;
    session_cfg_t bad;
    string points[$];
    points = '{"middle", "E - 1", "R + 2", "R + 3"};
    claim_cfg(cfg);
    start_monitor();
    foreach (points[n]) sm_session_abort_case(cfg, points[n]);

    note("aborts of a start that the check refuses");
    bad = cfg;
    bad.settle = 0;
    sm_session_abort_case(bad, "R + 2");
    sm_session_abort_case(bad, "R + 3");

    note("a session after the aborts passes");
    run_session(cfg, 1);
    require_result(1, "session after the aborts");
  endtask

  // Place an abort request from either source, and at times an sm_start in the same cycle
  function void place_abort(longint at_cycle, bit by_sm, bit tie);
    abort_requests.push_back(at_cycle);
    if (by_sm) sm_abort_pulse(at_cycle);
    else queue_write(ADDR_CTRL, 32'h2, at_cycle);
    if (tie) place_sm_start(at_cycle);
  endfunction

  // Pulse sm_start for one cycle, unless a pulse next to it would merge with it
  function void place_sm_start(longint at_cycle);
    if (sm_start_at.exists(at_cycle - 1) || sm_start_at.exists(at_cycle + 1)) return;
    sm_start_pulse(at_cycle);
    sm_requests.push_back(at_cycle);
  endfunction

  // Random sm_start and abort requests over one session, with the safety manager's view
  task claim_case(session_cfg_t cfg, int length, int index);
    longint request;
    longint end_cycle;
    longint last_request;
    bit by_sm = $urandom_range(2) != 0;
    bit refused = $urandom_range(5) == 0;
    bit matched = $urandom_range(3) != 0;
    bit tie = $urandom_range(2) == 0;
    int abort_kind = int'($urandom_range(7));
    int extra = ($urandom_range(1) != 0) ? 0 : int'($urandom_range(2, 1));
    int flip = int'($urandom_range(build.misr_width - 1));
    string kinds[8] = '{"none", "R + 2", "R + 3", "mid-session", "E - 1", "E", "none", "none"};
    string source = "APB";
    string golden = "equal to";
    string refusal = "";
    string with_tie = "";

    // Set the golden and SETTLE of this case
    if (!matched) cfg.golden[flip] = !cfg.golden[flip];
    if (refused) cfg.settle = 0;
    if (refused && abort_kind >= 3) abort_kind = 0;
    if (by_sm) source = "sm_start";
    if (!matched) golden = "one bit off";
    if (refused) refusal = ", refused";
    if (tie && abort_kind > 0 && abort_kind < 6) with_tie = " with an sm_start";
    program_cfg(cfg);
    sm_requests.delete();
    abort_requests.delete();
    request = vif.cycle + 4;
    end_cycle = request + 4 + longint'(length);
    last_request = refused ? request + 3 : end_cycle - 1;
    note($sformatf("case %0d: %s start in %0d%s, golden %s the signature, abort %s%s, %0d more sm_start",
                   index, source, request, refusal, golden, kinds[abort_kind], with_tie, extra));

    // Start, and an abort arbitrated in R + 2 or R + 3 from the other source
    if (by_sm) begin
      sm_start_pulse(request);
      sm_requests.push_back(request);
    end else begin
      queue_write(ADDR_CTRL, 32'h1, request);
    end
    if (abort_kind == 1 || abort_kind == 2) place_abort(request + longint'(abort_kind), !by_sm, tie);

    // Place the later aborts once E is known, and the other sm_start pulses
    wait_until(request + 3);
    case (abort_kind)
      3: place_abort(request + 8 + longint'($urandom_range(length - 8)), $urandom_range(1) != 0, tie);
      4: place_abort(end_cycle - 2, $urandom_range(1) != 0, tie);
      5: place_abort(end_cycle - 1, $urandom_range(1) != 0, tie);
      default: ;
    endcase
    for (int n = 0; n < extra; n++) begin
      longint span = last_request - vif.cycle - 2;
      if (span < 0) break;
      place_sm_start(vif.cycle + 2 + longint'($urandom_range(int'(span))));
    end

    // Wait until every session of the case has ended
    wait_until(last_request + 2);
    while (busy(vif.cycle) || (sess_valid && !session_over())) begin
      @(posedge vif.clk);
      #1;
    end
    wait_cycles(3);
    check_claims(length, matched);
    read_results();
    write(ADDR_IRQ_STATUS, 32'h7F);
  endtask

  // Every sm_start rise gets a rise of done from its R + 2 on, within one session, and that done
  // shows pass only when its own session ran to E with a matching golden and no missed sm_start
  function void check_claims(int length, bit matched);
    foreach (sm_requests[n]) begin
      longint own = sm_requests[n];
      longint own_end = own + 4 + longint'(length);
      bit started = active_rise_at.exists(own + 4);
      bit aborted = 0;
      bit missed = 0;
      longint abort_end = -1;
      bit want_pass;
      string what;
      int answer = first_done(own + 2);
      foreach (abort_requests[a]) begin
        longint arbitrated = abort_requests[a] + 1;
        if (started && arbitrated >= own + 2 && arbitrated <= own_end - 1 && !aborted) begin
          aborted = 1;
          abort_end = abort_requests[a] + 2;
        end
      end
      foreach (sm_requests[m]) begin
        longint arbitrated = sm_requests[m] + 1;
        if (m != n && arbitrated >= own + 2 && arbitrated <= own_end - 1) missed = 1;
      end
      want_pass = started && !aborted && !missed && matched;
      if (answer < 0 || done_rises[answer] > own_end + 2) begin
        fail($sformatf("sm_start in %0d has no rise of done by cycle %0d", own, own_end + 2));
      end
      if (!started) what = "started no session";
      else if (aborted) what = "started a session that was aborted";
      else if (missed) what = "started a session that missed an sm_start";
      else what = "started a session that ran to its end";
      note($sformatf("safety manager: sm_start in %0d %s, answered in %0d with pass %0d fail %0d",
                     own, what, done_rises[answer], done_pass[answer], done_fail[answer]));
      if (started && !aborted && done_rises[answer] != own_end) begin
        fail($sformatf("sm_start in %0d: done rose in %0d, its session ends in %0d", own,
                       done_rises[answer], own_end));
      end
      if (aborted && done_rises[answer] != abort_end) begin
        fail($sformatf("sm_start in %0d: done rose in %0d, its abort ends the session in %0d",
                       own, done_rises[answer], abort_end));
      end
      if (done_pass[answer] != want_pass || done_fail[answer] == want_pass) begin
        fail($sformatf("sm_start in %0d: done shows pass %0d fail %0d, expected %s", own,
                       done_pass[answer], done_fail[answer], result_word(want_pass)));
      end
    end
  endfunction

  task test_sm_claim_random();
    session_cfg_t cfg;
    int cases = 16;
    int length;
    void'($value$plusargs("cases=%d", cases));
    claim_cfg(cfg);
    length = int'(rlb_model_end_cycle());
    start_monitor();
    write(ADDR_IRQ_ENABLE, 32'h7F);
    for (int n = 0; n < cases; n++) claim_case(cfg, length, n);
  endtask

  virtual task run_more(string test, output bit found);
    super.run_more(test, found);
    if (found) return;
    found = 1;
    case (test)
      "sm_missed_abort": test_sm_missed_abort();
      "sm_abort_tie": test_sm_abort_tie();
      "sm_session_abort": test_sm_session_abort();
      "sm_claim_random": test_sm_claim_random();
      default: found = 0;
    endcase
  endtask
endclass
