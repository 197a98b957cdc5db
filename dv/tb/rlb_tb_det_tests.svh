// Deterministic-mode and request-rule tests at the top level

class rlb_tb_det_tests extends rlb_tb_mask_tests;
  int det_warmup_used;

  function new(virtual rlb_tb_if bus, build_t params);
    super.new(bus, params);
  endfunction

  // Capture window length C of a configuration
  function int capture_length(session_cfg_t cfg);
    int enabled = $countones(cfg.domain_en & int'(domain_mask()));
    if (cfg.stagger == 0) return cfg.pulses + 1;
    return enabled * (cfg.pulses + 1) + (enabled - 1) * cfg.gap;
  endfunction

  function int encoder_warmup(int length);
    return rlb_model_warmup_rule(build.decomp_width, build.num_channels, length);
  endfunction

  // Raise SETTLE until the warm-up fits, or lower W where SETTLE cannot reach
  function void fit_warmup(ref session_cfg_t cfg, ref int warmup);
    int n = cfg.shift_div + 1;
    int need = (warmup - 1) * n - capture_length(cfg);
    if (need > 255) begin
      warmup = (255 + capture_length(cfg)) / n + 1;
      need = (warmup - 1) * n - capture_length(cfg);
    end
    if (cfg.settle < need) cfg.settle = need;
  endfunction

  function session_cfg_t det_random_cfg(output int warmup);
    session_cfg_t cfg = random_cfg();
    cfg.mode = 1;
    cfg.pattern_count = (cfg.shift_div > 3) ? 1 : int'($urandom_range(3, 1));
    warmup = encoder_warmup(cfg.shift_length);
    if ($urandom_range(3) == 0) warmup = int'($urandom_range(build.decomp_width));
    fit_warmup(cfg, warmup);
    return cfg;
  endfunction

  function string describe_det(session_cfg_t cfg, int warmup);
    return $sformatf("MODE=%0d W=%0d C=%0d %s", cfg.mode, warmup, capture_length(cfg),
                     describe(cfg));
  endfunction

  // Tester: chan_in[0] high, then low, then raised a random number of cycles after the start
  function void plan_sync(longint request, int max_delay, bit decoy = 0);
    longint now = vif.cycle;
    pad_sync_at = request + 5 + longint'($urandom_range(max_delay));
    pad_low_from = now + longint'($urandom_range(int'(pad_sync_at - 1 - now)));
    pad_high_until = pad_low_from - 1;
    pad_decoy_at = -1;

    // A rise in B itself is not the sync event
    if (decoy) begin
      pad_low_from = now;
      pad_high_until = now - 1;
      pad_decoy_at = request + 4;
      if (pad_sync_at < pad_decoy_at + 2) pad_sync_at = pad_decoy_at + 2;
    end
    note($sformatf("tester holds chan_in[0] high to %0d, low from %0d, raises it in %0d%s",
                   pad_high_until, pad_low_from, pad_sync_at,
                   decoy ? $sformatf(" after a one-cycle pulse in B = %0d", pad_decoy_at) : ""));
  endfunction

  // Program, start by APB after random waits and plan the tester's sync
  task det_start(session_cfg_t cfg, int warmup, bit reuse, int max_delay,
                 output longint request, input bit decoy = 0);
    note($sformatf("deterministic session: %s", describe_det(cfg, warmup)));
    program_cfg(cfg);
    write(ADDR_WARMUP, 32'(warmup));
    det_warmup_used = warmup;
    pad_armed = 1;
    pad_reuse = reuse;
    start_apb(request);
    plan_sync(request, max_delay, decoy);
  endtask

  task det_run(session_cfg_t cfg, int warmup, bit reuse = 0, int max_delay = 40,
               bit decoy = 0, bit live_reads = 0);
    longint request;
    bit [31:0] value;
    det_start(cfg, warmup, reuse, max_delay, request, decoy);

    // Read the signature and status while the session runs
    while (live_reads && !session_over()) begin
      read(ADDR_SIG_LO, value);
      read(ADDR_SIG_HI, value);
      if ($urandom_range(2) == 0) read(ADDR_STATUS, value);
      wait_cycles(int'($urandom_range(60)));
    end
    wait_session_end();
    read_results();
    pad_armed = 0;
    note($sformatf("signature read 0x%016h, %0d care bits and %0d channel samples so far",
                   read_signature, care_bits_checked, det_samples));
  endtask

  // Random deterministic sessions, then a rerun of the last one against its signature
  task test_det_session();
    int count = 4;
    session_cfg_t cfg;
    int warmup;
    apb_max_idle = 12;
    void'($value$plusargs("sessions=%d", count));
    for (int n = 0; n < count; n++) begin
      cfg = det_random_cfg(warmup);

      // Sync in B + 1 first, then after a pulse in B, then at random
      case (n)
        0: det_run(cfg, warmup, 0, 0);
        1: det_run(cfg, warmup, 0, 30, 1);
        default: det_run(cfg, warmup, 0, 40, 0, 1);
      endcase
      if (!sess_accepted) fail("a fitting deterministic configuration was refused");
    end
    note("rerun with the same channel data, another sync delay and the model's signature");
    cfg.golden = final_signature;
    det_run(cfg, warmup, 1, 90);
    require_result(1, "deterministic rerun with the model's signature as golden");
    note($sformatf("%0d cubes encoded, %0d refused by the encoder", cubes_encoded,
                   cubes_refused));
  endtask

  // Per-pattern period at N = 1 and N = 8 and the warm-up fit rule
  task det_period_case(int shift_div, int warmup, bit at_limit);
    session_cfg_t cfg = default_cfg();
    int budget;
    int n = shift_div + 1;
    int lead;
    cfg.mode = 1;
    cfg.shift_div = shift_div;
    cfg.pattern_count = 2;
    cfg.pulses = int'($urandom_range(3));
    cfg.stagger = int'($urandom_range(1));
    cfg.gap = int'($urandom_range(15));
    cfg.domain_en = int'($urandom_range(255, 1)) & int'(domain_mask());
    if (cfg.domain_en == 0) cfg.domain_en = 1;

    // One capture cycle puts the warm-up exactly at the fit limit where SETTLE allows
    if (at_limit) begin
      cfg.pulses = 0;
      cfg.stagger = 0;
    end
    cfg.settle = 1;
    fit_warmup(cfg, warmup);
    if (cfg.settle < 1) cfg.settle = 1;
    det_run(cfg, warmup);
    if (!sess_accepted) fail("fitting deterministic configuration refused");
    budget = cfg.shift_length * n + cfg.settle + capture_length(cfg) + 4;
    if (first_pulses.size() != cfg.pattern_count + 1) begin
      fail($sformatf("saw %0d shift phases, expected %0d", first_pulses.size(),
                     cfg.pattern_count + 1));
    end
    lead = (warmup + 1) * n + 4;
    if (first_pulses[0] - det_sync != longint'(lead)) begin
      fail($sformatf("first shift pulse %0d cycles after the sync event, expected (W + 1)N + 4 = %0d",
                     first_pulses[0] - det_sync, lead));
    end
    for (int p = 1; p < first_pulses.size(); p++) begin
      longint measured = first_pulses[p] - first_pulses[p-1];
      $display("PERIOD n=%0d mode=deterministic W=%0d measured=%0d budget=%0d", n, warmup,
               measured, budget);
      if (measured != longint'(budget)) fail("deterministic per-pattern period differs from L*N+SETTLE+C+4");
    end
  endtask

  task det_refused(session_cfg_t cfg, int warmup, bit [31:0] causes, string what);
    note($sformatf("expect refusal: %s (%s)", what, describe_det(cfg, warmup)));
    write(ADDR_WARMUP, 32'(warmup));
    run_session(cfg);
    if (sess_accepted || sess_cfg_error != causes) begin
      fail($sformatf("%s: model CFG_ERROR 0x%03h, expected exactly 0x%03h", what, sess_cfg_error,
                     causes));
    end
  endtask

  task test_det_period();
    session_cfg_t cfg = default_cfg();
    int rule = encoder_warmup(build.longest_chain);
    cfg.mode = 1;
    cfg.pattern_count = 1;

    note("fitting configurations at N = 1 and N = 8, at the fit limit and at random");
    det_period_case(0, rule, 1);
    det_period_case(0, rule, 0);
    det_period_case(7, rule, 1);
    det_period_case(7, rule, 0);

    note("SETTLE 1, C 1, W 4 at N 1 does not fit");
    cfg.shift_div = 0;
    cfg.settle = 1;
    cfg.pulses = 0;
    cfg.stagger = 0;
    det_refused(cfg, 4, 32'h200, "SETTLE 1, C 1, W 4, N 1");

    note("SETTLE 8, C 2, W 4 at N 8 does not fit");
    cfg.shift_div = 7;
    cfg.settle = 8;
    cfg.pulses = 1;
    det_refused(cfg, 4, 32'h200, "SETTLE 8, C 2, W 4, N 8");

    note("one cycle beyond the limit at N 8");
    cfg.settle = 3 * 8 - 2 - 1;
    det_refused(cfg, 4, 32'h200, "(W - 1)N = SETTLE + C + 1");

    note("W above DECOMP_WIDTH");
    cfg.shift_div = 0;
    cfg.settle = 255;
    cfg.pulses = 3;
    det_refused(cfg, build.decomp_width + 1, 32'h200, "W = DECOMP_WIDTH + 1");
    det_refused(cfg, 127, 32'h200, "W = 127");
    cfg.settle = 0;
    det_refused(cfg, 127, 32'h204, "W = 127 with SETTLE 0");

    note("W = DECOMP_WIDTH at N 1 fits at SETTLE + C = DECOMP_WIDTH - 1");
    cfg.settle = build.decomp_width - 2;
    cfg.pulses = 0;
    cfg.pattern_count = 1;
    det_run(cfg, build.decomp_width);
    if (!sess_accepted) fail("W = DECOMP_WIDTH at the fit limit refused");

    note("WARMUP is ignored in LBIST mode");
    cfg.mode = 0;
    cfg.settle = 1;
    program_cfg(cfg);
    write(ADDR_WARMUP, 32'd127);
    run_session(cfg);
    if (!sess_accepted) fail("LBIST session refused for WARMUP");
  endtask

  // Deterministic mode from sm_start and from APB
  task test_det_sm_start();
    session_cfg_t cfg = default_cfg();
    int warmup = encoder_warmup(build.longest_chain);
    longint request;
    cfg.mode = 1;
    cfg.pattern_count = 1;
    fit_warmup(cfg, warmup);
    program_cfg(cfg);
    write(ADDR_WARMUP, 32'(warmup));

    note("sm_start with MODE 1 is refused with bit 7 alone");
    run_session(cfg, 1);
    if (sess_accepted || sess_cfg_error != 32'h080) begin
      fail($sformatf("MODE 1 under sm_start: CFG_ERROR 0x%03h, expected 0x080", sess_cfg_error));
    end

    note("sm_start with MODE 1 and a warm-up that does not fit gives bits 7 and 9");
    write(ADDR_WARMUP, 32'(build.decomp_width + 1));
    start_sm(request);
    wait_session_end();
    read_results();
    if (sess_accepted || sess_cfg_error != 32'h280) begin
      fail($sformatf("MODE 1, W too large under sm_start: CFG_ERROR 0x%03h, expected 0x280",
                     sess_cfg_error));
    end

    note("the same configuration from APB runs");
    det_run(cfg, warmup);
    if (!sess_accepted) fail("MODE 1 refused from APB");
    cfg.golden = final_signature;
    det_run(cfg, warmup, 1);
    require_result(1, "deterministic session from APB against its signature");

    note("sm_start while a deterministic session waits for the sync event fails it");
    det_start(cfg, warmup, 1, 60, request);
    sm_start_pulse(vif.cycle + 2);
    wait_session_end();
    read_results();
    pad_armed = 0;
    require_result(0, "deterministic session with a missed sm_start");
  endtask

  // Abort while waiting for the sync event, in the warm-up and mid-pattern, then restart
  task det_abort_case(session_cfg_t cfg, int warmup, string point, bit by_sm,
                      bit [63:0] reference_signature);
    longint request;
    longint abort_cycle;
    int n = cfg.shift_div + 1;
    int mid_shift = cfg.shift_length / 2 * n;
    int half_settle = cfg.settle / 2;
    det_start(cfg, warmup, 1, 60, request);
    wait_until(request + 3);
    case (point)
      "sync": begin
        abort_cycle = sess_b + longint'($urandom_range(3)) - longint'(by_sm);
      end
      default: begin
        while (!det_synced) begin
          @(posedge vif.clk);
          #1;
        end
        case (point)
          "warmup0": abort_cycle = det_sync + longint'(warmup * n / 2) + 1;
          "shift": abort_cycle = sess_b + rlb_model_first_pulse(1) + longint'(mid_shift);
          default: abort_cycle = sess_b + rlb_model_last_pulse(1) + 1 + longint'(half_settle);
        endcase
      end
    endcase

    // Place the request where the port can still take it: an sm_abort from this cycle on, an
    // APB decision from the next
    if (abort_cycle < vif.cycle + longint'(!by_sm)) abort_cycle = vif.cycle + longint'(!by_sm);
    if (point == "sync" && pad_sync_at <= abort_cycle + 2) begin
      pad_sync_at = abort_cycle + 3 + longint'($urandom_range(20));
    end
    note($sformatf("abort %s by %s in cycle %0d", point, by_sm ? "sm_abort" : "APB", abort_cycle));
    if (by_sm) begin
      sm_abort_pulse(abort_cycle);
    end else begin
      bit slverr;
      apb_write(ADDR_CTRL, 32'h2, 4'hF, abort_cycle, slverr);
    end
    wait_until(abort_cycle + 5);
    if (!sess_aborted) fail($sformatf("abort %s was not predicted to act", point));
    read_results();
    det_run(cfg, warmup, 1);
    if (read_signature != reference_signature) begin
      fail($sformatf("restart after abort %s: signature 0x%016h, reference 0x%016h", point,
                     read_signature, reference_signature));
    end
    note($sformatf("restart after abort %s gives the reference signature", point));
  endtask

  task test_det_abort();
    session_cfg_t cfg = default_cfg();
    int warmup = encoder_warmup(build.longest_chain);
    bit [63:0] reference_signature;
    string points[$];
    points = '{"sync", "warmup0", "shift", "warmup1"};
    cfg.mode = 1;
    cfg.pattern_count = 2;
    cfg.shift_div = int'($urandom_range(1));
    cfg.pulses = 1;
    cfg.settle = 2;
    cfg.domain_en = int'(domain_mask()) & ~(1 << (build.num_domains - 1));
    fit_warmup(cfg, warmup);
    det_run(cfg, warmup);
    reference_signature = read_signature;
    if (reference_signature != (final_signature & width_mask(build.misr_width))) begin
      fail("reference signature differs from the model");
    end
    foreach (points[p]) det_abort_case(cfg, warmup, points[p], 1'(p % 2), reference_signature);
  endtask

  // A reseed and a new seed per pattern
  task test_det_reseed();
    session_cfg_t cfg = default_cfg();
    int warmup = encoder_warmup(build.longest_chain);
    int count = int'($urandom_range(build.seed_entries, 2));
    cfg.mode = 1;
    cfg.reseed_en = 1;
    cfg.reseed_interval = 1;
    cfg.seed_count = count;
    cfg.pattern_count = 3;
    cfg.prpg_poly = int'($urandom_range(3));
    cfg.misr_poly = int'($urandom_range(3));
    fit_warmup(cfg, warmup);
    note($sformatf("random 64-bit seeds in entries 0 to %0d", count - 1));
    for (int e = 0; e < count; e++) begin
      bit [63:0] value;
      do value = {$urandom, $urandom} & width_mask(build.decomp_width); while (value == 0);
      write_seed(e, value);
    end
    det_run(cfg, warmup);
    if (!sess_accepted) fail("deterministic reseeding refused");

    note("RI 2 over three entries");
    cfg.reseed_interval = 2;
    cfg.seed_count = 3;
    cfg.pattern_count = 4;
    det_run(cfg, warmup);
    cfg.golden = final_signature;
    det_run(cfg, warmup, 1);
    require_result(1, "deterministic reseeding against its signature");

    note("a seed with only its top DECOMP_WIDTH bit set is accepted in deterministic mode");
    write_seed(1, 64'h1 << (build.decomp_width - 1));
    cfg.reseed_interval = 1;
    cfg.seed_count = 2;
    cfg.pattern_count = 2;
    det_run(cfg, warmup);
    if (!sess_accepted) fail("seed with only its top bit set refused in deterministic mode");
  endtask

  // Ring driven to zero in the first warm-up step of every pattern
  task test_det_zero_guard();
    session_cfg_t cfg = default_cfg();
    int warmup = encoder_warmup(build.longest_chain);
    int stage = rlb_model_inj_stage(0);
    int steps;
    bit [31:0] value;
    cfg.mode = 1;
    cfg.pattern_count = 2;
    fit_warmup(cfg, warmup);
    if (stage == 0) fail("channel 0 is injected at stage 0, so a one-hot seed cannot step to zero");
    note($sformatf("seed 0 has stage %0d alone and channel 0 alone is injected at stage %0d in step 1",
                   stage - 1, stage));
    write_seed(0, 64'h1 << (stage - 1));
    steps = warmup + cfg.shift_length;
    pad_words.delete();
    care_mask.delete();
    care_value.delete();
    for (int p = 0; p <= cfg.pattern_count; p++) begin
      for (int n = 1; n <= steps; n++) begin
        int key = p * steps + n - 1;
        pad_words[longint'(key)] = (n == 1) ? 32'h1 : $urandom & 32'(width_mask(build.num_channels));
      end
    end
    det_run(cfg, warmup, 1);
    if (rlb_model_zero_guard() == 0) fail("the model's zero guard did not fire");
    read(ADDR_STATUS, value);
    if (!value[ST_ZERO_GUARD]) fail("STATUS.ZERO_GUARD clear after a zero ring state");
    read(ADDR_IRQ_STATUS, value);
    if (!value[IRQ_ZERO_GUARD]) fail("IRQ_STATUS.ZERO_GUARD clear after a zero ring state");

    note("the next start clears STATUS.ZERO_GUARD");
    write(ADDR_IRQ_STATUS, 32'h3F);
    det_run(cfg, warmup);
    read(ADDR_STATUS, value);
    if (value[ST_ZERO_GUARD]) fail("STATUS.ZERO_GUARD still set after an encoded session");
  endtask

  // Start and abort rules: edge-detected sm_start, idle abort, flags cleared from R + 2
  task test_request_rules();
    session_cfg_t cfg = default_cfg();
    session_cfg_t bad;
    longint request;
    bit [31:0] value;
    bit slverr;
    cfg.pattern_count = 1;
    run_session(cfg);
    cfg.golden = final_signature;
    bad = cfg;
    bad.settle = 0;

    note("sm_start held high for five cycles is one request");
    program_cfg(cfg);
    request = vif.cycle + 3;
    for (longint c = request; c < request + 5; c++) sm_start_pulse(c);
    wait_until(request + 2);
    if (sess_r != request) fail("held sm_start not taken in its first cycle");
    wait_session_end();
    read_results();
    if (starts_ignored != 0) fail("a held sm_start counted as more than one request");
    require_result(1, "session from a held sm_start");

    note("sm_start held across the end of a session is not a second request");
    start_apb(request);
    wait_until(sess_r + 3);
    for (longint c = sess_e - 3; c <= sess_e + 3; c++) sm_start_pulse(c);
    wait_session_end();
    wait_cycles(8);
    read_results();
    require_result(0, "session with an sm_start held into its end");
    if (sess_r != request) fail("an sm_start held past E started a session");

    note("done, pass and fail fall in R + 2, and a refused start raises them again in B");
    run_session(cfg);
    for (int offset = 1; offset <= 4; offset++) begin
      run_session(cfg);
      program_cfg((offset % 2 == 0) ? bad : cfg);
      request = vif.cycle + 4;
      sm_start_pulse(request);
      read(ADDR_STATUS, value, request + longint'(offset));
      if (value[ST_DONE] != (offset < 2 || offset == 4)) begin
        fail($sformatf("STATUS.DONE %0d in R + %0d", value[ST_DONE], offset));
      end
      if (value[ST_SM_SESSION] != (offset >= 2)) begin
        fail($sformatf("STATUS.SM_SESSION %0d in R + %0d", value[ST_SM_SESSION], offset));
      end
      wait_session_end();
      read_results();
    end

    note("CFG_ERROR is cleared in R + 2 of the next start");
    program_cfg(bad);
    run_session(bad);
    program_cfg(cfg);
    request = vif.cycle + 4;
    sm_start_pulse(request);
    read(ADDR_CFG_ERROR, value, request + 2);
    if (value != 0) fail($sformatf("CFG_ERROR 0x%03h in R + 2", value));
    wait_session_end();
    read_results();

    note("ABORTED and IRQ_STATUS.ABORT from Q + 2");
    for (int offset = 1; offset <= 2; offset++) begin
      program_cfg(cfg);
      start_apb(request);
      wait_until(sess_b + 20);
      request = vif.cycle + 3;
      sm_abort_pulse(request);
      read(ADDR_STATUS, value, request + longint'(offset));
      if (value[ST_ABORTED] != (offset == 2) || value[ST_BUSY] != (offset < 2)) begin
        fail($sformatf("STATUS 0x%03h in Q + %0d", value, offset));
      end
      read(ADDR_IRQ_STATUS, value);
      if (!value[IRQ_ABORT]) fail("IRQ_STATUS.ABORT not set after the abort");
      write(ADDR_IRQ_STATUS, 32'h3F);
    end

    note("sm_abort and an APB start in one cycle while idle: the start is served");
    request = vif.cycle + 4;
    sm_abort_pulse(request);
    apb_write(ADDR_CTRL, 32'h1, 4'hF, request, slverr);
    wait_until(request + 3);
    if (sess_r != request || sess_aborted) fail("start with an idle abort was not served");
    wait_session_end();
    read_results();
    require_result(1, "session started beside an idle abort");

    note("sm_abort and sm_start in one cycle while idle: the start is served");
    request = vif.cycle + 4;
    sm_abort_pulse(request);
    sm_start_pulse(request);
    wait_until(request + 3);
    if (sess_r != request || !sess_from_sm) fail("sm_start with an idle abort was not served");
    wait_session_end();
    read_results();

    note("CTRL with START and ABORT while idle: the start is served");
    apb_write(ADDR_CTRL, 32'h3, 4'hF, -1, slverr);
    wait_until(vif.cycle + 2);
    if (sess_aborted || session_over()) fail("CTRL START and ABORT while idle started nothing");
    wait_session_end();
    read_results();
    require_result(1, "session from CTRL START and ABORT while idle");

    note("W1C of DONE in cycle E, the cycle in which the event shows, clears it");
    write(ADDR_IRQ_STATUS, 32'h3F);
    program_cfg(cfg);
    start_apb(request);
    wait_until(sess_r + 3);
    apb_write(ADDR_IRQ_STATUS, 32'h1, 4'hF, sess_e, slverr);
    read(ADDR_IRQ_STATUS, value);
    if (value[IRQ_DONE]) fail("IRQ_STATUS.DONE still set after a W1C in cycle E");

    note("sm_start ignored in R + 2 counts against the session");
    program_cfg(cfg);
    request = vif.cycle + 4;
    sm_start_pulse(request + 1);
    apb_write(ADDR_CTRL, 32'h1, 4'hF, request, slverr);
    wait_session_end();
    read_results();
    require_result(0, "session with an sm_start in R + 2");
  endtask

  virtual task run_more(string test, output bit found);
    super.run_more(test, found);
    if (found) return;
    found = 1;
    case (test)
      "det_session": test_det_session();
      "det_period": test_det_period();
      "det_sm_start": test_det_sm_start();
      "det_abort": test_det_abort();
      "det_reseed": test_det_reseed();
      "det_zero_guard": test_det_zero_guard();
      "request_rules": test_request_rules();
      default: found = 0;
    endcase
  endtask
endclass
