// Warm-up lead limits at the top level

class rlb_tb_review_tests extends rlb_tb_plan_tests;

  function new(virtual rlb_tb_if bus, build_t params);
    super.new(bus, params);
  endfunction

  // Run one deterministic session and check its timing against the specification
  task lead_case(session_cfg_t cfg, int warmup, string what);
    det_run(cfg, warmup);
    if (!sess_accepted) fail({what, ": the start was refused"});
    check_det_timing(cfg, warmup, what);
  endtask

  // Check the shift phases, the sync lead and every period
  function void check_det_timing(session_cfg_t cfg, int warmup, string what);
    int n = cfg.shift_div + 1;
    int budget = cfg.shift_length * n + cfg.settle + capture_length(cfg) + 4;
    int sync_lead = (warmup + 1) * n + 4;
    int lead = cfg.settle + capture_length(cfg) + n - warmup * n;
    note($sformatf("%s: lead SETTLE + C + N - W*N = %0d", what, lead));
    if (first_pulses.size() != cfg.pattern_count + 1) begin
      fail($sformatf("%s: saw %0d shift phases, expected %0d", what, first_pulses.size(),
                     cfg.pattern_count + 1));
      return;
    end
    if (first_pulses[0] - det_sync != longint'(sync_lead)) begin
      fail($sformatf("%s: first pulse %0d cycles after the sync event, expected %0d", what,
                     first_pulses[0] - det_sync, sync_lead));
    end
    for (int p = 1; p < first_pulses.size(); p++) begin
      longint measured = first_pulses[p] - first_pulses[p-1];
      $display("PERIOD n=%0d mode=deterministic W=%0d lead=%0d measured=%0d budget=%0d", n,
               warmup, lead, measured, budget);
      if (measured != longint'(budget)) begin
        fail($sformatf("%s: period %0d, expected L*N + SETTLE + C + 4 = %0d", what, measured,
                       budget));
      end
    end
  endfunction

  // Largest and smallest lead at N = 8 and SETTLE = 255, after an LBIST session
  task test_det_lead_limits();
    session_cfg_t cfg = default_cfg();
    session_cfg_t lbist = default_cfg();
    int widest = 1 + (255 + 1) / 8;
    bit [31:0] all_domains = 32'(domain_mask());

    note("LBIST session at N = 1 and SETTLE = 1 before every deterministic case");
    lbist.settle = 1;
    lbist.pattern_count = 1;
    run_session(lbist);
    if (!sess_accepted) fail("the LBIST session before the deterministic cases was refused");

    // Set one domain, one pulse, N = 8 and SETTLE = 255
    cfg.mode = 1;
    cfg.shift_div = 7;
    cfg.settle = 255;
    cfg.pattern_count = 2;
    cfg.domain_en = 1;
    cfg.pulses = 0;
    cfg.stagger = 1;
    cfg.gap = 0;
    if (widest > build.decomp_width) widest = build.decomp_width;
    lead_case(cfg, widest, "largest W at C = 1, one domain");

    note("one more warm-up step does not fit");
    run_session(lbist);
    det_refused(cfg, widest + 1, 32'h200, "W one above the fit at C = 1");

    // Use the longest window of the build
    cfg.domain_en = int'(all_domains);
    cfg.pulses = 3;
    cfg.gap = 15;
    widest = 1 + (255 + capture_length(cfg)) / 8;
    if (widest > build.decomp_width) widest = build.decomp_width;
    run_session(lbist);
    lead_case(cfg, widest, "largest W at the longest window");
    lead_case(cfg, 0, "W = 0 at the longest window, the largest lead");
  endtask

  // LBIST session from sm_start, staging write in R + 1, abort from R + 1 to B, then a
  // deterministic start with the new N as early as the APB port allows after Q + 1
  task test_det_abort_switch();
    session_cfg_t cfg = default_cfg();
    int warmup = 5;
    longint request;
    longint restart;
    bit slverr;
    bit [31:0] session_word;

    // Share SETTLE, C and W, and switch MODE and N in R + 1
    cfg.settle = 40;
    cfg.pulses = 0;
    cfg.stagger = 0;
    cfg.pattern_count = 1;
    write(ADDR_WARMUP, 32'(warmup));
    session_word = 32'd1 | (32'd7 << 16);
    for (int offset = 1; offset <= 5; offset++) begin
      cfg.mode = 0;
      cfg.shift_div = 0;
      program_cfg(cfg);
      request = vif.cycle + 4;
      restart = request + longint'(offset) + 1;
      if (restart < request + 4) restart = request + 4;
      note($sformatf("sm_start in %0d, SESSION_CFG write in R + 1, sm_abort in R + %0d, APB start in Q + %0d",
                     request, offset, restart - request - longint'(offset)));
      sm_start_pulse(request);
      sm_abort_pulse(request + longint'(offset));
      apb_write(ADDR_SESSION_CFG, session_word, 4'hF, request + 1, slverr);
      if (slverr) fail("staging write in R + 1 refused");

      // Arm the tester for the deterministic session
      cfg.mode = 1;
      cfg.shift_div = 7;
      det_warmup_used = warmup;
      pad_armed = 1;
      pad_reuse = 0;
      plan_sync(restart, 20);
      apb_write(ADDR_CTRL, 32'h1, 4'hF, restart, slverr);
      wait_until(restart + 3);
      if (sess_r != restart) fail("the APB start after the abort was not served");
      wait_session_end();
      read_results();
      pad_armed = 0;
      if (!sess_accepted) fail("the deterministic start after the abort was refused");
      check_det_timing(cfg, warmup, $sformatf("abort in R + %0d", offset));
    end

    // Abort a deterministic start in each cycle from R + 1 to B
    program_cfg(cfg);
    for (int offset = 1; offset <= 4; offset++) begin
      request = vif.cycle + 4;
      note($sformatf("deterministic APB start in %0d, sm_abort in R + %0d", request, offset));
      det_warmup_used = warmup;
      pad_armed = 1;
      pad_reuse = 0;
      plan_sync(request, 20);
      sm_abort_pulse(request + longint'(offset));
      apb_write(ADDR_CTRL, 32'h1, 4'hF, request, slverr);
      wait_session_end();
      pad_armed = 0;
      if (sess_r != request || !sess_aborted) fail("the deterministic start was not aborted");
      read_results();
    end
    note("a whole deterministic session after the early aborts");
    lead_case(cfg, warmup, "after the early aborts");
  endtask

  virtual task run_more(string test, output bit found);
    super.run_more(test, found);
    if (found) return;
    found = 1;
    case (test)
      "det_lead_limits": test_det_lead_limits();
      "det_abort_switch": test_det_abort_switch();
      default: found = 0;
    endcase
  endtask
endclass
