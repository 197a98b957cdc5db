// Streaming-scan top-level tests

// Session configuration of a test, in field values
typedef struct {
  int packet_bits;
  int shift_length;
  int capture_packets;
  int patterns;
  int settle;
  int pulses;
  int mode[MAX_HOSTS];
  int offset[MAX_HOSTS];
  int in_bits[MAX_HOSTS];
  int out_bits[MAX_HOSTS];
} setup_t;

class rlb_ssn_tb_tests extends rlb_ssn_tb_env;
  int seed;
  string build_name = "build";
  int mask_mode = 1;
  valid_e valid_mode = VALID_RANDOM;
  bit [31:0] last_read;

  function new(virtual rlb_ssn_tb_if bus, build_t params);
    super.new(bus, params);
  endfunction

  task main();
    string test;
    if (!$value$plusargs("test=%s", test)) test = "unload_basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("build=%s", build_name));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("max_errors=%d", max_errors));
    verbose = $test$plusargs("verbose");
    name = test;
    process::self().srandom(seed);
    note($sformatf("test %s seed %0d on %s: BW %0d, %0d hosts, NETWORK_LATENCY %0d", test, seed,
                   build_name, build.bus_width, build.num_hosts, latency));
    mdl_setup();
    reset_registers();
    reset_pulse(0, 4);
    fork
      run();
    join_none
    wait_until(6);

    // Let irq follow a random set of events, so that the pin checks see them
    if (test != "registers") write(REG_IRQ_ENABLE, $urandom);

    case (test)
      "registers": test_registers();
      "unload_basic": test_modes("unload");
      "compare_basic": test_modes("compare");
      "mixed_modes": test_modes("mixed");
      "one_host": test_one_host();
      "broadcast_fault": test_broadcast_fault();
      "all_fail": test_all_fail();
      "patterns_one": test_lengths(1, 0);
      "shift_one": test_lengths(0, 1);
      "shift_max": test_shift_max();
      "window_boundary": test_window_boundary();
      "packet_edges": test_packet_edges();
      "slice_edges": test_slice_edges();
      "valid_random": test_valid(VALID_RANDOM);
      "valid_burst": test_valid(VALID_BURST);
      "valid_full": test_valid(VALID_FULL);
      "valid_alternate": test_valid(VALID_ALTERNATE);
      "cfg_refused": test_cfg_refused();
      "overlap_order": test_overlap_order();
      "masked_mismatch": test_masked_mismatch();
      "busy_writes": test_busy_writes();
      "start_busy": test_start_busy();
      "abort_phases": test_abort_phases();
      "abort_sweep": test_abort_sweep();
      "restart_same": test_restart_same();
      "reset_mid": test_reset_mid();
      "reset_apb": test_reset_apb();
      "targets": test_targets();
      "requests_meet": test_requests_meet();
      "random": test_random(6);
      "random_long": test_random(40);
      "reset_phases": test_reset_phases();
      "abort_meet": test_abort_meet();
      "irq_meet": test_irq_meet();
      "busy_edges": test_busy_edges();
      "back_to_back": test_back_to_back();
      "field_extremes": test_field_extremes();
      "broadcast_lanes": test_broadcast_lanes();
      "soak": test_soak(150);
      "soak_long": test_soak(500);
      "cfg_fields": test_cfg_fields(200);
      "apb_stray": test_apb_stray();
      "reads_busy": test_reads_busy();
      "cover_abort_drain": test_cover_abort_drain();
      "cover_reset_drain": test_cover_reset_drain();
      "cover_setup_in_access": test_cover_setup_in_access();
      "stray_in_check": test_stray_in_check();
      "patterns_long": test_patterns_long();
      default: fail($sformatf("unknown test %s", test));
    endcase

    wait_cycles(latency + 8);
    if (errors != 0) begin
      $display("TEST FAILED %s seed %0d: %0d errors", name, seed, errors);
      $fatal(1, "test failed");
    end
    $display("TEST PASSED %s seed %0d: %0d sessions, %0d output words and %0d out bits checked, %0d words with two slice runs, %0d cycles",
             name, seed, sessions_run, out_words_checked, out_bits_replaced, two_run_words, vif.cycle);
    $finish;
  endtask

  // Configuration helpers
  function setup_t empty_setup();
    setup_t u;
    u.packet_bits = build.bus_width;
    u.shift_length = 4;
    u.capture_packets = 0;
    u.patterns = 2;
    u.settle = 2;
    u.pulses = 1;
    for (int h = 0; h < MAX_HOSTS; h++) begin
      u.mode[h] = MODE_OFF;
      u.offset[h] = 0;
      u.in_bits[h] = 1;
      u.out_bits[h] = 1;
    end
    return u;
  endfunction

  function int slice_of(setup_t u, int h);
    if (u.mode[h] == MODE_COMPARE) return u.in_bits[h] + 2 * u.out_bits[h];
    return (u.in_bits[h] > u.out_bits[h]) ? u.in_bits[h] : u.out_bits[h];
  endfunction

  // Smallest CAPTURE_PACKETS that covers the capture window
  function int min_capture_packets(setup_t u);
    int window = capture_window(u.settle, u.pulses);
    int need = (window * build.bus_width + u.packet_bits - 1) / u.packet_bits - 1;
    return (need < 0) ? 0 : need;
  endfunction

  // Place the given hosts side by side from a random start and size the packet
  function void place(ref setup_t u, input int spare);
    int at = $urandom_range(spare);
    for (int h = 0; h < build.num_hosts; h++) begin
      if (u.mode[h] == MODE_OFF) continue;
      u.offset[h] = at;
      at += slice_of(u, h) + int'($urandom_range(spare));
    end
    if (u.packet_bits < at) u.packet_bits = at;
    if (u.packet_bits < build.bus_width) u.packet_bits = build.bus_width;
  endfunction

  // Random host mode and lanes
  function void random_host(ref setup_t u, input int h, input int mode);
    u.mode[h] = mode;
    u.in_bits[h] = $urandom_range(build.in_lanes[h], 1);
    u.out_bits[h] = $urandom_range(build.out_lanes[h], 1);
  endfunction

  // Write every configuration register, in random order
  task configure(setup_t u);
    bit [15:0] addrs[$];
    bit [31:0] values[$];
    addrs = '{REG_PACKET_BITS, REG_SHIFT_LENGTH, REG_CAPTURE_PACKETS, REG_PATTERNS, REG_CAPTURE};
    values = '{32'(u.packet_bits), 32'(u.shift_length), 32'(u.capture_packets), 32'(u.patterns),
               32'(u.settle) | (32'(u.pulses) << 8)};
    for (int h = 0; h < build.num_hosts; h++) begin
      addrs.push_back(REG_HOST_BASE + 16'(16 * h) + REG_HOST_CFG);
      values.push_back(32'(u.mode[h]) | (32'(u.in_bits[h]) << 8) | (32'(u.out_bits[h]) << 16));
      addrs.push_back(REG_HOST_BASE + 16'(16 * h) + REG_HOST_OFFSET);
      values.push_back(32'(u.offset[h]));
    end
    while (addrs.size() > 0) begin
      int i = $urandom_range(addrs.size() - 1);
      write(addrs[i], values[i]);
      addrs.delete(i);
      values.delete(i);
    end
  endtask

  // Chain lengths of every core, at most SHIFT_LENGTH so that a load sets every flop
  function void size_cores(int shift_length, bit random_lengths);
    for (int h = 0; h < build.num_hosts; h++) begin
      int chains = (build.in_lanes[h] > build.out_lanes[h]) ? build.in_lanes[h] : build.out_lanes[h];
      for (int i = 0; i < chains; i++) begin
        int length = random_lengths ? $urandom_range(shift_length, 1) : shift_length;
        if (ssm_core_length(h, i, length) != 0) fail("model refused a chain length");
      end
      ssm_core_fill(h, $urandom);
    end
  endfunction

  // Write CTRL with START and wait until the request is decided
  task start(output longint r);
    bit slverr;
    apb_write(REG_CTRL, 32'h1 << CTRL_START, 4'hF, -1, slverr, r);
  endtask

  // Wait until the current session has ended, drained or been refused, and the
  // words it changed have left the network
  task wait_session();
    longint limit = vif.cycle + 4000000;
    while (1) begin
      if (sess != null && sess.cut_at < 0) begin
        if (sess.q >= 0) begin
          if (vif.cycle > sess.q + 2 + latency) break;
        end else if (sess.refused && vif.cycle > sess.k + 1) break;
        if (sess.e >= 0 && vif.cycle > sess.e + latency + 1 && sess.words_sent == sess.total_words) break;
      end else if (sess == null || sess.cut_at >= 0) break;
      if (vif.cycle > limit) fail("session did not end");
      wait_cycles(1);
    end
  endtask

  // Check the counts of a session that ran to its end
  function void check_counts(session_rec s);
    longint shifts = longint'(s.patterns + 1) * s.shift_length;
    if (s.refused || s.q >= 0 || s.cut_at >= 0) return;
    for (int h = 0; h < build.num_hosts; h++) begin
      if (!active(s, h)) continue;
      if (s.host[h].shifts_seen != shifts) begin
        error($sformatf("host %0d shifted %0d times, expected %0d", h, s.host[h].shifts_seen, shifts));
      end
    end
    if (s.words_sent != s.total_words) error("stream not fully sent");
  endfunction

  // Read back every register and a few unmapped addresses, each checked against the mirror
  task read_all();
    bit [31:0] data;
    bit [15:0] addrs[$] = '{REG_ID, REG_BUILD, REG_LATENCY, REG_CTRL, REG_STATUS, REG_CFG_ERROR,
                            REG_PROGRESS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_PACKET_BITS,
                            REG_SHIFT_LENGTH, REG_CAPTURE_PACKETS, REG_PATTERNS, REG_CAPTURE};
    for (int h = 0; h < build.num_hosts; h++) begin
      for (int k = 0; k < 16; k += 4) addrs.push_back(REG_HOST_BASE + 16'(16 * h + k));
      for (int k = 0; k < 32; k += 4) addrs.push_back(REG_RESULT_BASE + 16'(32 * h + k));
    end
    addrs.push_back(16'h00C);
    addrs.push_back(16'h03C);
    addrs.push_back(REG_HOST_BASE + 16'(16 * build.num_hosts));
    addrs.push_back(REG_RESULT_BASE + 16'(32 * build.num_hosts));
    addrs.push_back(16'hFFFC);
    foreach (addrs[i]) read(addrs[i], data);
  endtask

  // Run one session with the staged configuration and read everything back
  task session(int stream_seed = -1, bit read_back = 1);
    longint r;
    next_stream = make_stream((stream_seed < 0) ? int'($urandom) : stream_seed, mask_mode,
                              valid_mode);
    start(r);
    wait_session();
    check_counts(sess);
    report_session(sess);
    if (read_back) read_all();
  endtask

  function void report_session(session_rec s);
    string text = "";
    if (s == null) return;
    for (int h = 0; h < build.num_hosts; h++) begin
      if (!active(s, h)) continue;
      text = {text, $sformatf(" host %0d %s shifts %0d fails %0d;", h,
                              (s.host[h].mode == MODE_UNLOAD) ? "unload" : "compare",
                              s.host[h].shifts_seen, s.host[h].fail_count)};
    end
    note($sformatf("session R=%0d %s:%s", s.r, s.refused ? "refused" : (s.q >= 0 ? "aborted" :
                   (st_fail ? "fail" : "pass")), text));
  endfunction


  task test_registers();
    bit [31:0] data;
    bit slverr;
    longint d;
    read_all();

    // Writes to every staging register with random strobes, then back
    for (int n = 0; n < 40; n++) begin
      bit [15:0] addrs[$] = '{REG_PACKET_BITS, REG_SHIFT_LENGTH, REG_CAPTURE_PACKETS, REG_PATTERNS,
                              REG_CAPTURE, REG_IRQ_ENABLE, REG_ID, REG_BUILD, REG_STATUS,
                              REG_PROGRESS, REG_LATENCY};
      int h = $urandom_range(build.num_hosts - 1);
      addrs.push_back(REG_HOST_BASE + 16'(16 * h) + 16'(4 * $urandom_range(3)));
      addrs.push_back(REG_RESULT_BASE + 16'(32 * h) + 16'(4 * $urandom_range(7)));
      apb_write(addrs[$urandom_range(addrs.size() - 1)], $urandom, 4'($urandom), -1, slverr, d);
    end
    read_all();

    // Unmapped and out-of-range host addresses
    apb_write(REG_HOST_BASE + 16'(16 * build.num_hosts), $urandom, 4'hF, -1, slverr, d);
    apb_write(16'h0FF0, $urandom, 4'hF, -1, slverr, d);
    read(16'h0FF0, data);

    // Interrupt status clears by W1C
    write(REG_IRQ_STATUS, '1);
    read_all();
  endtask

  // Sessions in unload, compare and mixed modes
  task test_modes(string kind);
    for (int n = 0; n < 3; n++) begin
      setup_t u = empty_setup();
      for (int h = 0; h < build.num_hosts; h++) begin
        int mode = (kind == "unload") ? MODE_UNLOAD : (kind == "compare") ? MODE_COMPARE :
            ((h % 2 == n % 2) ? MODE_UNLOAD : MODE_COMPARE);
        random_host(u, h, mode);
      end
      u.shift_length = $urandom_range(6, 2);
      u.patterns = $urandom_range(3, 1);
      u.settle = $urandom_range(3, 1);
      u.pulses = $urandom_range(4, 1);
      u.packet_bits = 0;
      place(u, 3);
      u.capture_packets = min_capture_packets(u) + $urandom_range(1);
      size_cores(u.shift_length, n == 2);
      configure(u);
      session();
    end
  endtask

  task test_one_host();
    for (int keep = 0; keep < build.num_hosts; keep++) begin
      setup_t u = empty_setup();
      random_host(u, keep, (keep % 2 == 0) ? MODE_COMPARE : MODE_UNLOAD);
      u.shift_length = 3;
      u.patterns = 2;
      u.packet_bits = 0;
      place(u, 5);
      u.capture_packets = min_capture_packets(u);
      size_cores(u.shift_length, 0);
      configure(u);
      session();
    end
  endtask

  // Identical compare-mode cores on one slice, one of them with a stuck flop. Cores are
  // identical only where their lanes are, so the hosts with the most common lanes share it.
  task test_broadcast_fault();
    setup_t u = empty_setup();
    int group[$];
    int bad;
    for (int h = 0; h < build.num_hosts; h++) begin
      int same[$];
      for (int g = 0; g < build.num_hosts; g++) begin
        if (build.in_lanes[g] == build.in_lanes[h] && build.out_lanes[g] == build.out_lanes[h]) begin
          same.push_back(g);
        end
      end
      if (same.size() > group.size()) group = same;
    end
    if (group.size() < 2) fail("the build has no two hosts with the same lanes");
    bad = group[$urandom_range(group.size() - 1)];
    foreach (group[i]) begin
      int h = group[i];
      u.mode[h] = MODE_COMPARE;
      u.in_bits[h] = build.in_lanes[h];
      u.out_bits[h] = build.out_lanes[h];
      u.offset[h] = 1;
    end
    u.packet_bits = 1 + slice_of(u, group[0]) + 2;
    if (u.packet_bits < build.bus_width) u.packet_bits = build.bus_width;
    u.shift_length = 5;
    u.patterns = 4;
    u.capture_packets = min_capture_packets(u);
    mask_mode = 0;
    note($sformatf("%0d hosts share the slice [1, %0d)", group.size(), 1 + slice_of(u, group[0])));

    // Same chains and contents in every core
    foreach (group[i]) begin
      int h = group[i];
      int chains = (build.in_lanes[h] > build.out_lanes[h]) ? build.in_lanes[h] : build.out_lanes[h];
      for (int lane_index = 0; lane_index < chains; lane_index++) begin
        void'(ssm_core_length(h, lane_index, u.shift_length));
      end
      ssm_core_fill(h, 32'h1234);
    end
    configure(u);
    session();
    if (!st_pass) error("broadcast session without a fault did not pass");

    // The same again with a stuck flop on both sides of one core
    foreach (group[i]) ssm_core_fill(group[i], 32'h1234);
    if (ssm_core_stuck(bad, SSM_SIDE_DUT, 0, 2, 1) != 0 ||
        ssm_core_stuck(bad, SSM_SIDE_MODEL, 0, 2, 1) != 0) begin
      fail("model refused the stuck fault");
    end
    note($sformatf("stuck-at-1 on host %0d lane 0 flop 2", bad));
    session();
    foreach (group[i]) begin
      int h = group[i];
      if ((sess.host[h].failed != 0) != (h == bad)) begin
        error($sformatf("host %0d fail flag %0d", h, sess.host[h].failed));
      end
    end
    if (!st_fail) error("broadcast session with a stuck flop did not fail");
    void'(ssm_core_stuck(bad, SSM_SIDE_DUT, 0, 0, -1));
    void'(ssm_core_stuck(bad, SSM_SIDE_MODEL, 0, 0, -1));
  endtask

  // Every compare of every host fails, so FAIL_COUNT rises at every compare
  task test_all_fail();
    setup_t u = empty_setup();
    longint r;
    for (int h = 0; h < build.num_hosts; h++) random_host(u, h, MODE_COMPARE);
    u.shift_length = 7;
    u.patterns = 6;
    u.packet_bits = 0;
    place(u, 1);
    u.capture_packets = min_capture_packets(u);
    mask_mode = 0;
    size_cores(u.shift_length, 0);
    configure(u);
    next_stream = make_stream($urandom, mask_mode, valid_mode);
    for (int h = 0; h < build.num_hosts; h++) begin
      for (longint k = u.shift_length; k < (u.patterns + 1) * u.shift_length; k++) begin
        flip_expected(next_stream, h, k, $urandom_range(u.out_bits[h] - 1));
      end
    end
    start(r);
    wait_session();
    check_counts(sess);
    for (int h = 0; h < build.num_hosts; h++) begin
      if (sess.host[h].fail_count != u.patterns * u.shift_length) begin
        error($sformatf("host %0d counted %0d failing compares of %0d", h, sess.host[h].fail_count,
                        u.patterns * u.shift_length));
      end
    end
    read_all();
  endtask

  task test_lengths(bit one_pattern, bit one_shift);
    for (int n = 0; n < 2; n++) begin
      setup_t u = empty_setup();
      for (int h = 0; h < build.num_hosts; h++) random_host(u, h, (h + n) % 2 + 1);
      u.shift_length = one_shift ? 1 : $urandom_range(5, 2);
      u.patterns = one_pattern ? 1 : $urandom_range(5, 2);
      u.settle = $urandom_range(2, 1);
      u.pulses = $urandom_range(4, 1);
      u.packet_bits = 0;
      place(u, 2);
      u.capture_packets = min_capture_packets(u);
      size_cores(u.shift_length, 0);
      configure(u);
      session();
    end
  endtask

  task test_shift_max();
    setup_t u = empty_setup();
    random_host(u, 0, MODE_UNLOAD);
    if (build.num_hosts > 1) random_host(u, 1, MODE_COMPARE);
    u.shift_length = MAX_SHIFT_LENGTH;
    u.patterns = 1;
    u.packet_bits = 0;
    place(u, 1);
    u.capture_packets = min_capture_packets(u);
    valid_mode = VALID_FULL;
    size_cores(u.shift_length, 0);
    configure(u);
    session();
  endtask

  // The capture-window inequality at equality and one below
  task test_window_boundary();
    setup_t u = empty_setup();
    int window;
    for (int h = 0; h < build.num_hosts; h++) random_host(u, h, MODE_UNLOAD);
    u.settle = 3;
    u.pulses = 2;
    window = capture_window(u.settle, u.pulses);
    u.packet_bits = 0;
    place(u, 0);

    // Pick PACKET_BITS and CAPTURE_PACKETS with (C + 1) PACKET_BITS = WINDOW BW exactly
    u.packet_bits = build.bus_width * 2;
    while ((window * build.bus_width) % u.packet_bits != 0 ||
           u.packet_bits < slice_total(u)) begin
      u.packet_bits++;
      if (u.packet_bits > window * build.bus_width) fail("no packet size meets the window at equality");
    end
    u.capture_packets = window * build.bus_width / u.packet_bits - 1;
    u.shift_length = 2;
    u.patterns = 40;
    valid_mode = VALID_FULL;
    note($sformatf("equality: (%0d + 1) x %0d = %0d x %0d", u.capture_packets, u.packet_bits,
                   window, build.bus_width));
    size_cores(u.shift_length, 0);
    configure(u);
    session();
    if (sess.refused) error("start at the window equality refused");
    report_window(u);

    // One capture packet fewer is refused
    if (u.capture_packets > 0) begin
      u.capture_packets--;
      configure(u);
      session();
      if (!sess.refused || !sess.cfg_error[ERR_WINDOW]) error("start below the window accepted");
    end

    // One packet bit fewer is refused too
    u.capture_packets++;
    u.packet_bits--;
    if (u.packet_bits >= slice_total(u) && u.packet_bits >= build.bus_width) begin
      configure(u);
      session();
    end
  endtask

  function int slice_total(setup_t u);
    int last = 0;
    for (int h = 0; h < build.num_hosts; h++) begin
      if (u.mode[h] != MODE_OFF && u.offset[h] + slice_of(u, h) > last) last = u.offset[h] + slice_of(u, h);
    end
    return last;
  endfunction

  // PACKET_BITS at BUS_WIDTH and at MAX_PACKET_BITS
  task test_packet_edges();
    int sizes[2] = '{build.bus_width, build.max_packet_bits};
    foreach (sizes[i]) begin
      setup_t u = empty_setup();
      for (int h = 0; h < build.num_hosts; h++) random_host(u, h, (h % 2 == 0) ? MODE_UNLOAD : MODE_COMPARE);
      u.packet_bits = 0;
      place(u, 0);
      if (u.packet_bits > sizes[i]) begin
        for (int h = 1; h < build.num_hosts; h++) u.mode[h] = MODE_OFF;
        u.in_bits[0] = 1;
        u.out_bits[0] = 1;
        u.packet_bits = 0;
        place(u, 0);
      end
      u.offset[0] = 0;
      u.packet_bits = sizes[i];
      u.shift_length = 3;
      u.patterns = 2;
      u.capture_packets = min_capture_packets(u);
      size_cores(u.shift_length, 0);
      configure(u);
      session();
    end
  endtask

  // Slices at packet bit 0, ending at PACKET_BITS, longer than a word, and two slices in a word
  task test_slice_edges();
    for (int n = 0; n < 3; n++) begin
      setup_t u = empty_setup();
      int widest = 0;
      for (int h = 0; h < build.num_hosts; h++) begin
        if (build.in_lanes[h] + 2 * build.out_lanes[h] > build.in_lanes[widest] +
            2 * build.out_lanes[widest]) begin
          widest = h;
        end
      end
      u.mode[widest] = MODE_COMPARE;
      u.in_bits[widest] = build.in_lanes[widest];
      u.out_bits[widest] = build.out_lanes[widest];
      u.offset[widest] = 0;
      if (build.num_hosts > 1 && n < 2) begin
        int other = (widest == 0) ? 1 : 0;
        random_host(u, other, MODE_UNLOAD);
        u.offset[other] = slice_of(u, widest) + n;
        u.packet_bits = u.offset[other] + slice_of(u, other);
      end else begin
        u.packet_bits = slice_of(u, widest);
      end
      if (u.packet_bits < build.bus_width) begin
        u.offset[widest] = build.bus_width - u.packet_bits;
        for (int h = 0; h < build.num_hosts; h++) if (h != widest) u.offset[h] += u.offset[widest];
        u.packet_bits = build.bus_width;
      end
      if (n == 1) u.packet_bits += build.bus_width / 2 + 1;

      // One slice of nearly the whole packet, so that words hold the end of one slice
      // and the start of the next
      if (n == 2) begin
        u.offset[widest] = 0;
        u.packet_bits = ((slice_of(u, widest) > build.bus_width) ? slice_of(u, widest) :
                         build.bus_width) + 1;
      end
      u.shift_length = 3;
      u.patterns = 2;
      u.capture_packets = min_capture_packets(u);
      size_cores(u.shift_length, 0);
      configure(u);
      session();
    end
  endtask

  task test_valid(valid_e mode);
    valid_mode = mode;
    test_modes("mixed");
  endtask

  // A valid base configuration for the error tests: every host active, side by side
  function setup_t base_setup();
    setup_t u = empty_setup();
    for (int h = 0; h < build.num_hosts; h++) begin
      u.mode[h] = (h % 2 == 0) ? MODE_UNLOAD : MODE_COMPARE;
      u.in_bits[h] = 1;
      u.out_bits[h] = 1;
    end
    u.packet_bits = 0;
    place(u, 0);
    u.shift_length = 2;
    u.patterns = 1;
    u.capture_packets = min_capture_packets(u);
    return u;
  endfunction

  // Start a configuration that must be refused and check its causes
  task refuse(setup_t u, int cause, string what);
    note($sformatf("refused start: %s", what));
    configure(u);
    session(-1, 0);
    if (!sess.refused || !sess.cfg_error[cause]) begin
      error($sformatf("%s: CFG_ERROR 0x%03h lacks bit %0d", what, sess.cfg_error, cause));
    end
    read(REG_CFG_ERROR, last_read);
    read(REG_STATUS, last_read);
  endtask

  task test_cfg_refused();
    setup_t u;
    int h = build.num_hosts - 1;

    u = base_setup();
    for (int g = 0; g < build.num_hosts; g++) u.mode[g] = MODE_OFF;
    refuse(u, ERR_NO_HOST, "no host active");
    u = base_setup();
    u.packet_bits = build.bus_width - 1;
    if (slice_total(u) <= u.packet_bits) refuse(u, ERR_PACKET_BITS, "PACKET_BITS below BUS_WIDTH");
    u = base_setup();
    u.packet_bits = build.max_packet_bits + 1;
    u.capture_packets = 0;
    refuse(u, ERR_PACKET_BITS, "PACKET_BITS above MAX_PACKET_BITS");
    u = base_setup();
    u.offset[h] = u.packet_bits - slice_of(u, h) + 1;
    refuse(u, ERR_SLICE_END, "slice ends beyond PACKET_BITS");
    u = base_setup();
    u.in_bits[0] = 0;
    refuse(u, ERR_LANES, "IN_BITS of zero");
    u = base_setup();
    u.out_bits[h] = 0;
    refuse(u, ERR_LANES, "OUT_BITS of zero");
    u = base_setup();
    u.in_bits[0] = build.in_lanes[0] + 1;
    u.packet_bits = 0;
    place(u, 0);
    u.capture_packets = min_capture_packets(u);
    refuse(u, ERR_LANES, "IN_BITS above IN_LANES");
    u = base_setup();
    u.out_bits[h] = build.out_lanes[h] + 1;
    u.packet_bits = 0;
    place(u, 0);
    u.capture_packets = min_capture_packets(u);
    refuse(u, ERR_LANES, "OUT_BITS above OUT_LANES");
    u = base_setup();
    u.shift_length = 0;
    refuse(u, ERR_SHIFT_LENGTH, "SHIFT_LENGTH of zero");
    u.shift_length = MAX_SHIFT_LENGTH + 1;
    refuse(u, ERR_SHIFT_LENGTH, "SHIFT_LENGTH above 4,096");
    u = base_setup();
    u.patterns = 0;
    refuse(u, ERR_PATTERNS, "PATTERNS of zero");
    u.patterns = MAX_PATTERNS + 1;
    refuse(u, ERR_PATTERNS, "PATTERNS above 2^24");
    u = base_setup();
    u.settle = 0;
    refuse(u, ERR_SETTLE, "SETTLE of zero");
    u = base_setup();
    u.pulses = 0;
    refuse(u, ERR_PULSES, "CAPTURE_PULSES of zero");
    u.pulses = 5;
    u.capture_packets = 100;
    refuse(u, ERR_PULSES, "CAPTURE_PULSES above four");
    u = base_setup();
    if (u.capture_packets > 0) begin
      u.capture_packets--;
      refuse(u, ERR_WINDOW, "capture packets below the window");
    end
    u = base_setup();
    u.mode[h] = MODE_RESERVED;
    refuse(u, ERR_MODE, "MODE 3");

    // Unload slices that overlap another active slice, and compare slices that may
    if (build.num_hosts > 1) begin
      u = base_setup();
      u.mode[0] = MODE_UNLOAD;
      u.mode[1] = MODE_COMPARE;
      u.packet_bits = 0;
      place(u, 0);
      u.offset[1] = u.offset[0] + slice_of(u, 0) - 1;
      u.capture_packets = min_capture_packets(u) + 1;
      refuse(u, ERR_OVERLAP, "unload slice overlapping a compare slice by one bit");
      u.mode[1] = MODE_UNLOAD;
      u.offset[1] = u.offset[0];
      refuse(u, ERR_OVERLAP, "two unload slices on one range");
      u.mode[0] = MODE_COMPARE;
      u.mode[1] = MODE_COMPARE;
      u.offset[1] = u.offset[0] + 1;
      configure(u);
      size_cores(u.shift_length, 0);
      session();
      if (sess.refused) error("overlapping compare slices refused");
      u.mode[0] = MODE_UNLOAD;
      u.mode[1] = MODE_UNLOAD;
      u.offset[1] = u.offset[0] + slice_of(u, 0);
      configure(u);
      session();
      if (sess.refused) error("adjacent unload slices refused");
    end

    // Every cause at once
    u = base_setup();
    u.packet_bits = build.max_packet_bits + 1;
    u.shift_length = 0;
    u.patterns = 0;
    u.settle = 0;
    u.pulses = 7;
    u.capture_packets = 0;
    u.in_bits[0] = 0;
    u.offset[0] = 4095;
    if (build.num_hosts > 1) u.offset[1] = 4095;
    u.mode[h] = MODE_RESERVED;
    refuse(u, ERR_PULSES, "many causes at once");
    read_all();

    // An abort before K hides the outcome of the check
    begin
      apb_txn go;
      longint r0 = vif.cycle + 4;
      note("abort during the check of a configuration that is refused");
      next_stream = make_stream($urandom, mask_mode, valid_mode);
      go = post(REG_CTRL, 1, 32'h1 << CTRL_START, r0);
      abort_at(r0 + 3, "before K");
      if (cfg_error != 0 || st_cfg_err) error("abort before K left a configuration error");
    end
  endtask

  // A compare host and a higher-numbered unload host, one bit over at either end of the
  // compare slice (side 0 its last bit, side 1 its first), or touching when overlap is 0.
  // The other hosts are placed apart, in compare mode or off.
  function setup_t pair_setup(int low, int high, int side, int overlap);
    setup_t u = empty_setup();
    int base = $urandom_range(3);
    int last;
    random_host(u, low, MODE_COMPARE);
    random_host(u, high, MODE_UNLOAD);
    if (side == 0) begin
      u.offset[low] = base;
      u.offset[high] = base + slice_of(u, low) - overlap;
    end else begin
      u.offset[high] = base;
      u.offset[low] = base + slice_of(u, high) - overlap;
    end
    last = slice_total(u);
    for (int h = 0; h < build.num_hosts; h++) begin
      if (h == low || h == high || $urandom_range(1) == 0) continue;
      random_host(u, h, MODE_COMPARE);
      u.offset[h] = last + int'($urandom_range(2));
      last = u.offset[h] + slice_of(u, h);
    end
    u.packet_bits = (last > build.bus_width) ? last : build.bus_width;
    u.shift_length = 3;
    u.patterns = 2;
    u.capture_packets = min_capture_packets(u);
    return u;
  endfunction

  // Refuse a configuration whose only fault is an overlapping unload slice
  task refuse_overlap(setup_t u, string what);
    bit [31:0] overlap_only = 32'h1 << ERR_OVERLAP;
    bit [31:0] model_causes;
    note($sformatf("refused start: %s", what));
    configure(u);
    mdl_config();
    model_causes = 32'(ssm_cfg_check());
    if (model_causes != overlap_only) error($sformatf("%s: model CFG_ERROR 0x%03h", what, model_causes));
    session(-1, 0);
    if (!sess.refused || sess.cfg_error != model_causes) begin
      error($sformatf("%s: testbench CFG_ERROR 0x%03h, model 0x%03h", what, sess.cfg_error,
                      model_causes));
    end
    read(REG_CFG_ERROR, last_read);
    if (last_read != overlap_only) error($sformatf("%s: CFG_ERROR reads 0x%03h", what, last_read));
    read(REG_STATUS, last_read);
  endtask

  // Every pair of hosts with the unload host the higher-numbered one
  task test_overlap_order();
    string ends[2] = '{"last", "first"};
    if (build.num_hosts < 2) fail("the build has a single host");
    for (int low = 0; low < build.num_hosts - 1; low++) begin
      for (int high = low + 1; high < build.num_hosts; high++) begin
        for (int side = 0; side < 2; side++) begin
          setup_t u = pair_setup(low, high, side, 1);
          refuse_overlap(u, $sformatf("unload host %0d over the %s bit of compare host %0d",
                                      high, ends[side], low));

          // Touching slices are accepted
          u = pair_setup(low, high, side, 0);
          note($sformatf("unload host %0d touches the %s bit of compare host %0d", high,
                         ends[side], low));
          size_cores(u.shift_length, 0);
          configure(u);
          mdl_config();
          if (ssm_cfg_check() != 0) error($sformatf("model refuses touching slices, 0x%03h", ssm_cfg_check()));
          session();
          if (sess.refused) error($sformatf("touching slices refused, CFG_ERROR 0x%03h", sess.cfg_error));
        end
      end
    end
    read_all();
  endtask

  // Random lane of a nonzero lane set
  function int pick_lane(bit [31:0] lanes);
    int set[$];
    for (int i = 0; i < 32; i++) if (lanes[i]) set.push_back(i);
    return set[$urandom_range(set.size() - 1)];
  endfunction

  // Random masks, with expected bits flipped on masked-out and on compared lanes. Round 0
  // flips masked-out lanes only, so every compare must pass.
  task test_masked_mismatch();
    mask_mode = 1;
    for (int round = 0; round < 3; round++) begin
      setup_t u = empty_setup();
      longint r;
      int expect_count[MAX_HOSTS];
      longint expect_first[MAX_HOSTS];
      bit [31:0] expect_mask[MAX_HOSTS];
      int hidden = 0;
      bit expect_fail = 0;
      for (int h = 0; h < build.num_hosts; h++) begin
        random_host(u, h, MODE_COMPARE);
        if (u.out_bits[h] < 2 && build.out_lanes[h] > 1) u.out_bits[h] = 2;
      end
      u.shift_length = $urandom_range(6, 3);
      u.patterns = $urandom_range(4, 2);
      u.settle = $urandom_range(3, 1);
      u.pulses = $urandom_range(4, 1);
      u.packet_bits = 0;
      place(u, 2);
      u.capture_packets = min_capture_packets(u) + $urandom_range(1);
      size_cores(u.shift_length, round == 2);
      configure(u);
      next_stream = make_stream($urandom, mask_mode, valid_mode);

      // Flip expected bits and count the compares that must fail
      for (int h = 0; h < build.num_hosts; h++) begin
        host_track t = next_stream.host[h];
        bit [31:0] used = 32'(width_mask(t.out_bits));
        expect_count[h] = 0;
        expect_first[h] = -1;
        expect_mask[h] = 0;
        for (longint k = u.shift_length; k < longint'(u.patterns + 1) * u.shift_length; k++) begin
          bit [31:0] mask = slice_field(next_stream, packet_of(next_stream, k + 1),
                                        t.offset + t.in_bits + t.out_bits, t.out_bits);
          bit [31:0] masked_out = ~mask & used;
          bit [31:0] compared = mask & used;
          bit [31:0] failing = 0;
          bit flip_compared = round > 0 && compared != 0 &&
              (expect_first[h] < 0 || $urandom_range(2) == 0);
          if (masked_out != 0 && (round == 0 || flip_compared || $urandom_range(1) == 1)) begin
            int lane_index = pick_lane(masked_out);
            flip_expected(next_stream, h, k, lane_index);
            hidden++;
          end
          if (flip_compared) begin
            failing[pick_lane(compared)] = 1;
            failing |= compared & $urandom;
            for (int i = 0; i < t.out_bits; i++) if (failing[i]) flip_expected(next_stream, h, k, i);
            expect_count[h]++;
            if (expect_first[h] < 0) begin
              expect_first[h] = k;
              expect_mask[h] = failing;
            end
          end
        end
        if (expect_count[h] != 0) expect_fail = 1;
      end
      note($sformatf("round %0d: %0d flips on masked-out lanes, session must %s", round, hidden,
                     expect_fail ? "fail" : "pass"));
      if (hidden == 0) error("no masked-out lane drew a flip");
      start(r);
      wait_session();
      check_counts(sess);
      check_masked_results(expect_count, expect_first, expect_mask, expect_fail);
      read_all();
    end
  endtask

  // Results of a session against the model and against the flips on compared lanes
  task check_masked_results(int expect_count[MAX_HOSTS], longint expect_first[MAX_HOSTS],
                            bit [31:0] expect_mask[MAX_HOSTS], bit expect_fail);
    longint c = vif.cycle - 1;
    int active_now;
    int done_now;
    int pass_now;
    int fail_now;
    int finished[MAX_HOSTS];
    int failed[MAX_HOSTS];
    int count[MAX_HOSTS];
    int first_pattern[MAX_HOSTS];
    int first_shift[MAX_HOSTS];
    int first_mask[MAX_HOSTS];

    // Take every model result in one cycle, before the reads move time on
    if (ssm_expect_top(c, active_now, done_now, pass_now, fail_now) != 0) fail("model has no result ports");
    for (int h = 0; h < build.num_hosts; h++) begin
      if (ssm_expect_result(h, c, finished[h], failed[h], count[h], first_pattern[h],
                            first_shift[h], first_mask[h]) != 0) begin
        fail("model has no results");
      end
    end
    if (done_now != 1 || fail_now != int'(expect_fail) || pass_now != int'(!expect_fail)) begin
      error($sformatf("model done %0d pass %0d fail %0d, the flips give fail %0d", done_now,
                      pass_now, fail_now, expect_fail));
    end
    if (vif.done !== 1'b1 || vif.fail !== expect_fail || vif.pass !== !expect_fail) begin
      error($sformatf("done %0d pass %0d fail %0d, the flips give fail %0d", vif.done, vif.pass,
                      vif.fail, expect_fail));
    end

    // Model against the flips on compared lanes
    for (int h = 0; h < build.num_hosts; h++) begin
      if (count[h] != expect_count[h] || failed[h] != int'(expect_count[h] != 0) ||
          32'(first_mask[h]) != expect_mask[h]) begin
        error($sformatf("host %0d model FAIL_COUNT %0d FAIL %0d FIRST_MASK 0x%0h, flips give %0d %0d 0x%0h",
                        h, count[h], failed[h], first_mask[h], expect_count[h],
                        expect_count[h] != 0, expect_mask[h]));
      end
      if (expect_first[h] >= 0 &&
          (first_pattern[h] != int'(expect_first[h] / sess.shift_length - 1) ||
           first_shift[h] != int'(expect_first[h] % sess.shift_length))) begin
        error($sformatf("host %0d model first failure at pattern %0d shift %0d, flips give sample %0d",
                        h, first_pattern[h], first_shift[h], expect_first[h]));
      end
    end

    // Registers against the model
    for (int h = 0; h < build.num_hosts; h++) begin
      bit [15:0] base = REG_RESULT_BASE + 16'(32 * h);
      read(base + 16'h4, last_read);
      if (last_read != 32'(count[h])) begin
        error($sformatf("host %0d FAIL_COUNT reads %0d, model %0d", h, last_read, count[h]));
      end
      read(base + 16'h10, last_read);
      if (last_read != 32'(first_mask[h])) begin
        error($sformatf("host %0d FIRST_MASK reads 0x%0h, model 0x%0h", h, last_read, first_mask[h]));
      end
      read(base, last_read);
      if (last_read[1] != 1'(failed[h])) begin
        error($sformatf("host %0d HOST_STATUS.FAIL reads %0d, model %0d", h, last_read[1], failed[h]));
      end
    end
    note("results match the model and the flips on compared lanes");
  endtask

  // Configuration writes while busy, in a session and in an abort's drain
  task test_busy_writes();
    setup_t u = base_setup();
    bit [15:0] addrs[$] = '{REG_PACKET_BITS, REG_SHIFT_LENGTH, REG_CAPTURE_PACKETS, REG_PATTERNS,
                            REG_CAPTURE};
    bit slverr;
    longint d;
    longint r;
    for (int h = 0; h < build.num_hosts; h++) begin
      addrs.push_back(REG_HOST_BASE + 16'(16 * h) + REG_HOST_CFG);
      addrs.push_back(REG_HOST_BASE + 16'(16 * h) + REG_HOST_OFFSET);
    end
    u.shift_length = 6;
    u.patterns = 3;
    size_cores(u.shift_length, 0);
    configure(u);
    next_stream = make_stream($urandom, mask_mode, valid_mode);
    start(r);
    foreach (addrs[i]) begin
      apb_write(addrs[i], $urandom, 4'($urandom), -1, slverr, d);
      if (!slverr && busy(d)) error("configuration write while busy accepted");
    end
    write(REG_IRQ_ENABLE, $urandom);
    read_all();
    wait_session();
    check_counts(sess);
    read_all();

    // The same in the drain of an abort
    configure(u);
    next_stream = make_stream($urandom, mask_mode, valid_mode);
    start(r);
    wait_until(sess.a + 4);
    write(REG_CTRL, 32'h1 << CTRL_ABORT);
    foreach (addrs[i]) begin
      if (!draining(vif.cycle + 2)) break;
      apb_write(addrs[i], $urandom, 4'hF, -1, slverr, d);
    end
    wait_session();
    read_all();
  endtask

  // Starts while busy, in the drain of an abort, and with START and ABORT in one write
  task test_start_busy();
    setup_t u = base_setup();
    longint r;
    u.shift_length = 5;
    u.patterns = 3;
    size_cores(u.shift_length, 0);
    configure(u);
    next_stream = make_stream($urandom, mask_mode, valid_mode);
    start(r);
    write(REG_CTRL, 32'h1 << CTRL_START);
    wait_until(sess.a + 10);
    write(REG_CTRL, 32'h1 << CTRL_START);
    read(REG_STATUS, last_read);
    read(REG_IRQ_STATUS, last_read);
    wait_session();
    check_counts(sess);
    read_all();

    // START and ABORT together on a busy block abort it and flag the start
    next_stream = make_stream($urandom, mask_mode, valid_mode);
    start(r);
    wait_until(sess.a + 6);
    write(REG_CTRL, (32'h1 << CTRL_START) | (32'h1 << CTRL_ABORT));

    // A start during the drain is ignored and flagged
    write(REG_CTRL, 32'h1 << CTRL_START);
    wait_session();
    read_all();

    // START and ABORT together on an idle block start it
    next_stream = make_stream($urandom, mask_mode, valid_mode);
    write(REG_CTRL, (32'h1 << CTRL_START) | (32'h1 << CTRL_ABORT));
    wait_session();
    check_counts(sess);
    read_all();
  endtask

  // Wait until a host of the current session has shifted a given number of times
  task wait_shifts(int h, int count);
    longint limit = vif.cycle + 200000;
    while (sess.host[h].shifts_seen < count) begin
      if (vif.cycle > limit) fail("shifts did not come");
      wait_cycles(1);
    end
  endtask

  // Abort at a decision cycle and wait for the drain
  task abort_at(longint q, string where);
    apb_txn t;
    note($sformatf("abort %s, decision cycle %0d", where, q));
    t = post(REG_CTRL, 1, 32'h1 << CTRL_ABORT, q);
    while (!t.complete) wait_cycles(1);
    wait_session();
    if (sess.q != q) error($sformatf("abort %s did not act", where));
    read_all();
  endtask

  task test_abort_phases();
    setup_t u = base_setup();
    int h = 0;
    longint r;
    u.shift_length = 6;
    u.patterns = 3;
    u.settle = 3;
    u.pulses = 2;
    u.capture_packets = min_capture_packets(u) + 2;
    for (int phase = 0; phase < 4; phase++) begin
      size_cores(u.shift_length, 0);
      configure(u);
      next_stream = make_stream($urandom, mask_mode, valid_mode);
      start(r);
      case (phase)
        0: begin
          wait_shifts(h, 3);
          abort_at(vif.cycle + 2, "in the first load");
        end
        1: begin
          wait_shifts(h, u.shift_length);
          abort_at(vif.cycle + 2, "in the capture window");
        end
        2: begin
          wait_shifts(h, u.patterns * u.shift_length + 2);
          abort_at(vif.cycle + 2, "in the final unload");
        end
        default: begin
          // E is known once the trailer word is sent, and the last shift comes at least
          // three cycles before E - 1, where an abort is arbitrated at the latest
          while (sess.e < 0) wait_cycles(1);
          abort_at(sess.e - 3, "in the trailer");
          if (sess.host[h].shifts_seen != (u.patterns + 1) * u.shift_length) begin
            error("abort in the trailer came before the last shift");
          end
        end
      endcase

      // The next session runs to its end
      configure(u);
      session();
    end
  endtask

  // Abort at every cycle from the start request through the first network latency
  // after ssn_active rises, then restart as soon as the drain allows
  task test_abort_sweep();
    setup_t u = base_setup();
    longint r0;
    longint span;
    u.shift_length = 3;
    u.patterns = 2;
    u.settle = 2;
    u.capture_packets = min_capture_packets(u);
    valid_mode = VALID_FULL;
    size_cores(u.shift_length, 0);
    configure(u);
    span = build.num_hosts + 4 + u.settle + latency + 2;
    for (longint delta = 3; delta <= span; delta++) begin
      apb_txn go;
      apb_txn stop;
      apb_txn early;
      apb_txn again;
      longint q;
      wait_cycles(2);
      r0 = vif.cycle + 3;
      q = r0 + delta;
      next_stream = make_stream($urandom, mask_mode, valid_mode);
      go = post(REG_CTRL, 1, 32'h1 << CTRL_START, r0);
      stop = post(REG_CTRL, 1, 32'h1 << CTRL_ABORT, q);

      // Restart in the first cycle the drain allows, or try one cycle early first, which
      // is ignored and flagged
      if (delta % 2 == 0) begin
        again = post(REG_CTRL, 1, 32'h1 << CTRL_START, q + latency + 1);
      end else begin
        early = post(REG_CTRL, 1, 32'h1 << CTRL_START, q + latency);
        again = post(REG_CTRL, 1, 32'h1 << CTRL_START, q + latency + 3);
      end
      while (!stop.complete) wait_cycles(1);
      if (sess.q != q) error($sformatf("abort at R + %0d did not act", delta));
      next_stream = make_stream($urandom, mask_mode, valid_mode);
      while (!again.complete) wait_cycles(1);
      if (sess.r != again.decision) begin
        error($sformatf("restart after the abort at R + %0d not accepted", delta));
      end
      wait_session();
      check_counts(sess);

      // The early start shows in IRQ_STATUS until it is cleared
      read(REG_IRQ_STATUS, last_read);
      write(REG_IRQ_STATUS, 32'h1F);
      if (delta % 8 == 0) read_all();
    end
    read_all();
  endtask

  // An aborted load leaves old bits in the chains, which the restart must not show
  task test_restart_same();
    setup_t u = empty_setup();
    session_rec first;
    int core_seed = $urandom;
    for (int h = 0; h < build.num_hosts; h++) begin
      random_host(u, h, (h % 2 == 0) ? MODE_UNLOAD : MODE_COMPARE);
    end
    u.shift_length = 6;
    u.patterns = 3;
    u.packet_bits = 0;
    place(u, 2);
    u.capture_packets = min_capture_packets(u);
    mask_mode = 0;
    for (int round = 0; round < 2; round++) begin
      session_rec copy;
      longint r;
      bit nonzero = 0;

      // Uninterrupted run from freshly filled cores
      size_cores(u.shift_length, 0);
      for (int h = 0; h < build.num_hosts; h++) ssm_core_fill(h, core_seed + h);
      configure(u);
      session();
      first = sess;

      // Same cores and stream, aborted in the first load
      for (int h = 0; h < build.num_hosts; h++) ssm_core_fill(h, core_seed + h);
      copy = replay(first);
      next_stream = copy;
      start(r);
      wait_shifts(0, u.shift_length / 2 + round);
      abort_at(vif.cycle + 2, "in the first load");
      for (int h = 0; h < build.num_hosts; h++) begin
        for (int i = 0; i < build.out_lanes[h]; i++) begin
          for (int p = 0; p < u.shift_length; p++) begin
            if (ssm_core_bit(h, SSM_SIDE_DUT, i, p) == 1) nonzero = 1;
          end
        end
      end
      if (!nonzero) error("the aborted load left every chain zero");

      // Restart with the same stream under other gaps
      valid_mode = (round == 0) ? VALID_BURST : VALID_ALTERNATE;
      next_stream = replay(first);
      start(r);
      wait_session();
      check_counts(sess);
      compare_runs(first, sess);
      read_all();
    end
  endtask

  // A session with the stream of an earlier one
  function session_rec replay(session_rec s);
    session_rec copy = new();
    copy.stream = s.stream;
    copy.valid_mode = valid_mode;
    return copy;
  endfunction

  // Compare the out streams and results of two runs of one stream. Bits past the last
  // packet are idle fill and differ from run to run.
  function void compare_runs(session_rec a, session_rec b);
    int errors_before = errors;
    longint bits = a.total_packets * a.packet_bits;
    if (a.out_words.size() != b.out_words.size()) begin
      error($sformatf("restart sent %0d words out, the first run %0d", b.out_words.size(),
                      a.out_words.size()));
    end
    foreach (a.out_words[w]) begin
      bit [63:0] used = width_mask(build.bus_width);
      if (bits - w * build.bus_width < build.bus_width) used = width_mask(bits - w * build.bus_width);
      if (!b.out_words.exists(w) || ((b.out_words[w] ^ a.out_words[w]) & used) != 0) begin
        error($sformatf("restart out word %0d differs from the first run", w));
        break;
      end
    end
    for (int h = 0; h < build.num_hosts; h++) begin
      if (a.host[h].fail_count != b.host[h].fail_count || a.host[h].failed != b.host[h].failed ||
          a.host[h].first_mask != b.host[h].first_mask) begin
        error($sformatf("host %0d results of the restart differ from the first run", h));
      end
    end
    if (errors == errors_before) begin
      note($sformatf("restart equals the first run: %0d out words", a.out_words.size()));
    end
  endfunction

  // Reset in mid-stream, then an access and a bus word in the first cycle after it
  task test_reset_mid();
    for (int n = 0; n < 2; n++) begin
      setup_t u = base_setup();
      longint r;
      longint cut;
      int length = $urandom_range(4, 1);
      apb_txn t;
      u.shift_length = 5;
      u.patterns = 3;
      size_cores(u.shift_length, 0);
      configure(u);
      next_stream = make_stream($urandom, mask_mode, valid_mode);
      start(r);
      wait_shifts(0, $urandom_range(12, 2));
      cut = vif.cycle + $urandom_range(5, 2);
      note($sformatf("rst_n low for %0d cycles from cycle %0d", length, cut));
      reset_pulse(cut, length);
      force_valid_at[cut+length] = 1;
      wait_until(cut - 1);
      t = post(REG_ID, 0, 0, cut + length + 1);
      while (!t.complete) wait_cycles(1);
      if (t.rdata != ID_VALUE) error("ID read in the first cycle after reset failed");
      read_all();
      configure(u);
      session();
    end
  endtask

  // Reset in the decision and in the completion cycle of an APB write
  task test_reset_apb();
    for (int n = 0; n < 2; n++) begin
      apb_txn t;
      apb_txn after;
      longint d = vif.cycle + 4;
      t = post(REG_PACKET_BITS, 1, $urandom_range(200, 20), d);
      reset_pulse(d + n, 2);
      after = post(REG_PACKET_BITS, 0, 0, d + n + 3);
      while (!after.complete) wait_cycles(1);
      if (after.rdata != 0) error("a write cut by reset left its value");
      read_all();
    end

    // A configuration write in the first cycle after reset
    begin
      apb_txn t;
      longint d = vif.cycle + 4;
      reset_pulse(d, 1);
      t = post(REG_SHIFT_LENGTH, 1, 32'd7, d + 2);
      while (!t.complete) wait_cycles(1);
      read_all();
    end
    test_modes("mixed");
  endtask

  // Measure the stated targets and print them
  task test_targets();
    setup_t u = empty_setup();
    longint sent_at;
    longint seen_at = -1;
    longint words;

    // Network latency of one lone word on a quiet bus
    bus_quiet = 1;
    wait_cycles(latency + 2);
    sent_at = vif.cycle + 2;
    force_valid_at[sent_at] = 1;
    while (vif.cycle < sent_at + 4 * latency && seen_at < 0) begin
      wait_cycles(1);
      if (vif.cycle > sent_at && vif.out_valid === 1'b1) seen_at = vif.cycle;
    end
    $display("TARGET latency: a word on ssn_in in cycle %0d left in cycle %0d, %0d cycles (NETWORK_LATENCY %0d)",
             sent_at, seen_at, seen_at - sent_at, latency);
    if (seen_at - sent_at != latency) error("network latency differs from NETWORK_LATENCY");
    bus_quiet = 0;

    // Full-rate session with every host active
    for (int h = 0; h < build.num_hosts; h++) random_host(u, h, (h % 2 == 0) ? MODE_UNLOAD : MODE_COMPARE);
    u.shift_length = 8;
    u.patterns = 4;
    u.settle = 2;
    u.pulses = 3;
    u.packet_bits = 0;
    place(u, 3);
    u.packet_bits += 3;
    u.capture_packets = min_capture_packets(u);
    valid_mode = VALID_FULL;
    size_cores(u.shift_length, 0);
    configure(u);
    session();
    words = (sess.total_packets * sess.packet_bits + build.bus_width - 1) / build.bus_width;
    $display("TARGET bus rate: %0d packets of %0d bits in %0d valid words (ceil(T*PACKET_BITS/BW) = %0d), one per cycle in cycles %0d to %0d, no stall",
             sess.total_packets, sess.packet_bits, sess.words_sent, words, sess.first_word_cycle,
             sess.last_word_cycle);
    if (sess.words_sent != words || sess.last_word_cycle - sess.first_word_cycle + 1 != words) begin
      error("session words differ from ceil(T*PACKET_BITS/BW)");
    end
    for (int h = 0; h < build.num_hosts; h++) begin
      $display("TARGET host %0d: sees the bus %0d cycles after ssn_in (D(h) = %0d), %0d shifts (expected %0d)",
               h, measured_host_delay[h], delay[h], sess.host[h].shifts_seen,
               (u.patterns + 1) * u.shift_length);
      if (measured_host_delay[h] != delay[h]) error($sformatf("host %0d delay differs from D(h)", h));
      if (h + 1 < build.num_hosts) begin
        $display("TARGET hop %0d: host %0d to host %0d takes %0d cycles (4 + HOP %0d)", h, h,
                 h + 1, measured_host_delay[h+1] - measured_host_delay[h], build.hop[h]);
      end
    end
    report_window(u);
  endtask

  function void report_window(setup_t u);
    longint least = -1;
    longint most = -1;
    int window = capture_window(u.settle, u.pulses);
    foreach (measured_window[i]) begin
      if (least < 0 || measured_window[i] < least) least = measured_window[i];
      if (measured_window[i] > most) most = measured_window[i];
    end
    $display("TARGET capture window: last shift to next shift %0d to %0d cycles over %0d windows (WINDOW %0d)",
             least, most, measured_window.size(), window);
    if (least >= 0 && least < window) error("a capture window shorter than WINDOW");
    foreach (measured_settle[i]) begin
      if (measured_settle[i] != u.settle) begin
        error($sformatf("scan_en low %0d cycles before a capture pulse, SETTLE %0d",
                        measured_settle[i], u.settle));
        break;
      end
    end
    $display("TARGET settle: scan_en low exactly %0d cycles before each of %0d first capture pulses",
             u.settle, measured_settle.size());
  endfunction

  // Run a session until its end cycle is known, then place requests around E
  task session_to_end(setup_t u, output longint e);
    longint r;
    configure(u);
    next_stream = make_stream($urandom, mask_mode, valid_mode);
    start(r);
    while (sess.e < 0) wait_cycles(1);
    e = sess.e;
  endtask

  task test_requests_meet();
    setup_t u = base_setup();
    longint e;
    apb_txn t;
    apb_txn w1c;
    u.shift_length = 4;
    u.patterns = 2;
    valid_mode = VALID_FULL;
    size_cores(u.shift_length, 0);
    write(REG_IRQ_ENABLE, 32'h1F);

    note("start arbitrated in E - 1: ignored");
    session_to_end(u, e);
    t = post(REG_CTRL, 1, 32'h1 << CTRL_START, e - 2);
    wait_session();
    read_all();

    note("start arbitrated in E: accepted");
    session_to_end(u, e);
    next_stream = make_stream($urandom, mask_mode, valid_mode);
    t = post(REG_CTRL, 1, 32'h1 << CTRL_START, e - 1);
    while (!t.complete) wait_cycles(1);
    if (sess.r != e - 1) error("start arbitrated in E not accepted");
    wait_session();
    read_all();

    note("abort arbitrated in E - 1: acts, done does not rise");
    session_to_end(u, e);
    t = post(REG_CTRL, 1, 32'h1 << CTRL_ABORT, e - 2);
    wait_session();
    if (sess.q != e - 2) error("abort arbitrated in E - 1 did not act");
    read_all();

    note("abort arbitrated in E: nothing");
    session_to_end(u, e);
    t = post(REG_CTRL, 1, 32'h1 << CTRL_ABORT, e - 1);
    wait_session();
    if (sess.q >= 0) error("abort arbitrated in E acted");
    read_all();

    note("configuration write in E - 1: refused, and W1C of DONE against its event");
    session_to_end(u, e);
    t = post(REG_PACKET_BITS, 1, 32'd77, e - 1);
    w1c = post(REG_IRQ_STATUS, 1, 32'h1F, e + 2);
    wait_session();
    while (!w1c.complete) wait_cycles(1);
    session_to_end(u, e);
    w1c = post(REG_IRQ_STATUS, 1, 32'h1F, e - 1);
    wait_session();
    read_all();

    note("configuration write three cycles before R: part of the session");
    begin
      longint r;
      apb_txn cfg;
      apb_txn go;
      u.shift_length = 5;
      r = vif.cycle + 8;
      cfg = post(REG_SHIFT_LENGTH, 1, 32'd5, r - 3);
      while (!cfg.complete) wait_cycles(1);
      next_stream = make_stream($urandom, mask_mode, valid_mode);
      go = post(REG_CTRL, 1, 32'h1 << CTRL_START, r);
      u.shift_length = 9;
      while (!go.complete) wait_cycles(1);
      write(REG_SHIFT_LENGTH, 32'd9);
      wait_session();
      if (sess.shift_length != 5) error("write before R not part of the session");
      read_all();
    end
  endtask

  // Random configurations, gaps, masks and aborts, with register reads while sessions run
  task test_random(int sessions);
    void'($value$plusargs("sessions=%d", sessions));
    for (int n = 0; n < sessions; n++) begin
      setup_t u = empty_setup();
      int active_hosts = 0;
      int kind = $urandom_range(5);
      longint r;
      for (int h = 0; h < build.num_hosts; h++) begin
        int mode = $urandom_range(2);
        if (mode != MODE_OFF) begin
          random_host(u, h, mode);
          active_hosts++;
        end
      end
      if (active_hosts == 0) random_host(u, $urandom_range(build.num_hosts - 1), MODE_UNLOAD);
      u.shift_length = $urandom_range(10, 1);
      u.patterns = $urandom_range(5, 1);
      u.settle = $urandom_range(4, 1);
      u.pulses = $urandom_range(4, 1);
      u.packet_bits = 0;
      place(u, 4);
      u.packet_bits += $urandom_range(build.bus_width);
      if (u.packet_bits > build.max_packet_bits) u.packet_bits = build.max_packet_bits;
      u.capture_packets = min_capture_packets(u) + $urandom_range(2);
      valid_mode = valid_e'($urandom_range(3));
      mask_mode = $urandom_range(1);
      size_cores(u.shift_length, $urandom_range(1));
      configure(u);
      next_stream = make_stream($urandom, mask_mode, valid_mode);
      start(r);
      if (sess.refused) begin
        wait_session();
        continue;
      end

      // Abort at a random shift, read the result registers while the session runs, or
      // just let it end
      wait_shifts(sess.lowest_active, $urandom_range(u.shift_length * u.patterns, 1));
      if (kind == 0 && (sess.e < 0 || vif.cycle + 3 < sess.e - 1)) begin
        abort_at(vif.cycle + 2, "at random");
      end else begin
        if (kind < 3) begin
          for (int h = 0; h < build.num_hosts; h++) begin
            for (int k = 0; k < 20; k += 4) read(REG_RESULT_BASE + 16'(32 * h + k), last_read);
          end
          read(REG_PROGRESS, last_read);
          read(REG_STATUS, last_read);
        end
        wait_session();
        check_counts(sess);
      end
      if (n % 4 == 3) read_all();
    end
    read_all();
  endtask

  // Requests placed at exact cycles

  // Request-relative cycles of the last full-rate reference session
  longint ref_k;
  longint ref_a;
  longint ref_e;
  longint ref_points[$];

  task wait_apb_idle();
    while (apb_queue.size() > 0 || apb_state != APB_IDLE) wait_cycles(1);
  endtask

  task wait_txn(apb_txn t);
    while (!t.complete) wait_cycles(1);
  endtask

  function apb_txn post_ctrl(bit start_bit, bit abort_bit, longint at_cycle);
    return post(REG_CTRL, 1, (32'(start_bit) << CTRL_START) | (32'(abort_bit) << CTRL_ABORT),
                at_cycle);
  endfunction

  // Keep a cycle and its two neighbours
  function void add_point(longint at);
    for (longint d = -1; d <= 1; d++) begin
      bit seen = 0;
      foreach (ref_points[i]) if (ref_points[i] == at + d) seen = 1;
      if (!seen) ref_points.push_back(at + d);
    end
  endfunction

  // Run the staged session at full rate and keep the cycles, relative to R, around the
  // start, the check, ssn_active, word 0, each host's first shift, first capture window,
  // final unload and trailer, and the end. Full rate makes every later run of the same
  // configuration keep this timeline. Only the two lowest and the two highest active
  // hosts add their cycles, to bound the run time of the largest builds.
  task reference_run();
    session_rec s;
    int ranked[$];
    valid_mode = VALID_FULL;
    session(-1, 0);
    s = sess;
    if (s.refused || s.e < 0 || s.q >= 0) fail("reference session did not run to its end");
    ref_k = s.k - s.r;
    ref_a = s.a - s.r;
    ref_e = s.e - s.r;
    ref_points.delete();
    add_point(0);
    add_point(2);
    add_point(ref_k);
    add_point(ref_a);
    add_point(s.first_word_cycle - s.r);
    add_point(ref_e);
    add_point(ref_e + latency / 2);
    for (int h = 0; h < build.num_hosts; h++) if (active(s, h)) ranked.push_back(h);
    foreach (ranked[i]) begin
      int h = ranked[i];
      host_track t = s.host[h];
      longint first = -1;
      longint last_load = -1;
      longint unload = -1;
      longint capture = -1;
      if (i >= 2 && i < ranked.size() - 2) continue;
      foreach (t.shift_at[c]) begin
        if (first < 0 || c < first) first = c;
        if (t.shift_at[c] == s.shift_length - 1) last_load = c;
        if (t.shift_at[c] == longint'(s.patterns) * s.shift_length) unload = c;
      end
      foreach (t.capture_at[c]) if (capture < 0 || c < capture) capture = c;
      add_point(first - s.r);
      add_point(last_load - s.r);
      add_point(capture - s.r);
      add_point(last_load + 2 + s.settle + s.pulses - s.r);
      add_point(unload - s.r);
      add_point(t.finish_at - 4 - s.r);
      add_point(t.finish_at - s.r);
    end
    ref_points.sort();
    note($sformatf("reference session: K = R + %0d, A = R + %0d, E = R + %0d, %0d cycles to place requests at",
                   ref_k, ref_a, ref_e, ref_points.size()));
  endtask

  // Every active host apart, with room for a compare slice each, and a compare host
  function setup_t meet_setup();
    setup_t u = empty_setup();
    for (int h = 0; h < build.num_hosts; h++) begin
      random_host(u, h, MODE_COMPARE);
      if (u.in_bits[h] > 4) u.in_bits[h] = 4;
      if (u.out_bits[h] > 4) u.out_bits[h] = 4;
    end
    u.packet_bits = 0;
    place(u, 2);
    for (int h = 0; h < build.num_hosts; h++) if (h % 2 == 1) u.mode[h] = MODE_UNLOAD;
    u.shift_length = 3;
    u.patterns = 2;
    u.settle = 2;
    u.pulses = 2;
    u.capture_packets = min_capture_packets(u);
    return u;
  endfunction

  // First access in the first cycle after a reset, its setup in that cycle
  function apb_txn first_access(int index, longint decision);
    case (index % 6)
      0: return post(REG_STATUS, 0, 0, decision);
      1: return post(REG_PACKET_BITS, 1, 32'($urandom_range(300)), decision);
      2: return post_ctrl(1, 0, decision);
      3: return post(REG_IRQ_STATUS, 1, 32'h1F, decision);
      4: return post(REG_IRQ_ENABLE, 1, $urandom, decision);
      default: return post(REG_ID, 0, 0, decision);
    endcase
  endfunction

  // Reset at every cycle that the reference marks, one to three cycles long, with an
  // access and a bus word in the first cycle after it, then a full session
  task test_reset_phases();
    setup_t u = meet_setup();
    int runs = 0;
    mask_mode = 1;
    size_cores(u.shift_length, 1);
    configure(u);
    reference_run();
    foreach (ref_points[i]) begin
      longint offset = ref_points[i];
      reset_run(u, offset, 1 + i % 3, i, -1);
      runs++;
    end

    // Reset in the decision and completion cycles of an abort, in the first, middle and
    // last cycle of its drain, and just after
    begin
      longint drain_points[6] = '{0, 1, 2, 2 + latency / 2, 1 + latency, 2 + latency};
      foreach (drain_points[i]) begin
        reset_run(u, ref_a + 1 + drain_points[i], 1 + i % 2, i + 2, ref_a + 1);
        runs++;
      end
    end
    note($sformatf("%0d resets placed", runs));
  endtask

  // One session started at a planned R, cut by rst_n at R + offset, after an abort at
  // R + abort_offset when that is not negative
  task reset_run(setup_t u, longint offset, int length, int index, longint abort_offset);
    longint r;
    longint cut;
    apb_txn go;
    apb_txn stop;
    apb_txn first;
    wait_apb_idle();
    r = vif.cycle + 4;
    cut = r + offset;
    next_stream = make_stream($urandom, mask_mode, VALID_FULL);
    go = post_ctrl(1, 0, r);
    if (abort_offset >= 0) stop = post_ctrl(0, 1, r + abort_offset);
    note($sformatf("rst_n low for %0d cycles from R %s %0d%s, first access in cycle %0d", length,
                   (offset < 0) ? "-" : "+", (offset < 0) ? -offset : offset,
                   (abort_offset >= 0) ? $sformatf(", abort at R + %0d", abort_offset) : "",
                   cut + length + 1));
    reset_pulse(cut, length);
    force_valid_at[cut+length] = 1;
    first = first_access(index, cut + length + 1);
    wait_txn(first);
    if (first.lost) error("the access in the first cycle after reset was lost");
    wait_session();

    // Every register is back at reset, so configure again and run to the end
    write(REG_IRQ_ENABLE, $urandom);
    size_cores(u.shift_length, 1);
    configure(u);
    valid_mode = valid_e'($urandom_range(3));
    session(-1, index % 4 == 0);
  endtask

  // Abort at every cycle that the reference marks and restart in the first cycle that
  // the drain allows. Every other abort is written together with START.
  task test_abort_meet();
    setup_t u = meet_setup();
    int runs = 0;
    mask_mode = 1;
    size_cores(u.shift_length, 1);
    configure(u);
    reference_run();
    foreach (ref_points[i]) begin
      longint offset = ref_points[i];
      longint r;
      longint q;
      bit both;
      apb_txn go;
      apb_txn stop;
      apb_txn again;
      if (offset < 3 || offset > ref_e) continue;
      both = i % 2 == 1 && offset < ref_e - 1;
      wait_apb_idle();
      r = vif.cycle + 3;
      q = r + offset;
      valid_mode = VALID_FULL;
      next_stream = make_stream($urandom, mask_mode, VALID_FULL);
      go = post_ctrl(1, 0, r);
      stop = post_ctrl(both, 1, q);
      note($sformatf("abort%s at R + %0d (E = R + %0d)", both ? " with START" : "", offset, ref_e));
      wait_txn(stop);
      if (offset < ref_e - 1 && sess.q != q) error($sformatf("abort at R + %0d did not act", offset));
      if (offset >= ref_e - 1 && sess.q >= 0) error($sformatf("abort at R + %0d acted after E", offset));

      // Restart in the first cycle after the drain, under random gaps
      valid_mode = valid_e'($urandom_range(3));
      next_stream = make_stream($urandom, mask_mode, valid_mode);
      again = post_ctrl(1, 0, q + 1 + latency);
      wait_txn(again);
      if (sess.r != again.decision) error($sformatf("restart after the abort at R + %0d not accepted", offset));
      wait_session();
      check_counts(sess);
      read(REG_IRQ_STATUS, last_read);
      write(REG_IRQ_STATUS, 32'h1F);
      if (runs % 6 == 0) read_all();
      runs++;
    end
    note($sformatf("%0d aborts placed", runs));
    read_all();
  endtask

  // A W1C of IRQ_STATUS one edge before, at and one edge after each event, with all
  // bytes or with byte 0 off, an IRQ_ENABLE write, and reads of the registers that the
  // event changes, decided in the cycle before, of and after the change. An ignored
  // start cannot meet a W1C at one edge, because APB decisions are three cycles apart,
  // so its W1C comes at the earliest edge after.
  task test_irq_meet();
    setup_t u = meet_setup();
    int compare_host = 0;
    string kinds[8] = '{"W1C", "W1C with byte 0 off", "IRQ_ENABLE write", "STATUS read",
                        "IRQ_STATUS read", "HOST_STATUS read", "CFG_ERROR read",
                        "PROGRESS read"};
    mask_mode = 0;
    size_cores(u.shift_length, 0);
    configure(u);
    reference_run();
    for (int kind = 0; kind < 8; kind++) begin
      for (longint delta = -2; delta <= 0; delta++) begin
        longint r;
        apb_txn go;
        apb_txn stop;
        apb_txn meet;
        bit failing = delta != -1;

        // DONE, and FAIL with it, at E
        wait_apb_idle();
        r = vif.cycle + 3;
        next_stream = make_stream($urandom, mask_mode, VALID_FULL);
        if (failing) begin
          flip_expected(next_stream, compare_host, longint'(u.patterns + 1) * u.shift_length - 1, 0);
        end
        go = post_ctrl(1, 0, r);
        meet = irq_write(kind, r + ref_e + delta);
        note($sformatf("%s at E %s %0d, session %s", kinds[kind], (delta < 0) ? "-" : "+",
                       (delta < 0) ? -delta : delta, failing ? "fails" : "passes"));
        wait_txn(meet);
        wait_session();
        read(REG_IRQ_STATUS, last_read);

        // ABORT at the end of the drain
        wait_apb_idle();
        r = vif.cycle + 3;
        next_stream = make_stream($urandom, mask_mode, VALID_FULL);
        go = post_ctrl(1, 0, r);
        stop = post_ctrl(0, 1, r + ref_a + 1);
        meet = irq_write(kind, r + ref_a + 1 + 2 + latency + delta);
        note($sformatf("%s at the end of the drain %s %0d", kinds[kind], (delta < 0) ? "-" : "+",
                       (delta < 0) ? -delta : delta));
        wait_txn(meet);
        wait_session();
        read(REG_IRQ_STATUS, last_read);

        // CFG_ERR, DONE and FAIL at K of a refused start
        write(REG_CAPTURE, 32'(u.pulses) << 8);
        wait_apb_idle();
        r = vif.cycle + 3;
        go = post_ctrl(1, 0, r);
        meet = irq_write(kind, r + build.num_hosts + 4 + delta);
        note($sformatf("%s at K %s %0d of a refused start", kinds[kind], (delta < 0) ? "-" : "+",
                       (delta < 0) ? -delta : delta));
        wait_txn(meet);
        wait_session();
        read(REG_IRQ_STATUS, last_read);
        write(REG_CAPTURE, 32'(u.settle) | (32'(u.pulses) << 8));
      end
    end

    // START_IGNORED and the earliest W1C after it
    begin
      longint r;
      apb_txn go;
      apb_txn again;
      apb_txn meet;
      wait_apb_idle();
      r = vif.cycle + 3;
      next_stream = make_stream($urandom, mask_mode, VALID_FULL);
      go = post_ctrl(1, 0, r);
      again = post_ctrl(1, 0, r + 3);
      meet = post(REG_IRQ_STATUS, 1, 32'h1F, r + 6);
      note("W1C at the first edge after START_IGNORED is set");
      wait_txn(meet);
      read(REG_STATUS, last_read);
      wait_session();
    end
    read_all();
  endtask

  function apb_txn irq_write(int kind, longint decision);
    apb_txn t;
    case (kind)
      0, 1: begin
        t = post(REG_IRQ_STATUS, 1, 32'h1F, decision);
        if (kind == 1) t.strb = 4'b1110;
        return t;
      end
      2: return post(REG_IRQ_ENABLE, 1, $urandom, decision);
      3: return post(REG_STATUS, 0, 0, decision);
      4: return post(REG_IRQ_STATUS, 0, 0, decision);
      5: return post(REG_RESULT_BASE + 16'(32 * (build.num_hosts - 1)), 0, 0, decision);
      6: return post(REG_CFG_ERROR, 0, 0, decision);
      default: return post(REG_PROGRESS, 0, 0, decision);
    endcase
  endfunction

  // Writes, starts and aborts in the last busy and the first idle cycle of a refused
  // start, of an abort's drain and of a session, and in the earliest cycle after a start
  task test_busy_edges();
    setup_t u = meet_setup();
    bit [31:0] capture_value = 32'(u.settle) | (32'(u.pulses) << 8);
    longint check_cycles = build.num_hosts + 4;
    longint r;
    longint q;
    apb_txn go;
    apb_txn t;
    apb_txn again;
    mask_mode = 1;
    size_cores(u.shift_length, 0);
    configure(u);
    reference_run();

    // Refused start: SETTLE of zero
    write(REG_CAPTURE, 32'(u.pulses) << 8);
    for (int n = 0; n < 6; n++) begin
      wait_apb_idle();
      r = vif.cycle + 3;
      go = post_ctrl(1, 0, r);
      wait_txn(go);
      case (n)
        0: begin
          note("refused start: configuration write in K - 1 refused");
          t = post(REG_CAPTURE, 1, capture_value, r + check_cycles - 1);
          wait_txn(t);
          if (!t.slverr) error("configuration write in K - 1 of a refused start accepted");
        end
        1: begin
          note("refused start: configuration write in K accepted, start three cycles later");
          t = post(REG_CAPTURE, 1, capture_value, r + check_cycles);
          wait_txn(t);
          if (t.slverr) error("configuration write in K of a refused start refused");
          next_stream = make_stream($urandom, mask_mode, VALID_FULL);
          again = post_ctrl(1, 0, t.decision + 3);
          wait_txn(again);
          if (sess.r != again.decision || sess.refused) error("start after the fix not accepted");
          wait_session();
          check_counts(sess);
          write(REG_CAPTURE, 32'(u.pulses) << 8);
        end
        2: begin
          note("refused start: start arbitrated in K - 1 ignored, flagged with CFG_ERR");
          again = post_ctrl(1, 0, r + check_cycles - 2);
          wait_txn(again);
          if (sess.r != r) error("start arbitrated in K - 1 accepted");
        end
        3: begin
          note("refused start: start arbitrated in K accepted and refused again");
          again = post_ctrl(1, 0, r + check_cycles - 1);
          wait_txn(again);
          if (sess.r != again.decision) error("start arbitrated in K of a refused start not accepted");
        end
        4: begin
          note("refused start: abort arbitrated in K - 1 acts and hides the causes");
          t = post_ctrl(0, 1, r + check_cycles - 2);
          wait_txn(t);
          if (sess.q != t.decision) error("abort arbitrated in K - 1 did not act");
        end
        default: begin
          note("refused start: abort arbitrated in K does nothing");
          t = post_ctrl(0, 1, r + check_cycles - 1);
          wait_txn(t);
          if (sess.q >= 0) error("abort arbitrated in K acted");
        end
      endcase
      wait_session();
      read(REG_STATUS, last_read);
      read(REG_CFG_ERROR, last_read);
    end
    write(REG_CAPTURE, capture_value);

    // Drain of an abort
    for (int n = 0; n < 5; n++) begin
      wait_apb_idle();
      r = vif.cycle + 3;
      q = r + ref_a + 1;
      next_stream = make_stream($urandom, mask_mode, VALID_FULL);
      go = post_ctrl(1, 0, r);
      void'(post_ctrl(0, 1, q));
      wait_txn(go);
      case (n)
        0: begin
          note("drain: configuration write in its last cycle refused");
          t = post(REG_PATTERNS, 1, 32'(u.patterns), q + 1 + latency);
          wait_txn(t);
          if (!t.slverr) error("configuration write in the last drain cycle accepted");
        end
        1: begin
          note("drain: configuration write in the first idle cycle accepted, start three cycles later");
          t = post(REG_PATTERNS, 1, 32'(u.patterns), q + 2 + latency);
          wait_txn(t);
          if (t.slverr) error("configuration write in the first idle cycle after a drain refused");
          next_stream = make_stream($urandom, mask_mode, VALID_FULL);
          again = post_ctrl(1, 0, t.decision + 3);
          wait_txn(again);
          if (sess.r != again.decision) error("start after the drain not accepted");
        end
        2: begin
          note("drain: start arbitrated in its last cycle ignored");
          again = post_ctrl(1, 0, q + latency);
          wait_txn(again);
          if (sess.r == again.decision) error("start in the drain accepted");
        end
        3: begin
          note("drain: start arbitrated in the first idle cycle accepted");
          next_stream = make_stream($urandom, mask_mode, VALID_FULL);
          again = post_ctrl(1, 0, q + 1 + latency);
          wait_txn(again);
          if (sess.r != again.decision) error("start in the first idle cycle after a drain not accepted");
        end
        default: begin
          note("drain: START with ABORT in its last cycle does nothing but flag the start");
          again = post_ctrl(1, 1, q + latency);
          wait_txn(again);
        end
      endcase
      wait_session();
      read(REG_STATUS, last_read);
    end

    // End of a session
    for (int n = 0; n < 7; n++) begin
      wait_apb_idle();
      r = vif.cycle + 3;
      next_stream = make_stream($urandom, mask_mode, VALID_FULL);
      go = post_ctrl(1, 0, r);
      wait_txn(go);
      case (n)
        0: begin
          note("configuration write in R + 3, the earliest after a start, refused");
          t = post(REG_PATTERNS, 1, 32'(u.patterns), r + 3);
          wait_txn(t);
          if (!t.slverr) error("configuration write in R + 3 accepted");
        end
        1: begin
          note("configuration write in E accepted, start three cycles later");
          t = post(REG_PATTERNS, 1, 32'(u.patterns), r + ref_e);
          wait_txn(t);
          if (t.slverr) error("configuration write in E refused");
          next_stream = make_stream($urandom, mask_mode, VALID_FULL);
          again = post_ctrl(1, 0, t.decision + 3);
          wait_txn(again);
          if (sess.r != again.decision) error("start three cycles after E not accepted");
        end
        2: begin
          note("START with ABORT arbitrated in E - 1: the abort acts and the start is flagged");
          t = post_ctrl(1, 1, r + ref_e - 2);
          wait_txn(t);
          if (sess.q != t.decision) error("START with ABORT in E - 1 did not abort");
        end
        3: begin
          note("START with ABORT arbitrated in E: a start on an idle block");
          next_stream = make_stream($urandom, mask_mode, VALID_FULL);
          t = post_ctrl(1, 1, r + ref_e - 1);
          wait_txn(t);
          if (sess.r != t.decision) error("START with ABORT in E not accepted as a start");
        end
        4: begin
          note("abort after done does nothing and done holds");
          t = post_ctrl(0, 1, r + ref_e + 2);
          wait_txn(t);
          if (sess.q >= 0) error("abort after done acted");
        end
        5: begin
          note("START with byte 0 off does nothing, ABORT with byte 0 off does nothing");
          t = post_ctrl(1, 1, r + 3);
          t.strb = 4'b1110;
          again = post_ctrl(0, 1, r + ref_a + 2);
          again.strb = 4'b1110;
          wait_txn(again);
          if (sess.q >= 0) error("ABORT with byte 0 off acted");
        end
        default: begin
          note("configuration write in E - 1 refused");
          t = post(REG_PATTERNS, 1, 32'(u.patterns), r + ref_e - 1);
          wait_txn(t);
          if (!t.slverr) error("configuration write in E - 1 accepted");
        end
      endcase
      wait_session();
      read(REG_STATUS, last_read);
    end
    read_all();
  endtask

  // Sessions back to back: the next start arbitrated in E, a configuration write in E
  // with the start three cycles later, a refused start fixed in K, and new
  // configurations from the first idle cycle after an abort
  task test_back_to_back();
    setup_t u = meet_setup();
    longint r;
    apb_txn t;
    apb_txn again;
    int window_max = capture_window(4, 4);
    mask_mode = $urandom_range(1);

    // Room for the largest window, so that SETTLE and CAPTURE_PULSES can change alone
    u.capture_packets = (window_max * build.bus_width + u.packet_bits - 1) / u.packet_bits - 1;
    size_cores(1, 0);
    configure(u);
    valid_mode = VALID_FULL;
    next_stream = make_stream($urandom, mask_mode, valid_mode);
    start(r);
    for (int n = 0; n < 4; n++) begin
      while (sess.e < 0) wait_cycles(1);
      valid_mode = valid_e'(n % 4);
      next_stream = make_stream($urandom, mask_mode, valid_mode);
      note($sformatf("next start arbitrated in E = %0d, same configuration", sess.e));
      again = post_ctrl(1, 0, sess.e - 1);
      wait_txn(again);
      if (sess.r != again.decision) error("start arbitrated in E not accepted");
    end

    // One field changed in E, started three cycles later
    for (int n = 0; n < 6; n++) begin
      bit [15:0] addr;
      bit [31:0] value;
      int h = $urandom_range(build.num_hosts - 1);
      while (sess.e < 0) wait_cycles(1);
      case (n % 3)
        0: begin
          u.patterns = $urandom_range(4, 1);
          addr = REG_PATTERNS;
          value = 32'(u.patterns);
        end
        1: begin
          u.settle = $urandom_range(4, 1);
          u.pulses = $urandom_range(4, 1);
          addr = REG_CAPTURE;
          value = 32'(u.settle) | (32'(u.pulses) << 8);
        end
        default: begin
          u.mode[h] = (u.mode[h] == MODE_UNLOAD) ? MODE_COMPARE : MODE_UNLOAD;
          addr = REG_HOST_BASE + 16'(16 * h) + REG_HOST_CFG;
          value = 32'(u.mode[h]) | (32'(u.in_bits[h]) << 8) | (32'(u.out_bits[h]) << 16);
        end
      endcase
      note($sformatf("write 0x%03h in E = %0d, start three cycles later", addr, sess.e));
      t = post(addr, 1, value, sess.e);
      wait_txn(t);
      if (t.slverr) error("configuration write in E refused");
      valid_mode = valid_e'($urandom_range(3));
      next_stream = make_stream($urandom, mask_mode, valid_mode);
      again = post_ctrl(1, 0, t.decision + 3);
      wait_txn(again);
      if (sess.r != again.decision) error("start after the write in E not accepted");
    end

    // New configurations from the first idle cycle after an abort
    for (int n = 0; n < 4; n++) begin
      setup_t v = empty_setup();
      longint q;
      for (int h = 0; h < build.num_hosts; h++) begin
        if ($urandom_range(2) != 0 || h == n % build.num_hosts) random_host(v, h, $urandom_range(2, 1));
      end
      v.shift_length = $urandom_range(6, 1);
      v.patterns = $urandom_range(3, 1);
      v.settle = $urandom_range(5, 1);
      v.pulses = $urandom_range(4, 1);
      v.packet_bits = 0;
      place(v, 3);
      v.capture_packets = min_capture_packets(v) + $urandom_range(1);
      wait_apb_idle();
      while (busy(vif.cycle) && sess.host[sess.lowest_active].shifts_seen < 1 + n) wait_cycles(1);
      q = vif.cycle + 2;
      t = post_ctrl(0, 1, q);
      wait_txn(t);
      t = post(REG_SHIFT_LENGTH, 1, 32'(v.shift_length), q + 2 + latency);
      note($sformatf("abort at %0d, then a new configuration from cycle %0d", q, q + 2 + latency));
      wait_txn(t);
      if (t.slverr) error("configuration write in the first idle cycle after an abort refused");
      size_cores(1, 0);
      configure(v);
      valid_mode = valid_e'($urandom_range(3));
      next_stream = make_stream($urandom, mask_mode, valid_mode);
      start(r);
      if (sess.refused) error("new configuration refused");
    end
    wait_session();
    check_counts(sess);
    read_all();
  endtask

  // Largest and smallest legal values of every field, together
  task test_field_extremes();
    setup_t u;
    bit [31:0] expected;
    int last = build.num_hosts - 1;

    // Legal extremes beside one refused field, so that CFG_ERROR holds that cause alone
    u = extreme_setup(1);
    u.patterns = MAX_PATTERNS;
    u.shift_length = MAX_SHIFT_LENGTH;
    u.capture_packets = (1 << CAPTURE_PACKETS_WIDTH) - 1;
    u.pulses = 0;
    refuse_exactly(u, 32'h1 << ERR_PULSES, "largest PATTERNS, SHIFT_LENGTH and CAPTURE_PACKETS");
    u = extreme_setup(1);
    u.patterns = MAX_PATTERNS;
    u.settle = 0;
    refuse_exactly(u, 32'h1 << ERR_SETTLE, "largest slices and packet, no SETTLE");
    u = extreme_setup(0);
    u.mode[last] = MODE_RESERVED;
    expected = 32'h1 << ERR_MODE;
    if (build.num_hosts == 1) expected |= 32'h1 << ERR_NO_HOST;
    refuse_exactly(u, expected, "smallest fields beside MODE 3");

    // A one-bit slice at the largest OFFSET that the packet allows
    u = empty_setup();
    u.mode[last] = MODE_UNLOAD;
    u.packet_bits = build.max_packet_bits;
    u.offset[last] = build.max_packet_bits - 1;
    u.shift_length = 1;
    u.patterns = 1;
    u.capture_packets = min_capture_packets(u);
    note($sformatf("one-bit slice at OFFSET %0d", u.offset[last]));
    size_cores(1, 0);
    configure(u);
    session();
    if (sess.refused) error("a slice ending at PACKET_BITS refused");

    // Sessions at the largest and smallest values together
    for (int n = 0; n < 2; n++) begin
      u = extreme_setup(n);
      note($sformatf("%s legal values", (n == 0) ? "smallest" : "largest"));
      size_cores(u.shift_length, 0);
      configure(u);
      valid_mode = (n == 0) ? VALID_FULL : VALID_RANDOM;
      session();
      if (sess.refused) error($sformatf("extreme configuration refused, CFG_ERROR 0x%03h", sess.cfg_error));
    end

    // The longest load beside the longest window
    u = extreme_setup(0);
    u.shift_length = MAX_SHIFT_LENGTH;
    u.settle = 255;
    u.pulses = MAX_PULSES;
    u.capture_packets = min_capture_packets(u);
    note($sformatf("SHIFT_LENGTH %0d with SETTLE 255 and four pulses", u.shift_length));
    size_cores(u.shift_length, 1);
    configure(u);
    valid_mode = VALID_FULL;
    session_failing_last(u);

    // The most capture packets, and many patterns of one shift
    u = extreme_setup(0);
    u.capture_packets = (1 << CAPTURE_PACKETS_WIDTH) - 1;
    note($sformatf("CAPTURE_PACKETS %0d", u.capture_packets));
    size_cores(1, 0);
    configure(u);
    session(-1, 0);
    u = extreme_setup(0);
    u.patterns = 600;
    note($sformatf("PATTERNS %0d of one shift", u.patterns));
    configure(u);
    session_failing_last(u);
    if (progress != 600) error($sformatf("PROGRESS %0d after 600 patterns", progress));

    // No capture packet at all, the packet alone covering the window
    u = extreme_setup(0);
    u.packet_bits = capture_window(u.settle, u.pulses) * build.bus_width;
    if (u.packet_bits <= build.max_packet_bits) begin
      u.offset[last] = u.packet_bits - 3;
      u.capture_packets = 0;
      note($sformatf("CAPTURE_PACKETS 0 with PACKET_BITS %0d", u.packet_bits));
      configure(u);
      session();
      if (sess.refused) error("CAPTURE_PACKETS 0 refused at the window equality");
    end
  endtask

  // Run the staged session with every mask bit set and one expected bit wrong in the
  // last sample of the last compare host, so that the first-fail record holds the
  // largest pattern and shift of the session
  task session_failing_last(setup_t u);
    int h = -1;
    int saved = mask_mode;
    longint r;
    longint last = longint'(u.patterns + 1) * u.shift_length - 1;
    for (int g = 0; g < build.num_hosts; g++) if (u.mode[g] == MODE_COMPARE) h = g;
    mask_mode = 0;
    next_stream = make_stream($urandom, mask_mode, valid_mode);
    if (h >= 0) begin
      flip_expected(next_stream, h, last, 0);
      note($sformatf("host %0d fails its last compare, pattern %0d shift %0d", h, u.patterns - 1,
                     u.shift_length - 1));
    end
    start(r);
    wait_session();
    check_counts(sess);
    mask_mode = saved;
    if (h >= 0 && (sess.host[h].first_pattern != 32'(u.patterns - 1) ||
                   sess.host[h].first_shift != 32'(u.shift_length - 1))) begin
      error($sformatf("host %0d first failure at pattern %0d shift %0d", h, sess.host[h].first_pattern,
                      sess.host[h].first_shift));
    end
    read_all();
  endtask

  // Smallest (0) or largest (1) legal values: one-lane slices at both ends of a packet of
  // BUS_WIDTH, or every lane of every host with the last slice ending at MAX_PACKET_BITS
  function setup_t extreme_setup(int largest);
    setup_t u = empty_setup();
    int last = build.num_hosts - 1;
    if (largest == 0) begin
      u.packet_bits = build.bus_width;
      u.mode[0] = MODE_UNLOAD;
      if (build.num_hosts > 1) begin
        u.mode[last] = MODE_COMPARE;
        u.offset[last] = build.bus_width - 3;
      end
      u.shift_length = 1;
      u.patterns = 1;
      u.settle = 1;
      u.pulses = 1;
    end else begin
      int at = 0;
      for (int h = 0; h < build.num_hosts; h++) begin
        u.mode[h] = (h % 2 == 0) ? MODE_COMPARE : MODE_UNLOAD;
        u.in_bits[h] = build.in_lanes[h];
        u.out_bits[h] = build.out_lanes[h];
        u.offset[h] = at;
        at += slice_of(u, h);
      end
      u.packet_bits = build.max_packet_bits;
      if (at > u.packet_bits) fail("the widest slices do not fit MAX_PACKET_BITS");
      for (int h = 0; h < build.num_hosts; h++) u.offset[h] += u.packet_bits - at;
      u.shift_length = 2;
      u.patterns = 2;
      u.settle = 255;
      u.pulses = MAX_PULSES;
    end
    u.capture_packets = min_capture_packets(u);
    return u;
  endfunction

  // A setup of another access in the decision cycle of two accesses in five, around
  // the register map and mixed sessions
  task test_apb_stray();
    stray_percent = 40;
    test_registers();
    test_modes("mixed");
    test_busy_writes();
    read_all();
  endtask

  // A field value at a boundary: zero, one, the largest legal value, one above, the
  // largest that the field holds, or any value
  function int raw_field(int legal, int bits);
    case ($urandom_range(5))
      0: return 0;
      1: return 1;
      2: return legal;
      3: return legal + 1;
      4: return (1 << bits) - 1;
      default: return $urandom_range((1 << bits) - 1);
    endcase
  endfunction

  // Raw field values at and past their limits, where slice ends, overlaps and the window
  // product reach past any legal value. Every cause is taken on the values as written, so
  // the causes must equal the model's. Configurations that the check accepts are skipped,
  // because they could need a stream of any length.
  task test_cfg_fields(int rounds);
    int refused = 0;
    for (int n = 0; n < rounds; n++) begin
      setup_t u = meet_setup();
      bit [31:0] expected;

      // Every field raw in odd rounds, one or two fields of a legal setup in even rounds
      for (int change = 0; change < ((n % 2 == 1) ? 1 : $urandom_range(2, 1)); change++) begin
        int field = (n % 2 == 1) ? -1 : $urandom_range(9);
        int h = $urandom_range(build.num_hosts - 1);
        if (field < 0 || field == 0) u.packet_bits = raw_field(build.max_packet_bits, PACKET_BITS_WIDTH);
        if (field < 0 || field == 1) u.shift_length = raw_field(MAX_SHIFT_LENGTH, SHIFT_LENGTH_WIDTH);
        if (field < 0 || field == 2) begin
          u.capture_packets = raw_field((1 << CAPTURE_PACKETS_WIDTH) - 1, CAPTURE_PACKETS_WIDTH);
        end
        if (field < 0 || field == 3) u.patterns = raw_field(MAX_PATTERNS, PATTERNS_WIDTH);
        if (field < 0 || field == 4) u.settle = raw_field(255, SETTLE_WIDTH);
        if (field < 0 || field == 5) u.pulses = raw_field(MAX_PULSES, PULSES_WIDTH);
        for (int g = 0; g < build.num_hosts; g++) begin
          if (field >= 0 && g != h) continue;
          if (field < 0 || field == 6) u.mode[g] = $urandom_range(3);
          if (field < 0 || field == 7) u.offset[g] = raw_field(build.max_packet_bits - 1, OFFSET_WIDTH);
          if (field < 0 || field == 8) u.in_bits[g] = raw_field(build.in_lanes[g], LANE_COUNT_WIDTH);
          if (field < 0 || field == 9) u.out_bits[g] = raw_field(build.out_lanes[g], LANE_COUNT_WIDTH);
        end
      end
      configure(u);
      mdl_config();
      expected = 32'(ssm_cfg_check());
      if (expected == 0) continue;
      refuse_exactly(u, expected, $sformatf("raw fields, model CFG_ERROR 0x%03h", expected));
      refused++;
    end
    note($sformatf("%0d of %0d raw configurations refused and checked", refused, rounds));
    read_all();
  endtask

  task refuse_exactly(setup_t u, bit [31:0] expected, string what);
    note($sformatf("refused start: %s", what));
    configure(u);
    session(-1, 0);
    if (!sess.refused || sess.cfg_error != expected) begin
      error($sformatf("%s: CFG_ERROR 0x%03h, expected 0x%03h", what, sess.cfg_error, expected));
    end
    read(REG_CFG_ERROR, last_read);
  endtask

  // Compare hosts of different lane counts on one slice, with IN_BITS and OUT_BITS that
  // every host's lanes allow. The expected bits come from one host's core, so the hosts
  // of another core shape fail where their samples differ, as the model predicts.
  task test_broadcast_lanes();
    int least_in = 32;
    int least_out = 32;
    int widest = 0;
    int narrow = 0;
    for (int h = 0; h < build.num_hosts; h++) begin
      if (build.in_lanes[h] < least_in) least_in = build.in_lanes[h];
      if (build.out_lanes[h] < least_out) least_out = build.out_lanes[h];
      if (build.in_lanes[h] > build.in_lanes[widest]) widest = h;
      if (build.in_lanes[h] < build.in_lanes[narrow]) narrow = h;
    end
    if (widest == narrow) note("every host of this build has the same lanes");
    for (int round = 0; round < 4; round++) begin
      setup_t u = empty_setup();
      int base = $urandom_range(3);
      int source = (round % 2 == 0) ? widest : narrow;
      for (int h = 0; h < build.num_hosts; h++) begin
        u.mode[h] = MODE_COMPARE;
        u.offset[h] = base;
        u.in_bits[h] = (round == 0) ? least_in : $urandom_range(least_in, 1);
        u.out_bits[h] = (round == 0) ? least_out : $urandom_range(least_out, 1);
        if (round == 2) u.offset[h] = base + $urandom_range(2);
      end

      // Round 3 keeps one host in unload mode beside the shared slice
      if (round == 3 && build.num_hosts > 2) begin
        int apart = build.num_hosts - 1;
        if (apart == source) apart--;
        random_host(u, apart, MODE_UNLOAD);
        u.offset[apart] = base + 3 * 32 + 1;
      end
      u.packet_bits = slice_total(u) + $urandom_range(3);
      if (u.packet_bits < build.bus_width) u.packet_bits = build.bus_width;
      u.shift_length = $urandom_range(5, 2);
      u.patterns = $urandom_range(3, 2);
      u.settle = $urandom_range(3, 1);
      u.pulses = $urandom_range(4, 1);
      u.capture_packets = min_capture_packets(u);
      mask_mode = (round == 0) ? 0 : 1;
      size_cores(u.shift_length, 0);
      for (int h = 0; h < build.num_hosts; h++) ssm_core_fill(h, 32'h5A5A);
      configure(u);
      note($sformatf("round %0d: every compare host from bit %0d, expected bits of host %0d",
                     round, base, source));
      next_stream = make_stream($urandom, mask_mode, VALID_RANDOM, source);
      begin
        longint r;
        start(r);
      end
      wait_session();
      check_counts(sess);
      if (sess.host[source].failed) error($sformatf("host %0d failed its own expected bits", source));
      report_session(sess);
      read_all();
    end

    // IN_BITS above the narrowest host's lanes on the shared slice is refused
    if (least_in < 32) begin
      setup_t u = empty_setup();
      for (int h = 0; h < build.num_hosts; h++) begin
        u.mode[h] = MODE_COMPARE;
        u.in_bits[h] = least_in + 1;
        u.out_bits[h] = 1;
        u.offset[h] = 0;
      end
      u.packet_bits = slice_total(u);
      if (u.packet_bits < build.bus_width) u.packet_bits = build.bus_width;
      u.shift_length = 2;
      u.patterns = 1;
      u.capture_packets = min_capture_packets(u);
      refuse_exactly(u, 32'h1 << ERR_LANES, "IN_BITS above the narrowest host's lanes");
    end
  endtask

  // Long random run: random configurations, overlapping compare slices, gaps, masks,
  // aborts, resets, back-to-back starts, refused starts, and requests while busy
  task test_soak(int sessions);
    string actions[8] = '{"abort", "reset", "reads", "busy requests", "back to back", "refused",
                          "plain", "plain"};
    void'($value$plusargs("sessions=%d", sessions));
    for (int n = 0; n < sessions; n++) begin
      setup_t u = empty_setup();
      int active_hosts = 0;
      int action = $urandom_range(7);
      int source = -1;
      longint r;
      for (int h = 0; h < build.num_hosts; h++) begin
        int mode = $urandom_range(2);
        if (mode != MODE_OFF) begin
          random_host(u, h, mode);
          active_hosts++;
        end
      end
      if (active_hosts == 0) random_host(u, $urandom_range(build.num_hosts - 1), MODE_UNLOAD);
      u.shift_length = $urandom_range(16, 1);
      u.patterns = $urandom_range(6, 1);
      u.settle = $urandom_range(6, 1);
      u.pulses = $urandom_range(4, 1);
      u.packet_bits = 0;
      place(u, 4);

      // Move compare hosts onto the first compare slice now and then
      if ($urandom_range(3) == 0) begin
        for (int h = 0; h < build.num_hosts; h++) begin
          if (u.mode[h] != MODE_COMPARE) continue;
          if (source < 0) source = h;
          else u.offset[h] = u.offset[source] + $urandom_range(1);
        end
      end
      u.packet_bits += $urandom_range(build.bus_width);

      // Now and then one host's widest slice fills nearly the whole packet, so that
      // words hold the end of one slice and the start of the next
      if ($urandom_range(3) == 0) begin
        int h = $urandom_range(build.num_hosts - 1);
        for (int g = 0; g < build.num_hosts; g++) u.mode[g] = MODE_OFF;
        source = -1;
        u.mode[h] = $urandom_range(2, 1);
        u.in_bits[h] = build.in_lanes[h];
        u.out_bits[h] = build.out_lanes[h];
        u.offset[h] = $urandom_range(1);
        u.packet_bits = u.offset[h] + slice_of(u, h) + $urandom_range(2);
        if (u.packet_bits < build.bus_width) u.packet_bits = build.bus_width + $urandom_range(2);
      end
      if (u.packet_bits > build.max_packet_bits) u.packet_bits = build.max_packet_bits;
      u.capture_packets = min_capture_packets(u) + $urandom_range(2);
      if (action == 5) begin
        case ($urandom_range(3))
          0: u.settle = 0;
          1: u.capture_packets = (min_capture_packets(u) > 0) ? min_capture_packets(u) - 1 : 0;
          2: u.in_bits[0] = 0;
          default: u.packet_bits = build.bus_width - 1;
        endcase
      end
      valid_mode = valid_e'($urandom_range(3));
      mask_mode = $urandom_range(1);
      size_cores(u.shift_length, $urandom_range(1));
      configure(u);
      note($sformatf("soak session %0d of %0d: %s", n + 1, sessions, actions[action]));
      next_stream = make_stream($urandom, mask_mode, valid_mode, source);
      start(r);
      if (sess.refused) begin
        wait_session();
        continue;
      end
      case (action)
        0: begin
          wait_shifts(sess.lowest_active, $urandom_range(u.shift_length * (u.patterns + 1), 1));
          if (sess.e < 0 || vif.cycle + 3 < sess.e - 1) begin
            apb_txn t = post_ctrl($urandom_range(1), 1, vif.cycle + 2);
            wait_txn(t);
          end
        end
        1: begin
          int length = $urandom_range(3, 1);
          longint span = sess.a - vif.cycle + 2 * sess.total_words + latency;
          longint cut = vif.cycle + 2 + longint'($urandom_range(int'(span)));
          apb_txn first;
          note($sformatf("rst_n low for %0d cycles from cycle %0d", length, cut));
          reset_pulse(cut, length);
          force_valid_at[cut+length] = 1;
          first = first_access($urandom_range(5), cut + length + 1);
          wait_txn(first);
        end
        2: begin
          for (int h = 0; h < build.num_hosts; h++) begin
            for (int k = 0; k < 20; k += 4) read(REG_RESULT_BASE + 16'(32 * h + k), last_read);
          end
          read(REG_PROGRESS, last_read);
          write(REG_IRQ_STATUS, $urandom);
          write(REG_IRQ_ENABLE, $urandom);
        end
        3: begin
          bit slverr;
          longint d;
          if (sess.e < 0 || vif.cycle + 3 < sess.e - 1) begin
            apb_txn t = post_ctrl(1, 0, vif.cycle + 2);
            wait_txn(t);
          end
          apb_write(REG_PACKET_BITS, $urandom, 4'($urandom), -1, slverr, d);
          apb_write(REG_HOST_BASE + 16'(16 * $urandom_range(build.num_hosts - 1)), $urandom,
                    4'hF, -1, slverr, d);
        end
        4: begin
          apb_txn again;
          while (sess.e < 0) wait_cycles(1);
          next_stream = make_stream($urandom, mask_mode, valid_mode, source);
          if (vif.cycle + 1 < sess.e - 1) begin
            again = post_ctrl(1, 0, sess.e - 1);
            wait_txn(again);
          end
        end
        default: ;
      endcase
      wait_session();
      if (sess != null) check_counts(sess);
      if (n % 10 == 9) read_all();
    end
    read_all();
  endtask

  // Every register that read_all reads, in random order
  function void shuffled_reads(ref bit [15:0] addrs[$]);
    addrs = '{REG_ID, REG_BUILD, REG_LATENCY, REG_CTRL, REG_STATUS, REG_CFG_ERROR, REG_PROGRESS,
              REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_PACKET_BITS, REG_SHIFT_LENGTH,
              REG_CAPTURE_PACKETS, REG_PATTERNS, REG_CAPTURE, 16'h00C, 16'h03C, 16'hFFFC,
              REG_HOST_BASE + 16'(16 * build.num_hosts),
              REG_RESULT_BASE + 16'(32 * build.num_hosts)};
    for (int h = 0; h < build.num_hosts; h++) begin
      for (int k = 0; k < 16; k += 4) addrs.push_back(REG_HOST_BASE + 16'(16 * h + k));
      for (int k = 0; k < 32; k += 4) addrs.push_back(REG_RESULT_BASE + 16'(32 * h + k));
    end
    addrs.shuffle();
  endfunction

  // Place a read at decision cycle d with random strobes and write data
  function apb_txn post_read(bit [15:0] addr, longint d);
    apb_txn t = post(addr, 0, $urandom, d);
    t.strb = 4'($urandom);
    return t;
  endfunction

  // Start a session with the staged configuration at a decision cycle of its own
  task post_start(output longint r);
    apb_txn t;
    wait_apb_idle();
    next_stream = make_stream($urandom, mask_mode, valid_mode);
    r = vif.cycle + 4;
    t = post_ctrl(1, 0, r);
    wait_txn(t);
  endtask

  // Reads decided while STATUS.BUSY is high, each checked against the prediction: at random
  // cycles of running sessions, in the drain of an abort and in the check of a refused start
  task test_reads_busy();
    setup_t u = base_setup();
    bit [15:0] pending[$];
    apb_txn t;
    longint r;
    longint q;
    int reads;
    u.shift_length = 6;
    u.patterns = 8;
    size_cores(u.shift_length, 0);
    configure(u);

    note("reads at random cycles of running sessions");
    shuffled_reads(pending);
    reads = 0;
    while (pending.size() > 0) begin
      post_start(r);
      wait_until(r + 2);
      while (pending.size() > 0 && busy(vif.cycle)) begin
        bit [15:0] addr = pending.pop_front();
        t = post_read(addr, vif.cycle + 3 + longint'($urandom_range(12)));
        wait_txn(t);
        if (busy(t.decision) && !draining(t.decision)) reads++;
        else pending.push_back(addr);
      end
      wait_session();
      check_counts(sess);
    end
    note($sformatf("%0d reads decided in running sessions", reads));

    note("reads in the drain of an abort");
    shuffled_reads(pending);
    reads = 0;
    while (pending.size() > 0) begin
      apb_txn drain_reads[$];
      post_start(r);
      q = r + 3 + longint'($urandom_range(40));
      void'(post_ctrl(0, 1, q));
      for (longint d = q + 3 + longint'($urandom_range(2)); d < q + 2 + latency;
           d += 3 + longint'($urandom_range(1))) begin
        if (pending.size() == 0) break;
        drain_reads.push_back(post_read(pending.pop_front(), d));
      end
      wait_apb_idle();
      if (sess.q != q) error($sformatf("abort of cycle %0d did not act", q));
      foreach (drain_reads[i]) begin
        if (!draining(drain_reads[i].decision)) begin
          error($sformatf("read of 0x%03h decided in %0d, outside the drain of the abort of %0d",
                          drain_reads[i].addr, drain_reads[i].decision, q));
        end
        reads++;
      end
      wait_session();
    end
    note($sformatf("%0d reads decided in drains", reads));

    note("reads in the check of a refused start");
    write(REG_PATTERNS, 0);
    shuffled_reads(pending);
    reads = 0;
    while (pending.size() > 0) begin
      longint d;
      bit [15:0] addr = pending.pop_front();
      wait_apb_idle();
      next_stream = make_stream($urandom, mask_mode, valid_mode);
      r = vif.cycle + 4;
      d = r + 3 + longint'($urandom_range(build.num_hosts));
      void'(post_ctrl(1, 0, r));
      t = post_read(addr, d);
      wait_txn(t);
      if (!sess.refused || sess.r != r || !busy(d)) begin
        error($sformatf("read of 0x%03h decided in %0d, outside the check of the start of %0d",
                        addr, d, r));
      end
      reads++;
      wait_session();
    end
    note($sformatf("%0d reads decided in refused starts' checks", reads));

    configure(u);
    session();
  endtask

  // Stray setup of one kind on an access: a CTRL write of START, ABORT or both, a
  // configuration write that would make the check pass, a W1C of every IRQ_STATUS bit,
  // an IRQ_ENABLE write, or a read
  localparam int STRAY_KINDS = 7;

  function void set_stray(apb_txn t, int kind);
    t.stray = 1;
    t.stray_write = 1;
    t.stray_strb = 4'hF;
    t.stray_held = 1'($urandom);
    case (kind)
      0: {t.stray_addr, t.stray_data} = {REG_CTRL, 32'h1 << CTRL_START};
      1: {t.stray_addr, t.stray_data} = {REG_CTRL, 32'h1 << CTRL_ABORT};
      2: begin
        t.stray_addr = REG_CTRL;
        t.stray_data = (32'h1 << CTRL_START) | (32'h1 << CTRL_ABORT);
      end
      3: {t.stray_addr, t.stray_data} = {REG_PATTERNS, 32'd2};
      4: {t.stray_addr, t.stray_data} = {REG_IRQ_STATUS, 32'h1F};
      5: {t.stray_addr, t.stray_data} = {REG_IRQ_ENABLE, ~irq_enable & 32'h1F};
      default: begin
        t.stray_addr = REG_CFG_ERROR;
        t.stray_write = 0;
      end
    endcase
  endfunction

  // Open access of a stray round: a read, a configuration write of the staged value, a
  // W1C, an IRQ_ENABLE write or an abort
  function apb_txn post_open(int kind, longint d);
    bit [15:0] addrs[$];
    case (kind % 5)
      0: begin
        shuffled_reads(addrs);
        return post_read(addrs[0], d);
      end
      1: return post(REG_CAPTURE_PACKETS, 1, staging.capture_packets, d);
      2: return post(REG_IRQ_STATUS, 1, 32'h1F, d);
      3: return post(REG_IRQ_ENABLE, 1, $urandom, d);
      default: return post_ctrl(0, 1, d);
    endcase
  endfunction

  // A setup of another access in the decision cycle of an access decided in every cycle
  // from R + 3, the earliest, to K + 1 of a start, with every kind of stray setup. The
  // start is refused for PATTERNS 0, SHIFT_LENGTH 0 or SETTLE 0 in turn, and accepted
  // and run to its end in every fourth round.
  task test_stray_in_check();
    setup_t u = base_setup();
    int span = build.num_hosts + 4;
    int rounds = 0;
    int refused = 0;
    u.shift_length = 3;
    u.patterns = 2;
    size_cores(u.shift_length, 0);
    configure(u);
    for (int offset = 3; offset <= span + 1; offset++) begin
      for (int kind = 0; kind < STRAY_KINDS; kind++) begin
        bit accept = (rounds % 4 == 3);
        longint r;
        apb_txn t;
        string held_text;
        string start_text;

        // Refuse for one field, and restore the others
        write(REG_PATTERNS, (accept || rounds % 3 != 0) ? u.patterns : 0);
        write(REG_SHIFT_LENGTH, (accept || rounds % 3 != 1) ? u.shift_length : 0);
        write(REG_CAPTURE, (accept || rounds % 3 != 2) ? (u.settle | (u.pulses << 8)) :
                                                          (u.pulses << 8));

        // Start, then place the access with its stray setup
        wait_apb_idle();
        next_stream = make_stream($urandom, mask_mode, valid_mode);
        r = vif.cycle + 4;
        void'(post_ctrl(1, 0, r));
        t = post_open(rounds, r + offset);
        set_stray(t, kind);
        held_text = t.stray_held ? ", held in the completion cycle," : "";
        start_text = accept ? "session" : "refused start";
        note($sformatf("stray setup of kind %0d%s in decision cycle R + %0d of a %s, K = R + %0d",
                       kind, held_text, offset, start_text, span));
        wait_txn(t);
        if (sess == null || sess.r != r) fail("the start of the round was not accepted");
        if (sess.refused == accept) begin
          error($sformatf("start of cycle %0d %s", r, accept ? "refused" : "not refused"));
        end
        if (sess.refused) refused++;
        wait_session();
        check_counts(sess);

        // Read back what a stray setup taken by mistake would change
        read(REG_STATUS, last_read);
        read(REG_IRQ_STATUS, last_read);
        read(REG_CFG_ERROR, last_read);
        read(REG_PATTERNS, last_read);
        read(REG_IRQ_ENABLE, last_read);
        write(REG_IRQ_STATUS, 32'h1F);
        if (rounds % 8 == 7) read_all();
        rounds++;
      end
    end
    note($sformatf("%0d stray setups, %0d in refused starts", rounds, refused));
    read_all();
  endtask

  // Sessions of many patterns. The whole stream of each is held, which at one shift per
  // pattern and a packet of one word is small enough for well over 2^16 patterns.
  localparam int LONG_PATTERNS = 70_000;
  localparam int LONG_WATCHDOG = 2_000_000;

  task test_patterns_long();
    setup_t u;
    int h = -1;
    int last = build.num_hosts - 1;
    longint r;
    longint shifts;
    watchdog_cycles = LONG_WATCHDOG;

    // Run one shift per pattern at full rate with the last compare failing, so that the
    // first-fail record holds the last pattern
    u = extreme_setup(0);
    u.patterns = LONG_PATTERNS;
    size_cores(u.shift_length, 0);
    configure(u);
    valid_mode = VALID_FULL;
    mask_mode = 0;
    for (int g = 0; g < build.num_hosts; g++) if (u.mode[g] == MODE_COMPARE) h = g;
    next_stream = make_stream($urandom, mask_mode, valid_mode);
    shifts = longint'(u.patterns + 1) * u.shift_length;
    if (h >= 0) flip_expected(next_stream, h, shifts - 1, 0);
    note($sformatf("PATTERNS %0d of one shift, %0d words", u.patterns, next_stream.total_words));
    start(r);
    wait_long_session();
    check_counts(sess);
    if (progress != 32'(u.patterns)) begin
      error($sformatf("PROGRESS %0d after %0d patterns", progress, u.patterns));
    end
    if (h >= 0 && (sess.host[h].first_pattern != 32'(u.patterns - 1) ||
                   sess.host[h].fail_count != 1)) begin
      error($sformatf("host %0d first failure at pattern %0d, %0d failing compares", h,
                      sess.host[h].first_pattern, sess.host[h].fail_count));
    end
    read_all();

    // Run a few thousand patterns of a longer load, with wider slices, gaps and masks
    u = empty_setup();
    for (int g = 0; g < build.num_hosts; g++) begin
      random_host(u, g, (g == last) ? MODE_COMPARE : MODE_UNLOAD);
      if (u.in_bits[g] > 4) u.in_bits[g] = 4;
      if (u.out_bits[g] > 4) u.out_bits[g] = 4;
    end
    u.packet_bits = 0;
    place(u, 2);
    u.shift_length = 3;
    u.patterns = 4_100;
    u.settle = 2;
    u.pulses = 2;
    u.capture_packets = min_capture_packets(u) + 1;
    size_cores(u.shift_length, 1);
    configure(u);
    valid_mode = VALID_RANDOM;
    mask_mode = 1;
    next_stream = make_stream($urandom, mask_mode, valid_mode);
    note($sformatf("PATTERNS %0d of %0d shifts under gaps, %0d words", u.patterns,
                   u.shift_length, next_stream.total_words));
    start(r);
    wait_long_session();
    check_counts(sess);
    report_session(sess);
    if (progress != 32'(u.patterns)) begin
      error($sformatf("PROGRESS %0d after %0d patterns", progress, u.patterns));
    end
    read_all();
  endtask

  // Wait for a long session, reporting its progress
  task wait_long_session();
    session_rec s = sess;
    longint report_at = vif.cycle + 50_000;
    while (s.e < 0 && s.q < 0 && s.cut_at < 0 && !s.refused) begin
      wait_cycles(1);
      if (vif.cycle >= report_at) begin
        note($sformatf("%0d of %0d words sent, PROGRESS %0d", s.words_sent, s.total_words,
                       progress));
        report_at += 50_000;
      end
    end
    wait_session();
  endtask

  `include "rlb_ssn_tb_cover_tests.svh"
endclass
