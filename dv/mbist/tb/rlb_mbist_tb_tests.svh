// SRAM BIST top-level tests

class rlb_mbist_tb_tests extends rlb_mbist_tb_env;
  int seed;
  string build_name = "build";
  int faults_added;

  function new(virtual rlb_mbist_tb_if bus, build_t params);
    super.new(bus, params);
  endfunction

  // Describe the build to the model and fill both sides alike
  function void setup_model();
    if (mbm_build(build.num_mems) != 0) fail("model refused the build");
    for (int m = 0; m < build.num_mems; m++) begin
      if (mbm_mem(m, build.rows[m], build.col_mux[m], build.dw[m], build.sr[m], build.si[m],
                  build.rl[m]) != 0) begin
        fail($sformatf("model refused memory %0d", m));
      end
    end
    if (mbm_max_rl() != build.max_rl || mbm_num_bit_bg() != build.num_bit_bg) begin
      fail($sformatf("model MAX_RL %0d NUM_BIT_BG %0d, build %0d %0d", mbm_max_rl(),
                     mbm_num_bit_bg(), build.max_rl, build.num_bit_bg));
    end
    reset_registers();
    if (32'(mbm_background_reset()) != background) begin
      fail($sformatf("model BACKGROUND reset 0x%08h, testbench 0x%08h", mbm_background_reset(),
                     background));
    end
    for (int e = 0; e < 16; e++) begin
      if (32'(mbm_algo_reset(e)) != algo[e]) fail($sformatf("model ALGO[%0d] reset differs", e));
    end
    mbm_fill(seed);
  endfunction

  task main();
    string test;
    if (!$value$plusargs("test=%s", test)) test = "gonogo_clean";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("build=%s", build_name));
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    void'($value$plusargs("error_limit=%d", error_limit));
    verbose = $test$plusargs("verbose");
    name = test;
    process::self().srandom(seed);
    note($sformatf("test %s seed %0d, %0d memories", test, seed, build.num_mems));
    setup_model();
    for (int m = 0; m < 8; m++) begin
      repair_reg[m] = '{0, 0, 0};
      repair_prev[m] = '{0, 0, 0};
    end
    reset_pulse(0, 4);
    repair_reset_pulse(0, 4);
    fork
      run();
    join_none
    wait_until(8);

    case (test)
      "registers": test_registers();
      "lock": test_lock();
      "gonogo_clean": test_gonogo_clean();
      "gonogo_faults": test_gonogo_faults();
      "repair_parallel": test_repair(0);
      "repair_serial": test_repair(1);
      "spare_row_bad": test_bad_spares(1, 0);
      "spare_io_bad": test_bad_spares(0, 1);
      "spare_both_bad": test_bad_spares(1, 1);
      "spare_all_bad": test_bad_spares(2, 2);
      "multibit": test_multibit();
      "first_last": test_first_last();
      "mixed_geometry": test_mixed_geometry();
      "start_busy": test_start_busy();
      "start_tie": test_start_tie();
      "cfg_refused": test_cfg_refused();
      "busy_writes": test_busy_writes();
      "abort_pass": test_abort("pass");
      "abort_pause": test_abort("pause");
      "abort_gap": test_abort("gap");
      "abort_switch": test_abort("switch");
      "abort_retest": test_abort("retest");
      "abort_round": test_abort("round");
      "abort_drain": test_abort("drain");
      "abort_early": test_abort_early();
      "abort_idle": test_abort_idle();
      "reset_mid": test_reset_mid();
      "reset_drain": test_reset_drain();
      "repair_reset_mid": test_repair_reset_mid();
      "reset_access": test_reset_access();
      "log_full": test_log_full();
      "detect_classes": test_detect_classes();
      "intraword_coupling": test_intraword_coupling();
      "retention": test_retention();
      "random": test_random();
      "abort_meet": test_abort_meet();
      "abort_repair_reset": test_abort_repair_reset(0, 5);
      "abort_end_repair_reset": test_abort_repair_reset(6, 6);
      "start_chain": test_start_chain();
      "staging_meet": test_staging_meet();
      "log_pop": test_log_pop();
      "irq_meet": test_irq_meet();
      "retest_failed": test_retest_failed();
      "log_meet": test_log_meet();
      "reset_meet": test_reset_meet();
      "long_element": test_long_element();
      "reset_commit": test_reset_commit();
      "abort_last_cycle": test_abort_last_cycle();
      "log_restart": test_log_restart();
      "chain_writes": test_chain_writes();
      "commit_read": test_commit_read();
      "setup_in_access": test_setup_in_access();
      "setup_in_session": test_setup_in_session();
      "repair_reset_end": test_repair_reset_end();
      "abort_read": test_abort_read();
      "log_full_pop": test_log_full_pop();
      "missed_abort": test_missed_abort();
      "abort_start_tie": test_abort_start_tie();
      "drain_start": test_drain_start();
      "abort_sm_session": test_abort_sm_session();
      "sm_random": test_sm_random();
      "drain_meet": test_drain_meet();
      default: fail($sformatf("unknown test %s", test));
    endcase

    finish();
  endtask

  // Final model checks and the verdict line
  task finish();
    wait_cycles(4);
    if (mbm_dut_errors() != 0) error($sformatf("%0d memory accesses outside the array or order",
                                               mbm_dut_errors()));
    if (mbm_model_errors() != 0) error($sformatf("model error: %s", mbm_error_text()));
    foreach (sm_waiting[i]) error($sformatf("sm_start of cycle %0d has no done", sm_waiting[i].r));
    if (errors != 0) begin
      $display("TEST FAILED %s seed %0d: %0d errors", name, seed, errors);
      $fatal(1, "test failed");
    end
    $display("TEST PASSED %s seed %0d: %0d sessions, %0d cycles", name, seed, sessions_run,
             vif.cycle);
    $finish;
  endtask

  // Session helpers

  function bit [31:0] all_mems();
    return 32'(width_mask(build.num_mems));
  endfunction

  task configure(bit [31:0] cfg, bit [31:0] backgrounds, bit [31:0] pause = 0);
    write(ADDR_SESSION_CFG, cfg);
    write(ADDR_BACKGROUND, backgrounds);
    write(ADDR_PAUSE_CYCLES, pause);
  endtask

  task program_algo(bit [31:0] words[$]);
    foreach (words[e]) write(ADDR_ALGO + 16'(4 * e), words[e]);
  endtask

  function bit [31:0] session_word(bit [7:0] select, bit analysis, bit serial, bit fast_row,
                                   int length);
    return 32'(select) | (32'(analysis) << CFG_ANALYSIS) | (32'(serial) << CFG_SERIAL) |
        (32'(fast_row) << CFG_FAST_ROW) | (32'(length) << 16);
  endfunction

  function bit [31:0] solid_and_bits();
    return 32'h1 | (32'(width_mask(build.num_bit_bg)) << 8);
  endfunction

  task wait_apb_idle();
    while (apb_queue.size() != 0 || apb_state != APB_IDLE) wait_cycles(1);
  endtask

  // Start a predicted session, optionally with a planned abort
  task start(bit from_sm, output session_rec s, input longint abort_at = -1,
             input bit abort_sm = 0);
    longint r;
    wait_apb_idle();
    r = vif.cycle + 6;
    s = predict(r, from_sm, abort_at);
    if (from_sm) begin
      int hold = int'($urandom_range(3, 1));
      for (int n = 0; n < hold; n++) sm_start_at[r+longint'(n)] = 1;
    end else begin
      void'(post(ADDR_CTRL, 1, 32'h1, r));
    end
    if (abort_at >= 0) begin
      if (abort_sm) sm_abort_at[abort_at] = 1;
      else void'(post(ADDR_CTRL, 1, 32'h2, abort_at));
    end
  endtask

  task run_session(bit from_sm = 0, longint abort_at = -1, bit abort_sm = 0);
    session_rec s;
    start(from_sm, s, abort_at, abort_sm);
    wait_until(s.e + 2);
    readback(s);
  endtask

  // Read every result register back against the model and empty the log
  task readback(session_rec s);
    bit [31:0] value;
    longint fail_sum = 0;
    int logged = 0;
    int count;
    bit [31:0] dropped;
    read(ADDR_STATUS, value);
    read(ADDR_CFG_ERROR, value);
    read(ADDR_IRQ_STATUS, value);
    for (int m = 0; m < build.num_mems; m++) begin
      read(ADDR_MEM + 16'(16 * m), value);
      read(ADDR_MEM + 16'(16 * m + 4), value);
      fail_sum += longint'(value);
    end
    read(ADDR_LOG_DROPPED, dropped);
    read(ADDR_LOG_COUNT, value);
    count = int'(value);
    for (int i = 0; i < count; i++) begin
      read(ADDR_LOG_HEAD0, value);
      read(ADDR_LOG_HEAD1, value);
      read(ADDR_LOG_MASK_LO, value);
      read(ADDR_LOG_MASK_HI, value);
      write(ADDR_LOG_POP, 32'h1);
      logged++;
    end
    read(ADDR_LOG_COUNT, value);
    read(ADDR_LOG_HEAD0, value);
    for (int m = 0; m < build.num_mems; m++) begin
      for (int k = 0; k < 4; k++) read(ADDR_REPAIR + 16'(16 * m + 4 * k), value);
    end

    // Check the log identity on what the block reported
    if (s.cut_at < 0 && longint'(logged) + longint'(s.popped) + longint'(dropped) != fail_sum) begin
      error($sformatf("log identity: %0d logged + %0d popped + %0d dropped, MEM_FAILS sum %0d",
                      logged, s.popped, dropped, fail_sum));
    end
    if (s.cut_at < 0) begin
      for (int m = 0; m < build.num_mems; m++) begin
        if (mbm_compare_sides(m) != 0) begin
          error($sformatf("memory %0d: %0d cells differ between the block's memory and the model",
                          m, mbm_compare_sides(m)));
        end
      end
    end
    last_end = s.e;
    note($sformatf("session R=%0d read back: STATUS 0x%02h, fails %0d, logged %0d, dropped %0d",
                   s.r, held_status, fail_sum, logged, dropped));
    report_passes(s);
    write(ADDR_IRQ_STATUS, 32'h3F);
  endtask

  // Print each pass's length against its budget
  function void report_passes(session_rec s);
    if (s.aborted || s.cfg_error != 0 || s.cut_at >= 0) return;
    for (int i = 0; i < pass_first.size(); i++) begin
      longint next = (i + 1 < pass_first.size()) ? pass_first[i+1] : s.e;
      longint length = next - pass_first[i];
      longint budget = pass_slots[i] + longint'(build.max_rl) + 7;
      $display("PASS_CYCLES %s %s pass %0d kind %0d round %0d mems %02h slots %0d cycles %0d budget %0d %s",
               build_name, name, i, pass_kind[i], pass_round[i], pass_mems[i], pass_slots[i],
               length, budget, (length <= budget) ? "ok" : "OVER");
      if (length > budget) error($sformatf("pass %0d takes %0d cycles, budget %0d", i, length,
                                           budget));
    end
    if (observed_begin != s.b || observed_done != s.e) begin
      error($sformatf("bist_active rose in %0d and done in %0d, model %0d and %0d",
                      observed_begin, observed_done, s.b, s.e));
    end
  endfunction

  // Fault helpers

  function void fault(int m, int kind, int row, int col, int bit_index, int value,
                      int aggressor_row = 0, int aggressor_col = 0, int aggressor_bit = 0,
                      longint param = 0);
    if (mbm_fault(m, kind, row, col, bit_index, aggressor_row, aggressor_col, aggressor_bit,
                  value, param) < 0) begin
      fail($sformatf("model refused fault kind %0d on memory %0d", kind, m));
    end
    faults_added++;
    note($sformatf("fault kind %0d memory %0d cell (%0d,%0d,%0d) value %0d aggressor (%0d,%0d,%0d) param %0d",
                   kind, m, row, col, bit_index, value, aggressor_row, aggressor_col,
                   aggressor_bit, param));
  endfunction

  function void stuck(int m, int row, int col, int bit_index, int value);
    fault(m, MBM_FAULT_STUCK, row, col, bit_index, value);
  endfunction

  function int random_row(int m);
    return int'($urandom_range(build.rows[m] - 1));
  endfunction

  function int random_col(int m);
    return int'($urandom_range(build.col_mux[m] - 1));
  endfunction

  function int random_bit(int m);
    return int'($urandom_range(build.dw[m] - 1));
  endfunction

  // Fail rows and IO columns that the spares of a memory can just cover
  function void repairable_faults(int m);
    int rows_faulty = int'($urandom_range(build.sr[m]));
    int ios_faulty = int'($urandom_range(build.si[m]));
    for (int n = 0; n < rows_faulty; n++) begin
      int row = random_row(m);
      int col = random_col(m);
      stuck(m, row, col, random_bit(m), int'($urandom_range(1)));
      if ($urandom_range(1) != 0) stuck(m, row, random_col(m), random_bit(m), int'($urandom_range(1)));
    end
    for (int n = 0; n < ios_faulty; n++) begin
      int bit_index = random_bit(m);
      stuck(m, random_row(m), random_col(m), bit_index, int'($urandom_range(1)));
      if ($urandom_range(1) != 0) stuck(m, random_row(m), random_col(m), bit_index, 1);
    end
  endfunction

  // Tests

  task test_registers();
    bit [31:0] value;
    bit slverr;
    bit [15:0] holes[$];
    session_rec s;

    note("reset values");
    for (bit [15:0] addr = 0; addr < 16'h0C0; addr += 4) begin
      if (is_mapped(addr)) read(addr, value);
    end
    for (int m = 0; m < build.num_mems; m++) begin
      for (int k = 0; k < 16; k += 4) read(ADDR_MEM + 16'(16 * m + k), value);
      for (int k = 0; k < 16; k += 4) read(ADDR_REPAIR + 16'(16 * m + k), value);
    end

    note("unmapped addresses refuse reads and writes");
    holes = '{16'h008, 16'h00C, 16'h01C, 16'h02C, 16'h038, 16'h03C, 16'h04C, 16'h06C, 16'h07C,
              16'h0C0, 16'h0FC, 16'h180, 16'h1FC, 16'h280, 16'h300, 16'h1000, 16'hFFFC};
    if (build.num_mems < 8) begin
      holes.push_back(ADDR_MEM + 16'(16 * build.num_mems));
      holes.push_back(ADDR_MEM + 16'(16 * build.num_mems + 4));
      holes.push_back(ADDR_REPAIR + 16'(16 * build.num_mems));
      holes.push_back(ADDR_REPAIR + 16'(16 * build.num_mems + 8));
    end
    foreach (holes[i]) begin
      read(holes[i], value);
      apb_write(holes[i], $urandom, 4'hF, -1, slverr);
    end

    note("read-only registers ignore writes");
    begin
      bit [15:0] read_only[$] = '{ADDR_ID, ADDR_BUILD, ADDR_STATUS, ADDR_CFG_ERROR,
                                  ADDR_LOG_HEAD0, ADDR_LOG_COUNT, ADDR_LOG_DROPPED, ADDR_MEM,
                                  ADDR_MEM + 16'h4, ADDR_MEM + 16'h8, ADDR_MEM + 16'hC,
                                  ADDR_REPAIR + 16'hC};
      foreach (read_only[i]) begin
        write(read_only[i], $urandom);
        read(read_only[i], value);
      end
    end

    note("writable registers with random strobes");
    repeat (60) begin
      bit [15:0] targets[$] = '{ADDR_IRQ_ENABLE, ADDR_SESSION_CFG, ADDR_BACKGROUND,
                                ADDR_PAUSE_CYCLES, ADDR_ALGO + 16'(4 * $urandom_range(15))};
      bit [15:0] addr;
      int m = int'($urandom_range(build.num_mems - 1));
      targets.push_back(ADDR_REPAIR + 16'(16 * m + 4 * $urandom_range(2)));
      addr = targets[$urandom_range(targets.size() - 1)];
      apb_write(addr, $urandom, 4'($urandom), -1, slverr);
      read(addr, value);
    end

    note("W1C interrupt status after a refused start");
    write(ADDR_IRQ_ENABLE, 32'h3F);
    configure(session_word(0, 0, 0, 0, 6), solid_and_bits());
    program_algo(
        '{32'h0001_0000, 32'h000C_0004, 32'h0006_0004, 32'h000C_0006, 32'h0006_0006, 32'h0});
    start(0, s);
    wait_until(s.e + 2);
    read(ADDR_IRQ_STATUS, value);
    apb_write(ADDR_IRQ_STATUS, 32'h1, 4'h0, -1, slverr);
    read(ADDR_IRQ_STATUS, value);
    write(ADDR_IRQ_STATUS, 32'h2);
    read(ADDR_IRQ_STATUS, value);
    readback(s);
    read(ADDR_IRQ_STATUS, value);
  endtask

  task test_lock();
    bit [31:0] value;
    bit slverr;
    session_rec s;
    note("LOCK needs its strobe");
    apb_write(ADDR_CTRL, 32'h100, 4'h1, -1, slverr);
    read(ADDR_CTRL, value);
    write(ADDR_CTRL, 32'h100);
    read(ADDR_CTRL, value);

    note("locked: CTRL and configuration writes refused");
    apb_write(ADDR_CTRL, 32'h1, 4'hF, -1, slverr);
    apb_write(ADDR_CTRL, 32'h0, 4'hF, -1, slverr);
    apb_write(ADDR_SESSION_CFG, 32'h0, 4'hF, -1, slverr);
    apb_write(ADDR_BACKGROUND, 32'h0, 4'hF, -1, slverr);
    apb_write(ADDR_PAUSE_CYCLES, 32'h5, 4'hF, -1, slverr);
    apb_write(ADDR_ALGO, 32'h0, 4'hF, -1, slverr);
    apb_write(ADDR_REPAIR, 32'h8000_0001, 4'hF, -1, slverr);
    apb_write(ADDR_IRQ_ENABLE, 32'h3F, 4'hF, -1, slverr);
    wait_cycles(10);
    if (vif.bist_active !== 0) error("a locked APB start started a session");

    // Read back what the refused writes must have left
    read(ADDR_SESSION_CFG, value);
    read(ADDR_BACKGROUND, value);
    read(ADDR_PAUSE_CYCLES, value);
    read(ADDR_ALGO, value);
    read(ADDR_REPAIR, value);

    note("locked: sm_start still runs the reset configuration");
    start(1, s);
    wait_until(s.e + 2);
    readback(s);

    note("rst_n clears LOCK");
    wait_apb_idle();
    reset_pulse(vif.cycle + 2, 3);
    wait_cycles(6);
    read(ADDR_CTRL, value);
    write(ADDR_SESSION_CFG, all_mems() | (32'd6 << 16));
  endtask

  task test_gonogo_clean();
    note("reset configuration from sm_start");
    run_session(1);
    note("all backgrounds, fast-row, APB start");
    configure(session_word(8'(all_mems()), 0, 0, 1, 6), 32'hF | solid_and_bits());
    run_session(0);
    note("serial go/no-go");
    configure(session_word(8'(all_mems()), 0, 1, 0, 6), 32'h3);
    run_session(1);
  endtask

  task test_gonogo_faults();
    for (int m = 0; m < build.num_mems; m++) begin
      repeat ($urandom_range(3, 1)) stuck(m, random_row(m), random_col(m), random_bit(m),
                                          int'($urandom_range(1)));
    end
    run_session(1);
    configure(session_word(8'(all_mems()), 0, int'($urandom_range(1)) != 0,
                         int'($urandom_range(1)) != 0, 6), solid_and_bits() | 32'h6);
    run_session(0);
  endtask

  task test_repair(bit serial);
    for (int m = 0; m < build.num_mems; m++) repairable_faults(m);
    configure(session_word(8'(all_mems()), 1, serial, 0, 6), 32'h1);
    run_session(0);
    note("second session on the repaired memories");
    run_session(1);
    note("go/no-go with the committed repair");
    configure(session_word(8'(all_mems()), 0, serial, 1, 6), solid_and_bits());
    run_session(0);
  endtask

  // Stuck cells in rows_bad spare rows and ios_bad spare IOs
  task test_bad_spares(int rows_bad, int ios_bad);
    for (int m = 0; m < build.num_mems; m++) begin
      int spare_rows = (rows_bad > build.sr[m]) ? build.sr[m] : rows_bad;
      int spare_ios = (ios_bad > build.si[m]) ? build.si[m] : ios_bad;
      stuck(m, random_row(m), random_col(m), random_bit(m), int'($urandom_range(1)));
      for (int s = 0; s < spare_rows; s++) begin
        for (int c = 0; c < build.col_mux[m]; c++) stuck(m, build.rows[m] + s, c, random_bit(m), 0);
      end
      for (int s = 0; s < spare_ios; s++) stuck(m, random_row(m), random_col(m), build.dw[m] + s, 1);
    end
    configure(session_word(8'(all_mems()), 1, 0, 0, 6), 32'h1);
    run_session(0);
    configure(session_word(8'(all_mems()), 1, 1, 1, 6), 32'h3);
    run_session(1);
  endtask

  task test_multibit();
    for (int m = 0; m < build.num_mems; m++) begin
      int row = random_row(m);
      int col = random_col(m);
      for (int n = 0; n <= build.si[m]; n++) stuck(m, row, col, n * 2 % build.dw[m], n % 2);
      if (m % 2 == 1) begin
        int other = (row + 1) % build.rows[m];
        for (int n = 0; n <= build.si[m] + 1; n++) stuck(m, other, col, build.dw[m] - 1 - n, 1);
      end
    end
    configure(session_word(8'(all_mems()), 1, 0, 0, 6), 32'h1);
    run_session(0);
    for (int m = 0; m < build.num_mems; m++) begin
      for (int r = 0; r <= build.sr[m] + 1; r++) begin
        stuck(m, (3 * r + 1) % build.rows[m], 0, r % build.dw[m], 0);
        stuck(m, (3 * r + 1) % build.rows[m], 0, (r + 3) % build.dw[m], 1);
      end
    end
    configure(session_word(8'(all_mems()), 1, 1, 0, 6), 32'h1);
    run_session(1);
  endtask

  task test_first_last();
    for (int m = 0; m < build.num_mems; m++) begin
      stuck(m, 0, 0, 0, 1);
      stuck(m, build.rows[m] - 1, build.col_mux[m] - 1, build.dw[m] - 1, 0);
    end
    for (int fast_row = 0; fast_row < 2; fast_row++) begin
      configure(session_word(8'(all_mems()), 0, 0, fast_row != 0, 6), 32'h1);
      run_session(0);
      configure(session_word(8'(all_mems()), 1, 0, fast_row != 0, 6), 32'h1);
      run_session(1);
    end
  endtask

  task test_mixed_geometry();
    for (int fast_row = 0; fast_row < 2; fast_row++) begin
      note($sformatf("parallel pass, FAST_ROW %0d", fast_row));
      configure(session_word(8'(all_mems()), 0, 0, fast_row != 0, 6), 32'hF);
      run_session(0);
      note($sformatf("serial passes, FAST_ROW %0d", fast_row));
      configure(session_word(8'(all_mems()), 0, 1, fast_row != 0, 6), 32'h1);
      run_session(1);
    end
    for (int m = 0; m < build.num_mems; m++) repairable_faults(m);
    configure(session_word(8'(all_mems()), 1, 0, 1, 6), 32'h1);
    run_session(0);
  endtask

  task test_start_busy();
    session_rec s;
    bit [31:0] value;
    note("APB start while busy is ignored");
    write(ADDR_IRQ_ENABLE, 32'h10);
    start(1, s);
    wait_until(s.b + 20);
    write(ADDR_CTRL, 32'h1);
    read(ADDR_STATUS, value);
    wait_until(s.e + 2);
    readback(s);

    note("sm_start while busy sets SM_MISSED and fails the session");
    start(0, s);
    wait_until(s.b + 10);
    sm_start_at[vif.cycle + 2] = 1;
    wait_until(s.e + 2);
    readback(s);
    if (held_status[ST_SM_MISSED] !== 1 || vif.fail !== 1) error("SM_MISSED session did not fail");

    note("start in the last busy cycle is ignored, in the next it is served");
    start(1, s);
    wait_until(s.e - 4);
    sm_start_at[s.e - 2] = 1;
    wait_until(s.e + 2);
    readback(s);
    start(0, s);
    wait_until(s.e + 2);
    readback(s);
  endtask

  // APB start and sm_start in the same cycle: sm_start wins, the APB start is ignored
  task test_start_tie();
    session_rec s;
    longint r;
    write(ADDR_IRQ_ENABLE, 32'h10);
    configure(session_word(8'(all_mems()), 0, 0, 0, 6), 32'h1);
    wait_apb_idle();
    r = vif.cycle + 6;
    s = predict(r, 1);
    void'(post(ADDR_CTRL, 1, 32'h1, r));
    sm_start_at[r] = 1;
    wait_until(s.e + 2);
    readback(s);
  endtask

  task test_cfg_refused();
    bit [31:0] pause_algo[$];
    note("a failing session, so that the refused start has results to clear");
    stuck(0, random_row(0), random_col(0), random_bit(0), 1);
    configure(session_word(8'(all_mems()), 0, 0, 0, 6), 32'h1);
    run_session(1);
    note("MEM_SELECT zero");
    configure(session_word(0, 0, 0, 0, 6), 32'h1);
    run_session(0);
    if (build.num_mems < 8) begin
      note("MEM_SELECT above NUM_MEMS");
      configure(session_word(8'(1 << build.num_mems) | 8'h1, 0, 0, 0, 6), 32'h1);
      run_session(1);
    end
    note("ALGO_LENGTH 0 and 17");
    configure(session_word(8'(all_mems()), 0, 0, 0, 0), 32'h1);
    run_session(0);
    configure(session_word(8'(all_mems()), 0, 0, 0, 17), 32'h1);
    run_session(1);
    note("no implemented background");
    configure(session_word(8'(all_mems()), 0, 0, 0, 6), 32'h0);
    run_session(0);
    if (build.num_bit_bg < 6) begin
      configure(session_word(8'(all_mems()), 0, 0, 0, 6), 32'h1 << (8 + build.num_bit_bg));
      run_session(0);
    end
    note("pause element with PAUSE_CYCLES zero");
    pause_algo = '{32'h0001_0000, 32'h1, 32'h0};
    program_algo(pause_algo);
    configure(session_word(8'(all_mems()), 0, 0, 0, 3), 32'h1, 0);
    run_session(1);
    note("pause in entry 15 counts when ALGO_LENGTH is above 16");
    write(ADDR_ALGO + 16'h4, 32'h000C_0004);
    write(ADDR_ALGO + 16'h3C, 32'h1);
    configure(session_word(8'(all_mems()), 0, 0, 0, 31), 32'h1, 0);
    run_session(0);
    note("repair session with no read");
    pause_algo = '{32'h0001_0000, 32'h0000_0001};
    program_algo(pause_algo);
    configure(session_word(8'(all_mems()), 1, 0, 0, 2), 32'h1, 4);
    run_session(0);
    note("go/no-go session with no read is accepted");
    configure(session_word(8'(all_mems()), 0, 0, 0, 2), 32'h1, 4);
    run_session(1);
    note("every cause at once");
    configure(session_word(0, 0, 0, 0, 20), 32'h0, 0);
    run_session(1);
    note("an accepted session clears CFG_ERROR");
    write(ADDR_ALGO + 16'h3C, 32'h0);
    configure(session_word(8'(all_mems()), 0, 0, 0, 3), 32'h1, 7);
    run_session(0);
  endtask

  // Read back every register that a write refused while busy must have left alone
  task read_guarded(bit [15:0] algo_addr, bit [15:0] repair_addr);
    bit [31:0] value;
    read(ADDR_SESSION_CFG, value);
    read(ADDR_BACKGROUND, value);
    read(ADDR_PAUSE_CYCLES, value);
    read(algo_addr, value);
    read(repair_addr, value);
  endtask

  task test_busy_writes();
    session_rec s;
    bit [31:0] value;
    bit slverr;
    longint r;
    write(ADDR_IRQ_ENABLE, 32'h3F);
    configure(session_word(8'(all_mems()), 1, 0, 0, 6), 32'h3, 32'h0000_0021);
    for (int m = 0; m < build.num_mems; m++) repairable_faults(m);
    start(0, s);
    wait_until(s.r + 2);
    repeat (3) begin
      int m = int'($urandom_range(build.num_mems - 1));
      bit [15:0] algo_addr = ADDR_ALGO + 16'(4 * $urandom_range(15));
      bit [15:0] repair_addr = ADDR_REPAIR + 16'(16 * m + 4 * $urandom_range(2));
      apb_write(ADDR_SESSION_CFG, $urandom, 4'hF, -1, slverr);
      apb_write(ADDR_BACKGROUND, $urandom, 4'hF, -1, slverr);
      apb_write(ADDR_PAUSE_CYCLES, ~pause_cycles, 4'hF, -1, slverr);
      apb_write(algo_addr, $urandom, 4'hF, -1, slverr);
      apb_write(repair_addr, $urandom, 4'hF, -1, slverr);
      read_guarded(algo_addr, repair_addr);
      read(ADDR_STATUS, value);
      read(ADDR_MEM + 16'(16 * m), value);
      read(ADDR_MEM + 16'(16 * m + 4), value);
      read(ADDR_LOG_COUNT, value);
      read(ADDR_LOG_DROPPED, value);
      read(ADDR_LOG_HEAD1, value);
      read(ADDR_CFG_ERROR, value);
      write(ADDR_IRQ_ENABLE, 32'(irq_enable) ^ 32'h1);
      wait_cycles(int'($urandom_range(200)));
    end
    wait_until(s.e + 2);
    readback(s);
    read_guarded(ADDR_ALGO + 16'h4, ADDR_REPAIR + 16'h8);

    // Run a pause element, so that a refused write that reached the shadow or the table shows
    // at the pins. An APB start completes in R + 1, so sm_start places a write in R + 2.
    note("PAUSE_CYCLES and ALGO written in R + 2 and in E - 1 of a session with a pause");
    program_algo('{32'h0001_0000, 32'h1, 32'h0000_0000});
    write(ADDR_SESSION_CFG, session_word(8'(all_mems()), 0, 0, 0, 3));
    wait_apb_idle();
    r = vif.cycle + 6;
    s = predict(r, 1);
    sm_start_at[r] = 1;
    void'(post(ADDR_PAUSE_CYCLES, 1, ~pause_cycles, r + 2));
    void'(post(ADDR_PAUSE_CYCLES, 0, 0, r + 5));
    void'(post(ADDR_ALGO + 16'h8, 1, ~algo[2], r + 8));
    void'(post(ADDR_ALGO + 16'h8, 0, 0, r + 11));
    void'(post(ADDR_PAUSE_CYCLES, 1, 32'h0000_0100, s.e - 1));
    void'(post(ADDR_PAUSE_CYCLES, 0, 0, s.e + 2));
    wait_until(s.e + 6);
    readback(s);
    read_guarded(ADDR_ALGO + 16'h8, ADDR_REPAIR);

    // Keep PAUSE_CYCLES as staged, so that a refused write that reached it shows in the pause
    note("the same session again after the refused writes");
    run_session(0);
  endtask

  // Abort in one phase of a repair session with a pause element, then restart
  task test_abort(string phase);
    session_rec s;
    longint q = -1;
    bit [31:0] algo_words[$] = '{32'h0001_0000, 32'h000C_0004, 32'h1, 32'h0006_0004,
                                 32'h000C_0006, 32'h0006_0006, 32'h0};
    program_algo(algo_words);
    for (int m = 0; m < build.num_mems; m++) begin
      stuck(m, random_row(m), random_col(m), random_bit(m), 0);
      fault(m, MBM_FAULT_TRANSITION, random_row(m), random_col(m), random_bit(m), 0);
      if (build.sr[m] > 0) begin
        for (int c = 0; c < build.col_mux[m]; c++) stuck(m, build.rows[m], c, random_bit(m), 1);
      end
    end
    configure(session_word(8'(all_mems()), 1, 0, 0, 7), 32'h1, 40);

    note("reference session for the timeline");
    run_session(0);
    case (phase)
      "pass": q = pass_first[0] + 2 + longint'($urandom_range(30));
      "pause": q = pass_first[0] + 2 + longint'(3 * max_words()) + longint'($urandom_range(39));
      "gap": q = pass_last_slot[0] + longint'($urandom_range(build.max_rl + 4, 1));
      "switch": q = (pass_first.size() > 1) ? pass_first[1] - 2 + longint'($urandom_range(3)) : -1;
      "retest": q = (pass_first.size() > 1) ? pass_first[1] + 10 : -1;
      "round": q = first_round_pass(1);
      "drain": q = s_end_minus(longint'($urandom_range(build.max_rl + 5, 2)));
      default: fail("unknown abort phase");
    endcase
    if (q < 0) begin
      error($sformatf("the reference session has no %s phase to abort", phase));
      return;
    end
    q = q - pass_first[0];
    note($sformatf("abort %0d cycles after the first pass begins", q));
    begin
      longint r = vif.cycle + 6;
      wait_apb_idle();
      r = vif.cycle + 6;
      s = predict(r, 0, r + 4 + q);
      void'(post(ADDR_CTRL, 1, 32'h1, r));
      if ($urandom_range(1) != 0) sm_abort_at[r+4+q] = 1;
      else void'(post(ADDR_CTRL, 1, 32'h2, r + 4 + q));
      wait_until(s.e + 2);
      if (!s.aborted) error("the model did not take the abort");
      readback(s);
    end
    note("restart after the abort");
    run_session(1);
  endtask

  // Abort arbitrated in R + 2 or R + 3, on an accepted and on a refused start
  task test_abort_early();
    session_rec s;
    for (int refused = 0; refused < 2; refused++) begin
      for (int offset = 1; offset <= 2; offset++) begin
        longint r;
        configure(session_word((refused != 0) ? 8'h0 : 8'(all_mems()), 0, 0, 0, 6), 32'h1);
        wait_apb_idle();
        r = vif.cycle + 6;
        note($sformatf("abort requested in R + %0d, %s start", offset,
                       (refused != 0) ? "refused" : "accepted"));
        s = predict(r, 0, r + longint'(offset));
        void'(post(ADDR_CTRL, 1, 32'h1, r));
        sm_abort_at[r+longint'(offset)] = 1;
        wait_until(s.e + 2);
        if (!s.aborted) error("the model did not take the early abort");
        readback(s);
      end
    end
    configure(session_word(8'(all_mems()), 0, 0, 0, 6), 32'h1);
    run_session(0);
  endtask

  // An abort while idle does nothing and does not stop a start in the same cycle
  task test_abort_idle();
    session_rec s;
    bit [31:0] value;
    sm_abort_at[vif.cycle + 3] = 1;
    write(ADDR_CTRL, 32'h2);
    wait_cycles(4);
    read(ADDR_STATUS, value);
    read(ADDR_IRQ_STATUS, value);
    configure(session_word(8'(all_mems()), 0, 0, 0, 6), 32'h1);
    wait_apb_idle();
    begin
      longint r = vif.cycle + 6;
      s = predict(r, 1);
      sm_start_at[r] = 1;
      sm_abort_at[r] = 1;
      wait_until(s.e + 2);
      readback(s);
    end
  endtask

  longint last_end;
  function longint s_end_minus(longint back);
    return last_end - back;
  endfunction

  function longint first_round_pass(int round);
    foreach (pass_round[i]) if (pass_round[i] == round) return pass_first[i] + 5;
    return -1;
  endfunction

  function int max_words();
    int words = 0;
    for (int m = 0; m < build.num_mems; m++) begin
      if (build.rows[m] * build.col_mux[m] > words) words = build.rows[m] * build.col_mux[m];
    end
    return words;
  endfunction

  task test_reset_mid();
    session_rec s;
    bit [31:0] value;
    bit slverr;
    for (int m = 0; m < build.num_mems; m++) repairable_faults(m);
    write(ADDR_REPAIR, 32'h8000_0001);
    configure(session_word(8'(all_mems()), 1'($urandom_range(1)), 0, 0, 6), 32'h1);
    start(1, s);
    wait_until(s.b + longint'($urandom_range(int'(s.e - s.b) - 1)));
    wait_apb_idle();
    note("rst_n low in mid-session, then an APB access in the first cycle after it");
    begin
      longint low = vif.cycle + 2;
      int cycles = int'($urandom_range(3, 1));
      apb_txn t;
      reset_pulse(low, cycles);
      sm_start_at[low] = 1;
      t = post(ADDR_SESSION_CFG, 0, 0, low + longint'(cycles) + 1);
      while (!t.complete) wait_cycles(1);
      low = vif.cycle + 3;
      reset_pulse(low, 1);
      t = post(ADDR_IRQ_ENABLE, 1, 32'h3F, low + 2);
      while (!t.complete) wait_cycles(1);
    end
    read(ADDR_IRQ_ENABLE, value);
    read(ADDR_STATUS, value);

    note("resynchronize the memories and run again");
    mbm_fill(seed + 1);
    run_session(0);
  endtask

  // rst_n in each drain cycle after the last slot
  task test_reset_drain();
    session_rec s;
    bit [31:0] words[$] = '{32'h0001_0000, 32'h0};
    for (int offset = 1; offset <= build.max_rl + 5; offset++) begin
      mbm_fill(seed + offset);
      configure(session_word(8'(all_mems()), 0, 0, 0, 2), 32'h1);
      program_algo(words);
      run_session(0);
      start(0, s);
      wait_until(s.e - 8);
      note($sformatf("rst_n in drain cycle Z + %0d", offset));
      reset_pulse(pass_last_slot[pass_last_slot.size()-1] + longint'(offset), 2);
      wait_until(s.e + 4);
    end
    mbm_fill(seed);
    write(ADDR_SESSION_CFG, session_word(8'(all_mems()), 0, 0, 0, 6));
    run_session(1);
  endtask

  task test_repair_reset_mid();
    session_rec s;
    bit [31:0] value;
    bit slverr;
    for (int m = 0; m < build.num_mems; m++) repairable_faults(m);
    for (int m = 0; m < build.num_mems; m++) write(ADDR_REPAIR + 16'(16 * m), 32'h8000_0001);
    configure(session_word(8'(all_mems()), 1, 0, 0, 6), 32'h1);
    start(0, s);
    wait_until(s.b + 30);
    note("repair_rst_n low in mid-session");
    repair_reset_pulse(vif.cycle + 3, 3);
    begin
      apb_txn t = post(ADDR_REPAIR, 0, 0, vif.cycle + 4);
      while (!t.complete) wait_cycles(1);
      t = post(ADDR_REPAIR + 16'h8, 0, 0, vif.cycle + 2);
      while (!t.complete) wait_cycles(1);
    end
    wait_until(s.e + 2);
    readback(s);

    note("repair_rst_n while idle, and an access in the first cycle after it");
    for (int m = 0; m < build.num_mems; m++) write(ADDR_REPAIR + 16'(16 * m), 32'h8000_0002);
    wait_apb_idle();
    begin
      longint low = vif.cycle + 4;
      apb_txn t;
      repair_reset_pulse(low, 2);
      t = post(ADDR_REPAIR, 1, 32'h8000_0003, low + 3);
      while (!t.complete) wait_cycles(1);
      t = post(ADDR_REPAIR, 0, 0, vif.cycle + 2);
      while (!t.complete) wait_cycles(1);
    end
    configure(session_word(8'(all_mems()), 0, 0, 0, 6), 32'h1);
    run_session(1);
  endtask

  task test_reset_access();
    bit [31:0] value;
    for (int gap = 0; gap < 3; gap++) begin
      longint c;
      wait_apb_idle();
      c = vif.cycle + 3;
      reset_pulse(c, 2);
      begin
        apb_txn t = post(ADDR_PAUSE_CYCLES, 1, 32'h55 + 32'(gap), c + 3 + longint'(gap));
        while (!t.complete) wait_cycles(1);
      end
      read(ADDR_PAUSE_CYCLES, value);
      c = vif.cycle + 3;
      repair_reset_pulse(c, 2);
      begin
        apb_txn t = post(ADDR_REPAIR + 16'h8, 1, 32'h8181, c + 3 + longint'(gap));
        while (!t.complete) wait_cycles(1);
      end
      read(ADDR_REPAIR + 16'h8, value);
    end
    note("sm_start held through rst_n counts in the first cycle after it");
    wait_apb_idle();
    begin
      longint c = vif.cycle + 4;
      session_rec s;
      reset_pulse(c, 2);
      for (longint n = c; n < c + 4; n++) sm_start_at[n] = 1;
      wait_until(c + 1);
      s = predict(c + 2, 1);
      wait_until(s.e + 2);
      readback(s);
    end
  endtask

  task test_log_full();
    for (int m = 0; m < build.num_mems; m++) begin
      for (int w = 0; w < 3; w++) stuck(m, 0, w % build.col_mux[m], w, w % 2);
      stuck(m, build.rows[m] - 1, 0, 1, 1);
    end
    configure(session_word(8'(all_mems()), 0, 0, 0, 6), 32'h1);
    write(ADDR_IRQ_ENABLE, 32'h20);
    run_session(1);
    if (held_dropped == 0) error("log_full expected dropped events");
    configure(session_word(8'(all_mems()), 1, 0, 0, 6), 32'h3);
    run_session(0);

    test_log_full_pop();
  endtask

  task test_log_full_pop();
    note("pops on a full log, each after events dropped for the full log, then more events");
    write(ADDR_IRQ_ENABLE, 32'h20);
    short_algo();
    for (int m = 0; m < build.num_mems; m++) begin
      mbm_clear_faults(m);
      for (int row = 0; row < 24 && row < build.rows[m]; row++) begin
        stuck(m, row, random_col(m), random_bit(m), 1);
      end
    end
    configure(session_word(8'(all_mems()), 0, 0, 0, 2), 32'h1);
    pop_full_log(4);
  endtask

  // Pops placed while the log is full, the first after one to four events dropped for the
  // full log. A write pointer that moved on a drop puts the next taken event in the wrong
  // entry, which the log read back after the session shows.
  task pop_full_log(int pops);
    session_rec s;
    longint r;
    longint planned[$];
    int taken_after = 0;
    wait_apb_idle();
    r = vif.cycle + 6;
    s = predict(r, 1);
    s.pop_replay = 1;
    sm_start_at[r] = 1;
    wait_until(r + 2);
    plan_full_pops(vif.cycle + 2, s.e - 8, pops, planned, taken_after);
    note($sformatf("%0d fail events, %0d pops on the full log, %0d events taken after the last",
                   replay_visible.size(), planned.size(), taken_after));
    if (planned.size() == 0 || taken_after == 0) begin
      error("the faults do not fill the log with events taken after a pop");
    end
    foreach (planned[i]) begin
      void'(post(ADDR_LOG_POP, 1, 32'h1, planned[i]));
      void'(post(ADDR_LOG_COUNT, 0, 0, planned[i] + 3));
    end
    wait_until(s.e + 2);
    if (s.popped != planned.size()) begin
      error($sformatf("%0d pops planned on the full log, %0d acted", planned.size(), s.popped));
    end
    readback(s);
  endtask

  // Walk the replay's events as the log takes them: one per cycle while it has room, and a
  // pop in cycle t frees an entry for the events of t + 1 on
  function void plan_full_pops(longint after, longint limit, int pops, ref longint planned[$],
                               ref int taken_after);
    int count = 0;
    int drops = 0;
    int target = int'($urandom_range(4, 1));
    int acted = 0;
    longint last_cycle = -1;
    planned.delete();
    taken_after = 0;
    for (int i = 0; i < replay_visible.size(); i++) begin
      longint visible = replay_visible[i];
      if (visible == last_cycle) continue;
      last_cycle = visible;
      while (acted < planned.size() && planned[acted] < visible) begin
        count--;
        acted++;
      end
      if (count < LOG_ENTRIES) begin
        count++;
        if (planned.size() > 0) taken_after++;
      end else begin
        drops++;
        if (drops >= target && planned.size() < pops && visible + 1 > after &&
            visible + 1 < limit && (planned.size() == 0 || visible + 1 >= planned[$] + 6)) begin
          planned.push_back(visible + 1);
          drops = 0;
          target = int'($urandom_range(4, 1));
          taken_after = 0;
        end
      end
    end
  endfunction

  // One fault of each class, March C- with solid and bit-index backgrounds
  task test_detect_classes();
    int kinds[$] = '{MBM_FAULT_STUCK, MBM_FAULT_TRANSITION, MBM_FAULT_AD_NONE, MBM_FAULT_AD_ALSO,
                     MBM_FAULT_AD_SHARE, MBM_FAULT_INVERSION, MBM_FAULT_IDEMPOTENT,
                     MBM_FAULT_STATE};
    int m = int'($urandom_range(build.num_mems - 1));
    configure(session_word(8'(1 << m), 0, 0, 0, 6), solid_and_bits());
    foreach (kinds[i]) begin
      for (int pairing = 0; pairing < 2; pairing++) begin
        bit same_word = pairing != 0;
        int row = random_row(m);
        int col = random_col(m);
        int bit_index = random_bit(m);
        int arow = same_word ? row : (row + 1 + random_row(m)) % build.rows[m];
        int acol = same_word ? col : random_col(m);
        int abit = same_word ? (bit_index + 1 + int'($urandom_range(build.dw[m] - 2))) % build.dw[m]
            : random_bit(m);
        int value = int'($urandom_range(1));
        longint param = longint'($urandom_range(1));
        if (kinds[i] inside {MBM_FAULT_AD_NONE, MBM_FAULT_AD_ALSO, MBM_FAULT_AD_SHARE} &&
            same_word) continue;
        if (arow == row && acol == col && !same_word) arow = (row + 1) % build.rows[m];
        mbm_clear_faults(m);
        fault(m, kinds[i], row, col, bit_index, value, arow, acol, abit, param);
        run_session(0);
        if (held_mem_fails[m] == 0) begin
          error($sformatf("fault kind %0d (%s) not detected on memory %0d", kinds[i],
                          same_word ? "same word" : "other word", m));
        end
      end
    end
  endtask

  // Intra-word coupling at every bit distance, without and with bit-index backgrounds
  task test_intraword_coupling();
    int kinds[3] = '{MBM_FAULT_INVERSION, MBM_FAULT_IDEMPOTENT, MBM_FAULT_STATE};
    for (int m = 0; m < build.num_mems; m++) begin
      if (build.dw[m] < 8) continue;
      for (int distance = 1; distance < build.dw[m]; distance++) begin
        int kind = kinds[distance%3];
        int victim = int'($urandom_range(build.dw[m] - 1 - distance));
        int aggressor = victim + distance;
        int row = random_row(m);
        int col = random_col(m);
        int value = int'($urandom_range(1));
        longint param = longint'($urandom_range(1));
        if (kind == MBM_FAULT_STATE) param = longint'(value);
        if ($urandom_range(1) != 0) begin
          int swap = victim;
          victim = aggressor;
          aggressor = swap;
        end
        mbm_clear_faults(m);
        fault(m, kind, row, col, victim, value, row, col, aggressor, param);
        configure(session_word(8'(1 << m), 0, 0, 0, 6), 32'h1);
        run_session(0);
        if (kind == MBM_FAULT_STATE && held_mem_fails[m] != 0) begin
          error($sformatf("memory %0d distance %0d: state coupling detected with the solid background only",
                          m, distance));
        end
        note($sformatf("memory %0d distance %0d kind %0d: %0d fails with the solid background",
                       m, distance, kind, held_mem_fails[m]));
        configure(session_word(8'(1 << m), 0, 0, 0, 6), solid_and_bits());
        run_session(1);
        if (held_mem_fails[m] == 0) begin
          error($sformatf("memory %0d distance %0d: missed with the bit-index backgrounds", m,
                          distance));
        end
      end
      mbm_clear_faults(m);
    end
  endtask

  // March with a pause pair against retention faults
  task test_retention();
    int delay = 60;
    bit [31:0] words[$] = '{32'h0001_0000, 32'h1, 32'h000C_0004, 32'h1, 32'h0000_0004};
    for (int m = 0; m < build.num_mems; m++) begin
      fault(m, MBM_FAULT_RETENTION, random_row(m), random_col(m), random_bit(m), 0, 0, 0, 0,
            longint'(delay));
      fault(m, MBM_FAULT_RETENTION, random_row(m), random_col(m), random_bit(m), 1, 0, 0, 0,
            longint'(delay));
    end
    program_algo(words);
    note("pause shorter than the retention time");
    configure(session_word(8'(all_mems()), 0, 0, 0, 5), 32'h1, 5);
    run_session(0);
    note("pause longer than the retention time");
    configure(session_word(8'(all_mems()), 0, 0, 0, 5), 32'h1, 32'(delay + max_words() + 10));
    run_session(1);
    for (int m = 0; m < build.num_mems; m++) begin
      if (held_mem_fails[m] == 0) error($sformatf("memory %0d: retention fault missed", m));
    end
    note("repair session with the pause pair");
    configure(session_word(8'(all_mems()), 1, 0, 0, 5), 32'h1, 32'(delay + max_words() + 10));
    run_session(0);
  endtask

  // Random configurations, algorithms and faults
  task test_random();
    int kinds[$] = '{MBM_FAULT_STUCK, MBM_FAULT_TRANSITION, MBM_FAULT_AD_NONE, MBM_FAULT_AD_ALSO,
                     MBM_FAULT_AD_SHARE, MBM_FAULT_INVERSION, MBM_FAULT_IDEMPOTENT,
                     MBM_FAULT_STATE, MBM_FAULT_READ_DISTURB, MBM_FAULT_RETENTION};
    repeat (3) begin
      int length = int'($urandom_range(5, 1));
      bit [31:0] words[$];
      bit [7:0] select;
      for (int e = 0; e < length; e++) begin
        bit [31:0] word = 0;
        if ($urandom_range(7) == 0) word = 32'h1;
        else begin
          int ops = int'($urandom_range(3, 1));
          word[1] = 1'($urandom);
          word[4:2] = 3'(ops - 1);
          for (int k = 0; k < ops; k++) begin
            word[16+2*k] = 1'($urandom);
            word[17+2*k] = 1'($urandom);
          end
          if (e == 0) word[16] = 1;
        end
        words.push_back(word);
      end
      program_algo(words);
      do select = 8'($urandom) & 8'(all_mems()); while (select == 0);
      configure(session_word(select, 1'($urandom), 1'($urandom), 1'($urandom), length),
              ($urandom & 32'hF) | 32'h1 | (($urandom & 32'(width_mask(build.num_bit_bg))) << 8),
              32'($urandom_range(30, 1)));
      for (int m = 0; m < build.num_mems; m++) begin
        mbm_clear_faults(m);
        repeat ($urandom_range(3)) begin
          int kind = kinds[$urandom_range(kinds.size() - 1)];
          bit array_only = kind inside {MBM_FAULT_AD_NONE, MBM_FAULT_AD_ALSO, MBM_FAULT_AD_SHARE};
          int row = int'($urandom_range(build.rows[m] + (array_only ? 0 : build.sr[m]) - 1));
          int bit_index = int'($urandom_range(build.dw[m] + (array_only ? 0 : build.si[m]) - 1));
          fault(m, kind, row, random_col(m), bit_index, int'($urandom_range(1)), random_row(m),
                random_col(m), random_bit(m), (kind == MBM_FAULT_RETENTION) ?
                longint'($urandom_range(200, 20)) : longint'($urandom_range(1)));
        end
      end
      if ($urandom_range(3) == 0) begin
        session_rec s;
        start(1'($urandom), s);
        wait_until(s.e + 2);
        readback(s);
      end else begin
        run_session(1'($urandom));
      end
    end
  endtask

  // Requests that meet

  // Load a short March test that reads early in the pass: up(w0,r0,w1,r1); down(r1,w0,r0)
  task short_algo();
    program_algo('{32'h00B1_000C, 32'h0006_000A});
  endtask

  // Slots of one pass of the short test over the memories given
  function longint short_slots(bit [7:0] mems, int backgrounds);
    longint words = 0;
    for (int m = 0; m < build.num_mems; m++) begin
      if (mems[m] && build.rows[m] * build.col_mux[m] > words) begin
        words = longint'(build.rows[m] * build.col_mux[m]);
      end
    end
    return longint'(backgrounds) * 7 * words;
  endfunction

  // Put stuck cells in the first rows, so that fails come early in a pass
  function void early_faults(int cells);
    for (int m = 0; m < build.num_mems; m++) begin
      for (int n = 0; n < cells; n++) begin
        stuck(m, n % build.rows[m], random_col(m), random_bit(m), n % 2);
      end
    end
  endfunction

  function void request_start(bit from_sm, longint r);
    if (from_sm) sm_start_at[r] = 1;
    else void'(post(ADDR_CTRL, 1, 32'h1, r));
  endfunction

  function void request_abort(bit from_sm, longint q);
    if (from_sm) sm_abort_at[q] = 1;
    else void'(post(ADDR_CTRL, 1, 32'h2, q));
  endfunction

  // Request a start in cycle r whose prediction waits for its arbitration cycle
  function void chain_start(bit from_sm, longint r, longint abort_q = -1, bit apb_too = 0);
    chain_r = r;
    chain_from_sm = from_sm;
    chain_abort_q = abort_q;
    chain_pop_replay = 0;
    if (from_sm) sm_start_at[r] = 1;
    if (!from_sm || apb_too) void'(post(ADDR_CTRL, 1, 32'h1, r));
  endfunction

  task wait_chained(longint r, output session_rec s);
    wait_until(r + 2);
    if (chained == null || chained.r != r) fail($sformatf("no chained start predicted for %0d", r));
    s = chained;
  endtask

  // Fuse data for every implemented repair slot
  task load_repair();
    for (int m = 0; m < build.num_mems; m++) begin
      write(ADDR_REPAIR + 16'(16 * m), 32'h8000_0001);
      write(ADDR_REPAIR + 16'(16 * m + 4), 32'h8000_0002);
      write(ADDR_REPAIR + 16'(16 * m + 8), 32'h0000_8382);
    end
  endtask

  // Two aborts close together: only the first acts, the later one does nothing
  task test_abort_meet();
    int rl = build.max_rl;
    write(ADDR_IRQ_ENABLE, 32'h3F);
    short_algo();
    configure(session_word(8'(all_mems()), 0, 0, 0, 2), 32'h1);
    early_faults(4);
    for (int meet = 0; meet < 7; meet++) begin
      session_rec s;
      session_rec next;
      longint r;
      longint q;
      bit first_sm = meet % 2 == 1;
      wait_apb_idle();
      r = vif.cycle + 6;
      q = r + 6 + longint'($urandom_range(40, 4));
      s = predict(r, 1, q);
      sm_start_at[r] = 1;
      case (meet)
        0, 1: begin
          note($sformatf("%s abort in Q, the other one in Q + 1", first_sm ? "sm" : "APB"));
          request_abort(first_sm, q);
          request_abort(!first_sm, q + 1);
        end
        2, 3: begin
          note($sformatf("%s abort in Q, the other one arbitrated in the last drain cycle",
                         first_sm ? "sm" : "APB"));
          request_abort(first_sm, q);
          request_abort(!first_sm, q + 1 + longint'(rl));
        end
        4: begin
          note("APB abort and sm_abort in the same cycle");
          request_abort(0, q);
          request_abort(1, q);
        end
        5: begin
          note("sm_abort held for four cycles, APB abort arbitrated in Q + 3");
          for (int n = 0; n < 4; n++) sm_abort_at[q+longint'(n)] = 1;
          request_abort(0, q + 2);
        end
        default: begin
          // The sm_start in the drain finds the block busy, so it sets SM_MISSED. The abort
          // and start arbitrated in Q + 3 + MAX_RL find it idle, so the start is served.
          note("sm_start in the drain, then an abort and a start in the first idle cycle");
          sm_abort_at[q] = 1;
          sm_start_at[q+1] = 1;
          request_abort(0, q + 2 + longint'(rl));
          chain_start(1, q + 2 + longint'(rl));
        end
      endcase
      if (meet < 6) begin
        wait_until(s.e + 2);
        if (!s.aborted) error("the model did not take the first abort");
        readback(s);
      end else begin
        wait_chained(q + 2 + longint'(rl), next);
        if (!s.aborted) error("the model did not take the first abort");
        if (s.e != q + 3 + longint'(rl)) error($sformatf("abort ends in %0d, expected %0d", s.e,
                                                         q + 3 + longint'(rl)));
        wait_until(next.e + 2);
        readback(next);
      end
    end
    note("restart after the meets");
    run_session(0);
  endtask

  // repair_rst_n during an abort's drain, with memories in and out of test mode
  task test_abort_repair_reset(int first, int last);
    int rl = build.max_rl;
    write(ADDR_IRQ_ENABLE, 32'h3F);
    short_algo();
    for (int m = 0; m < build.num_mems; m++) stuck(m, 1, 0, 0, 1);
    for (int variant = first; variant <= last; variant++) begin
      session_rec s;
      session_rec reference;
      longint r;
      longint q;
      bit [7:0] select = 8'(all_mems());
      bit repair_mode = 0;
      bit serial = 0;
      load_repair();
      if (variant == 2 && build.num_mems > 1) select = 8'h1;
      if (variant == 4 || variant == 6) repair_mode = 1;
      if (variant == 5 && build.num_mems > 1) serial = 1;
      configure(session_word(select, repair_mode, serial, 0, 2), 32'h1);
      if (variant == 6) begin
        note("reference repair session for the timeline of an abort in E - 1");
        start(0, reference);
        wait_until(reference.e + 2);
        readback(reference);
      end
      wait_apb_idle();
      r = vif.cycle + 6;
      q = r + 6 + longint'($urandom_range(30, 4));
      case (variant)
        2: if (build.num_mems == 1) q = r + 1;
        3: q = r + 2;
        4: q = r + 4 + short_slots(select, 1) + longint'(rl) + 7 + 10;
        5: if (serial) q = r + 4 + short_slots(8'h1, 1) + longint'(rl) + 7 + 10;
        6: q = r + (reference.e - reference.r) - 2;
        default: ;
      endcase
      s = predict(r, 0, q);
      request_start(0, r);
      sm_abort_at[q] = 1;
      case (variant)
        0: begin
          note("repair_rst_n in Q + 2, every memory in test mode");
          repair_reset_pulse(q + 2, 1);
        end
        1: begin
          note("repair_rst_n across the end of the drain, repair register reads in and after it");
          repair_reset_pulse(q + 1 + longint'(rl), 3);
          void'(post(ADDR_REPAIR, 0, 0, q + 2 + longint'(rl)));
          void'(post(ADDR_REPAIR + 16'h8, 0, 0, q + 5 + longint'(rl)));
        end
        2: begin
          note((build.num_mems > 1) ? "repair_rst_n in the drain, unselected memories idle" :
                   "repair_rst_n in the drain of an abort that comes before test mode");
          repair_reset_pulse(q + 2, 1);
        end
        3: begin
          note("repair_rst_n in the drain of an abort arbitrated in R + 3");
          repair_reset_pulse(q + 2, 2);
        end
        4: begin
          note("repair_rst_n in the drain of an abort in the retest pass");
          repair_reset_pulse(q + 2, rl);
        end
        5: begin
          note(serial ? "repair_rst_n in the drain of the second serial pass" :
                   "repair_rst_n in the abort's request cycle and through the drain");
          repair_reset_pulse(serial ? q + 1 : q, serial ? 2 : rl + 3);
        end
        default: begin
          note("abort arbitrated in E - 1 of a repair session, repair_rst_n in E - 1 and E");
          repair_reset_pulse(q + 1, 2);
        end
      endcase
      wait_until(s.e + 2);
      if (!s.aborted) error("the model did not take the abort");
      readback(s);
    end
    note("restart with the fuse data loaded again");
    load_repair();
    configure(session_word(8'(all_mems()), 0, 0, 0, 2), 32'h1);
    run_session(1);
  endtask

  // Starts in the last busy cycle and in the first cycle after a session, and while busy
  task test_start_chain();
    session_rec s;
    session_rec next;
    longint r;
    longint q;
    int rl = build.max_rl;
    write(ADDR_IRQ_ENABLE, 32'h3F);
    short_algo();
    configure(session_word(8'(all_mems()), 0, 0, 0, 2), 32'h1);
    early_faults(1);

    note("APB start arbitrated in E - 1 is ignored, sm_start arbitrated in E is served");
    start(0, s);
    wait_until(s.e - 12);
    void'(post(ADDR_CTRL, 1, 32'h1, s.e - 2));
    chain_start(1, s.e - 1);
    wait_chained(s.e - 1, next);
    s = next;

    note("sm_start while busy is ignored, APB start arbitrated in E is served");
    sm_start_at[s.r+3] = 1;
    wait_until(s.e - 12);
    chain_start(0, s.e - 1);

    // Raise sm_start in R + 1 of the chained APB start, so that it meets the first busy cycle
    sm_start_at[s.e] = 1;
    wait_chained(s.e - 1, next);
    s = next;

    note("APB start and sm_start together in E - 1, sm_start wins");
    wait_until(s.e - 12);
    q = s.e + 20 + longint'($urandom_range(30));
    chain_start(1, s.e - 1, q, 1);
    wait_chained(s.e - 1, next);
    s = next;

    note("abort, APB start in the drain, sm_start arbitrated in the first idle cycle");
    sm_abort_at[q] = 1;
    void'(post(ADDR_CTRL, 1, 32'h1, q + 1));
    chain_start(1, q + 2 + longint'(rl));
    void'(post(ADDR_STATUS, 0, 0, q + 3 + longint'(rl)));
    wait_chained(q + 2 + longint'(rl), next);
    if (!s.aborted || s.e != q + 3 + longint'(rl)) begin
      error("the model did not end the abort in Q + 3 + MAX_RL");
    end
    s = next;
    wait_until(s.e + 2);
    readback(s);

    note("refused start: sm_start arbitrated in R + 2 ignored, APB start arbitrated in B served");
    configure(session_word(0, 0, 0, 0, 2), 32'h1);
    wait_apb_idle();
    r = vif.cycle + 6;
    s = predict(r, 0);
    request_start(0, r);
    sm_start_at[r+1] = 1;
    chain_start(0, r + 3);
    wait_chained(r + 3, next);
    s = next;
    wait_until(s.e + 2);
    readback(s);

    note("repair session with a go/no-go SESSION_CFG written in R + 1 for the next session");
    configure(session_word(8'(all_mems()), 1, 0, 0, 2), 32'h1);
    wait_apb_idle();
    r = vif.cycle + 6;
    s = predict(r, 1);
    sm_start_at[r] = 1;
    void'(post(ADDR_SESSION_CFG, 1, session_word(8'(all_mems()), 0, 0, 0, 2), r + 1));
    wait_until(s.e - 12);

    // The abort is arbitrated in E, when the block is no longer busy, so the start still wins
    note("chained go/no-go start and an APB abort both arbitrated in E of the repair session");
    chain_start(1, s.e - 1);
    request_abort(0, s.e - 1);
    wait_chained(s.e - 1, next);
    s = next;
    wait_until(s.e + 2);
    readback(s);
  endtask

  // Staging, ALGO and repair register writes next to the request and end cycles
  task test_staging_meet();
    session_rec s;
    longint r;
    bit [31:0] saved;
    bit [31:0] value;
    bit [31:0] cfg_a = session_word(8'(all_mems()), 0, 0, 0, 2);
    bit [31:0] cfg_b = session_word(8'(all_mems()), 0, 0, 1, 1);
    bit [31:0] cfg_c = session_word(8'(all_mems()), 0, 1, 0, 2);
    short_algo();
    configure(cfg_a, 32'h1);
    early_faults(1);

    note("SESSION_CFG written in R is part of the session");
    wait_apb_idle();
    r = vif.cycle + 6;
    saved = session_cfg;
    session_cfg = cfg_b;
    s = predict(r, 1);
    session_cfg = saved;
    sm_start_at[r] = 1;
    void'(post(ADDR_SESSION_CFG, 1, cfg_b, r));
    wait_until(s.e + 2);
    readback(s);

    note("SESSION_CFG written in R + 1 is kept for the next session");
    wait_apb_idle();
    r = vif.cycle + 6;
    s = predict(r, 1);
    sm_start_at[r] = 1;
    void'(post(ADDR_SESSION_CFG, 1, cfg_c, r + 1));
    wait_until(s.e + 2);
    readback(s);
    read(ADDR_SESSION_CFG, value);
    run_session(0);

    note("ALGO written in R + 1 is used, a staging write in R + 2 is refused");
    write(ADDR_SESSION_CFG, cfg_a);
    wait_apb_idle();
    r = vif.cycle + 6;
    saved = algo[1];
    algo[1] = 32'h0002_0000;
    s = predict(r, 1);
    algo[1] = saved;
    sm_start_at[r] = 1;
    void'(post(ADDR_ALGO + 16'h4, 1, 32'h0002_0000, r + 1));
    void'(post(ADDR_BACKGROUND, 1, 32'h2, r + 4));
    void'(post(ADDR_ALGO + 16'h4, 1, 32'h0, r + 7));
    wait_until(s.e + 2);
    readback(s);
    read(ADDR_BACKGROUND, value);
    read(ADDR_ALGO + 16'h4, value);
    short_algo();

    note("repair register written in R + 1 is used by the go/no-go pass");
    wait_apb_idle();
    r = vif.cycle + 6;
    begin
      bit [31:0] fuse = 32'h8000_0003 & repair_mask(0, 0);
      saved = repair_reg[0][0];
      repair_reg[0][0] = fuse;
      s = predict(r, 1);
      repair_reg[0][0] = saved;
      s.mirror_repair = 1;
      sm_start_at[r] = 1;
      void'(post(ADDR_REPAIR, 1, 32'h8000_0003, r + 1));
      void'(post(ADDR_REPAIR + 16'h8, 1, 32'h0000_0081, r + 4));
    end
    wait_until(s.e + 2);
    readback(s);

    note("staging write in E - 1 is refused");
    wait_apb_idle();
    r = vif.cycle + 6;
    s = predict(r, 1);
    sm_start_at[r] = 1;
    void'(post(ADDR_PAUSE_CYCLES, 1, 32'h33, s.e - 1));
    wait_until(s.e + 2);
    readback(s);
    read(ADDR_PAUSE_CYCLES, value);

    note("staging write in E is taken");
    wait_apb_idle();
    r = vif.cycle + 6;
    s = predict(r, 1);
    sm_start_at[r] = 1;
    void'(post(ADDR_PAUSE_CYCLES, 1, 32'h44, s.e));
    wait_until(s.e + 2);
    readback(s);
    read(ADDR_PAUSE_CYCLES, value);
  endtask

  // LOG_POP and log reads while a session takes fail events
  task test_log_pop();
    write(ADDR_IRQ_ENABLE, 32'h20);
    short_algo();
    for (int m = 0; m < build.num_mems; m++) begin
      for (int n = 0; n < 12; n++) stuck(m, n / 3, random_col(m), random_bit(m), n % 2);
    end
    for (int round = 0; round < 2; round++) begin
      session_rec s;
      longint r;
      longint planned[$];
      longint last = -1;
      int kind = 0;
      configure(session_word(8'(all_mems()), round != 0, 0, 0, 2), 32'h1);
      wait_apb_idle();
      r = vif.cycle + 6;
      s = predict(r, 1);
      s.pop_replay = 1;
      sm_start_at[r] = 1;
      wait_until(r + 2);

      // Plan pops and reads: one on an empty log, one in the cycle before each of the first
      // events shows, pops around the cycle in which the log fills, and random ones
      planned.push_back(r + 4);
      for (int i = 0; i < replay_visible.size(); i++) begin
        if (i < 3 || (i >= 14 && i < 20) || $urandom_range(3) == 0) begin
          planned.push_back(replay_visible[i] - 1 - longint'($urandom_range(1)));
        end
      end
      planned.sort();
      note($sformatf("%0d fail events, pops and reads planned around them", replay_visible.size()));
      foreach (planned[i]) begin
        if (planned[i] < last + 3 || planned[i] <= vif.cycle + 1 || planned[i] >= s.e - 7) continue;
        case (kind % 4)
          0, 2: void'(post(ADDR_LOG_POP, 1, 32'h1, planned[i]));
          1: void'(post(ADDR_LOG_COUNT, 0, 0, planned[i]));
          default: void'(post(ADDR_LOG_HEAD1 + 16'(4 * $urandom_range(2)), 0, 0, planned[i]));
        endcase
        kind++;
        last = planned[i];
      end
      void'(post(ADDR_LOG_DROPPED, 0, 0, last + 3));
      void'(post(ADDR_LOG_POP, 1, 32'h1, s.e - 1));
      wait_until(s.e + 2);
      note($sformatf("%0d entries popped during the session", s.popped));
      readback(s);
    end
  endtask

  // W1C writes to IRQ_STATUS in the cycle in which an event sets the same bit
  task test_irq_meet();
    session_rec s;
    longint r;
    longint q;
    int rl = build.max_rl;
    short_algo();
    configure(session_word(8'(all_mems()), 0, 0, 0, 2), 32'h1);
    early_faults(12);

    for (int offset = 1; offset <= 3; offset++) begin
      note($sformatf("W1C of DONE and FAIL with its decision in E%s",
                     (offset == 3) ? "" : $sformatf(" - %0d", 3 - offset)));
      write(ADDR_IRQ_ENABLE, (offset == 2) ? 32'h1 : 32'h2);
      start(1, s);
      wait_until(s.b + 2);
      void'(post(ADDR_IRQ_STATUS, 1, 32'h3, s.e - 3 + longint'(offset)));
      wait_until(s.e + 2);
      readback(s);
    end

    note("W1C of ABORT in the cycle before the abort ends");
    write(ADDR_IRQ_ENABLE, 32'h4);
    wait_apb_idle();
    r = vif.cycle + 6;
    q = r + 20;
    s = predict(r, 1, q);
    sm_start_at[r] = 1;
    request_abort(0, q);
    void'(post(ADDR_IRQ_STATUS, 1, 32'h4, q + 2 + longint'(rl)));
    wait_until(s.e + 2);
    readback(s);

    note("W1C of CFG_ERR, DONE and FAIL in B - 1 of a refused start");
    write(ADDR_IRQ_ENABLE, 32'h8);
    configure(session_word(0, 0, 0, 0, 2), 32'h1);
    wait_apb_idle();
    r = vif.cycle + 6;
    s = predict(r, 0);
    request_start(0, r);
    void'(post(ADDR_IRQ_STATUS, 1, 32'hB, r + 3));
    wait_until(s.e + 2);
    readback(s);
    configure(session_word(8'(all_mems()), 0, 0, 0, 2), 32'h1);

    note("W1C of START_IGNORED in R + 1 of the ignored sm_start");
    write(ADDR_IRQ_ENABLE, 32'h10);
    wait_apb_idle();
    r = vif.cycle + 6;
    s = predict(r, 0);
    request_start(0, r);
    sm_start_at[r+8] = 1;
    void'(post(ADDR_IRQ_STATUS, 1, 32'h10, r + 9));
    wait_until(s.e + 2);
    readback(s);

    note("W1C of LOG_DROP in the cycle before a drop and in the cycle of one");
    write(ADDR_IRQ_ENABLE, 32'h20);
    wait_apb_idle();
    r = vif.cycle + 6;
    s = predict(r, 1);
    sm_start_at[r] = 1;
    begin
      longint drops[$];
      for (longint c = s.b; c < s.e; c++) begin
        if ((mbm_irq_events(c) & 32'h20) != 0) drops.push_back(c);
      end
      note($sformatf("%0d cycles with a dropped event", drops.size()));
      if (drops.size() == 0) error("no dropped fail event to meet");
      else begin
        void'(post(ADDR_IRQ_STATUS, 1, 32'h20, drops[0] - 1));
        if (drops.size() > 1 && drops[$] >= drops[0] + 3) begin
          void'(post(ADDR_IRQ_STATUS, 1, 32'h20, drops[$]));
        end
      end
    end
    wait_until(s.e + 2);
    readback(s);
  endtask

  // A spare row cell couples into an unrepaired row, so the retest fails with no spare to mark
  task test_retest_failed();
    int used = 0;
    for (int m = 0; m < build.num_mems; m++) begin
      int spare_row = build.rows[m];
      int faulty_row = random_row(m);
      int victim_row = (faulty_row + 1 + int'($urandom_range(build.rows[m] - 2))) % build.rows[m];
      if (build.sr[m] == 0) continue;
      stuck(m, faulty_row, random_col(m), random_bit(m), 1);
      fault(m, MBM_FAULT_INVERSION, victim_row, random_col(m), random_bit(m), 0, spare_row,
            random_col(m), random_bit(m), 0);
      used++;
    end
    note($sformatf("%0d memories with a coupling fault from spare row 0", used));
    configure(session_word(8'(all_mems()), 1, 0, 0, 6), 32'h1);
    run_session(0);
    for (int m = 0; m < build.num_mems; m++) begin
      if (build.sr[m] != 0 && held_mem_status[m][2:0] != 3'd4) begin
        error($sformatf("memory %0d: the model predicts state %0d, the test needs RETEST_FAILED",
                        m, held_mem_status[m][2:0]));
      end
    end
    note("serial repair session over the same faults");
    configure(session_word(8'(all_mems()), 1, 1, 0, 6), 32'h1);
    run_session(1);
  endtask

  // Post reads of the head words and the count from cycle first on, three cycles apart
  function void post_head_reads(longint first);
    bit [15:0] addrs[5] = '{ADDR_LOG_HEAD0, ADDR_LOG_HEAD1, ADDR_LOG_MASK_LO, ADDR_LOG_MASK_HI,
                            ADDR_LOG_COUNT};
    foreach (addrs[i]) void'(post(addrs[i], 0, 0, first + 3 * longint'(i)));
  endfunction

  // Pops in the take cycle of the second event and with the log full as an event arrives,
  // with the head read after each pop and between them
  task test_log_meet();
    session_rec s;
    longint r;
    longint first_pop;
    longint second_pop;
    longint middle;
    write(ADDR_IRQ_ENABLE, 32'h20);
    short_algo();
    for (int m = 0; m < build.num_mems; m++) begin
      for (int n = 0; n < 12; n++) stuck(m, n / 3, n % build.col_mux[m], n % build.dw[m], n % 2);
    end
    configure(session_word(8'(all_mems()), 0, 0, 0, 2), 32'h1);
    wait_apb_idle();
    r = vif.cycle + 6;
    s = predict(r, 1);
    s.pop_replay = 1;
    sm_start_at[r] = 1;
    wait_until(r + 2);
    note($sformatf("%0d fail events", replay_visible.size()));
    if (replay_visible.size() < 18 || replay_visible[1] == replay_visible[0]) begin
      error("the faults give too few fail events, or two in the first cycle");
    end else begin
      first_pop = replay_visible[1] - 1;
      second_pop = replay_visible[17] - 1;
      note($sformatf("pop in cycle %0d with one entry, pop in cycle %0d with the log full",
                     first_pop, second_pop));

      // Read the head after the first pop, midway, just before the second pop and after it
      middle = (first_pop + second_pop) / 2;
      if (middle < first_pop + 18 || middle + 30 > second_pop || second_pop + 15 >= s.e - 7) begin
        error("the pops leave no room for the head reads");
      end else begin
        void'(post(ADDR_LOG_POP, 1, 32'h1, first_pop));
        post_head_reads(first_pop + 3);
        post_head_reads(middle);
        post_head_reads(second_pop - 15);
        void'(post(ADDR_LOG_POP, 1, 32'h1, second_pop));
        post_head_reads(second_pop + 3);
        note($sformatf("head reads from cycles %0d, %0d, %0d and %0d", first_pop + 3, middle,
                       second_pop - 15, second_pop + 3));
      end
    end
    wait_until(s.e + 2);
    note($sformatf("%0d entries popped during the session", s.popped));
    readback(s);
  endtask

  // A start meeting an abort while busy, rst_n in an abort's drain, repair_rst_n at the commit
  task test_reset_meet();
    session_rec s;
    longint q;
    bit [31:0] value;
    write(ADDR_IRQ_ENABLE, 32'h3F);
    short_algo();
    early_faults(2);
    configure(session_word(8'(all_mems()), 0, 0, 0, 2), 32'h1);

    note("sm_start and sm_abort requested in the same cycle while busy");
    wait_apb_idle();
    q = vif.cycle + 6 + 20;
    start(0, s, q, 1);
    sm_start_at[q] = 1;
    wait_until(s.e + 2);
    if (!s.aborted) error("the model did not take the abort");
    readback(s);

    note("rst_n in the first drain cycle of an abort");
    wait_apb_idle();
    q = vif.cycle + 6 + 30;
    start(1, s, q);
    reset_pulse(q + 2, 2);
    wait_until(q + 8);
    read(ADDR_STATUS, value);
    mbm_fill(seed + 1);
    run_session(0);

    note("repair_rst_n in E - 1 of a repair session");
    for (int m = 0; m < build.num_mems; m++) repairable_faults(m);
    configure(session_word(8'(all_mems()), 1, 0, 0, 2), 32'h1);
    start(0, s);
    repair_reset_pulse(s.e - 1, 1);
    wait_until(s.e + 2);
    readback(s);
    configure(session_word(8'(all_mems()), 0, 0, 0, 2), 32'h1);
    run_session(1);
  endtask

  // An element of eight operations: up(w0); up(r0,w1,r1,w0,r0,w1,r1,w0); down(r0)
  task test_long_element();
    program_algo('{32'h0001_0000, 32'h6C6C_001C, 32'h0000_0002});
    for (int m = 0; m < build.num_mems; m++) begin
      stuck(m, random_row(m), random_col(m), random_bit(m), int'($urandom_range(1)));
      fault(m, MBM_FAULT_TRANSITION, random_row(m), random_col(m), random_bit(m), 1);
    end
    configure(session_word(8'(all_mems()), 0, 0, 0, 3), 32'h3);
    run_session(1);
    configure(session_word(8'(all_mems()), 1, 0, 1, 3), 32'h1);
    run_session(0);
  endtask

  // rst_n low in E - 1 of a repair session cancels the commit of that edge
  task test_reset_commit();
    session_rec s;
    bit [31:0] value;
    load_repair();
    for (int m = 0; m < build.num_mems; m++) repairable_faults(m);
    configure(session_word(8'(all_mems()), 1, 0, 0, 2), 32'h1);
    wait_apb_idle();
    start(0, s);
    reset_pulse(s.e - 1, 1);
    wait_until(s.e + 3);
    note("repair registers after the cancelled commit");
    for (int m = 0; m < build.num_mems; m++) begin
      for (int k = 0; k < 3; k++) read(ADDR_REPAIR + 16'(16 * m + 4 * k), value);
    end
    mbm_fill(seed + 1);
    configure(session_word(8'(all_mems()), 0, 0, 0, 2), 32'h1);
    run_session(1);
  endtask

  // Abort arbitrated in E - 1 of a go/no-go and of a repair session, then a restart
  task test_abort_last_cycle();
    short_algo();
    early_faults(2);
    write(ADDR_IRQ_ENABLE, 32'h3F);
    for (int analysis = 0; analysis < 2; analysis++) begin
      session_rec reference;
      session_rec s;
      longint r;
      configure(session_word(8'(all_mems()), analysis != 0, 0, 0, 2), 32'h1);
      note($sformatf("reference %s session for the timeline", (analysis != 0) ? "repair" :
                         "go/no-go"));
      start(0, reference);
      wait_until(reference.e + 2);
      readback(reference);
      wait_apb_idle();
      r = vif.cycle + 6;
      note("abort arbitrated in E - 1");
      s = predict(r, 0, r + (reference.e - reference.r) - 2);
      request_start(0, r);
      request_abort(analysis != 0, r + (reference.e - reference.r) - 2);
      wait_until(s.e + 2);
      if (!s.aborted) error("the model did not take the abort in E - 1");
      readback(s);
    end
    note("restart after the aborts");
    run_session(1);
  endtask

  // Read the results of a session and pop all but keep log entries
  task leave_log(session_rec s, int keep);
    bit [31:0] value;
    int count;
    read(ADDR_STATUS, value);
    for (int m = 0; m < build.num_mems; m++) read(ADDR_MEM + 16'(16 * m + 4), value);
    read(ADDR_LOG_DROPPED, value);
    read(ADDR_LOG_COUNT, value);
    count = int'(value);
    for (int i = 0; i < count - keep; i++) begin
      read(ADDR_LOG_HEAD0, value);
      read(ADDR_LOG_MASK_LO, value);
      write(ADDR_LOG_POP, 32'h1);
    end
    read(ADDR_LOG_COUNT, value);
    read(ADDR_LOG_HEAD1, value);
    if (log_words.size() < keep) begin
      error($sformatf("session R=%0d left %0d log entries, the test needs %0d", s.r,
                      log_words.size(), keep));
    end
    note($sformatf("session R=%0d leaves %0d log entries and %0d dropped events", s.r,
                   log_words.size(), held_dropped));
    write(ADDR_IRQ_STATUS, 32'h3F);
  endtask

  // Start an sm_start session with reads and pops placed around its request cycle
  task start_with_reads(output session_rec s, input bit [15:0] addrs[$], input int offsets[$],
                        input int abort_offset = -1);
    longint r;
    longint q = -1;
    wait_apb_idle();
    r = vif.cycle + 6;
    if (abort_offset >= 0) q = r + longint'(abort_offset);
    s = predict(r, 1, q);
    sm_start_at[r] = 1;
    if (q >= 0) sm_abort_at[q] = 1;
    foreach (addrs[i]) begin
      bit is_pop = addrs[i] == ADDR_LOG_POP;
      void'(post(addrs[i], is_pop, 32'(is_pop), r + longint'(offsets[i])));
    end
  endtask

  // Sessions started with entries still in the fail log: full with drops, partly popped so
  // that the pointers have moved, and before an accepted, a refused and an aborted start
  task test_log_restart();
    session_rec s;
    bit [31:0] go_no_go = session_word(8'(all_mems()), 0, 0, 0, 2);
    write(ADDR_IRQ_ENABLE, 32'h3F);
    short_algo();
    configure(go_no_go, 32'h1);

    note("full log with drops, then a start with reads in R + 1 and after");
    early_faults(12);
    run_session_left(1, 16);
    if (held_dropped == 0) error("the first session dropped no fail event");
    for (int m = 0; m < build.num_mems; m++) mbm_clear_faults(m);
    early_faults(3);
    start_with_reads(s, '{ADDR_LOG_COUNT, ADDR_LOG_DROPPED, ADDR_LOG_HEAD0, ADDR_MEM + 16'h4},
                     '{1, 4, 7, 10});
    wait_until(s.e + 2);
    leave_log(s, 2);

    note("clean session started with two entries left, reads in R + 2 and after");
    for (int m = 0; m < build.num_mems; m++) mbm_clear_faults(m);
    start_with_reads(s, '{ADDR_LOG_COUNT, ADDR_LOG_HEAD1, ADDR_LOG_DROPPED}, '{2, 5, 8});
    wait_until(s.e + 2);
    readback(s);

    note("log wrapped by pops, then a pop in R + 1 of the next start");
    early_faults(12);
    run_session_left(0, 5);
    for (int m = 0; m < build.num_mems; m++) mbm_clear_faults(m);
    early_faults(int'($urandom_range(8, 3)));
    start_with_reads(s, '{ADDR_LOG_POP, ADDR_LOG_COUNT, ADDR_LOG_MASK_LO}, '{1, 4, 7});
    wait_until(s.e + 2);
    leave_log(s, 3);

    note("refused start with entries left");
    write(ADDR_SESSION_CFG, session_word(0, 0, 0, 0, 2));
    start_with_reads(s, '{ADDR_LOG_COUNT, ADDR_LOG_DROPPED}, '{2, 5});
    wait_until(s.e + 2);
    readback(s);

    note("start with entries left and an abort arbitrated in R + 2");
    write(ADDR_SESSION_CFG, go_no_go);
    early_faults(6);
    run_session_left(1, 4);
    start_with_reads(s, '{ADDR_LOG_COUNT, ADDR_LOG_HEAD0}, '{3, 6}, 1);
    wait_until(s.e + 2);
    if (!s.aborted) error("the model did not take the early abort");
    readback(s);

    note("a full session after the restarts");
    run_session(0);
  endtask

  task run_session_left(bit from_sm, int keep);
    session_rec s;
    start(from_sm, s);
    wait_until(s.e + 2);
    leave_log(s, keep);
  endtask

  // ALGO, repair and staging writes decided in R + 1 of a start arbitrated in the first cycle
  // after another session. The start comes from sm_start, because the access of an APB start
  // completes in R + 1 and the next access is decided in R + 3 at the earliest.
  task test_chain_writes();
    session_rec s;
    session_rec next;
    bit [31:0] value;
    int rl = build.max_rl;
    int m = 0;
    write(ADDR_IRQ_ENABLE, 32'h3F);
    short_algo();
    early_faults(2);
    configure(session_word(8'(all_mems()), 0, 0, 0, 2), 32'h1);

    note("ALGO[1] written in R + 1 of an sm_start arbitrated in E");
    start(0, s);
    wait_until(s.e - 12);
    chain_start(1, s.e - 1);
    void'(post(ADDR_ALGO + 16'h4, 1, 32'h0006_0006, s.e));
    wait_chained(s.e - 1, next);
    s = next;

    note("SESSION_CFG written in R + 1 of a chained start is kept for the next session");
    wait_until(s.e - 12);
    chain_start(1, s.e - 1);
    void'(post(ADDR_SESSION_CFG, 1, session_word(8'(all_mems()), 0, 1, 1, 2), s.e));
    wait_chained(s.e - 1, next);
    s = next;
    wait_until(s.e + 2);
    readback(s);
    read(ADDR_SESSION_CFG, value);
    read(ADDR_ALGO + 16'h4, value);

    for (int n = 0; n < build.num_mems; n++) if (build.si[n] > 0) m = n;
    note($sformatf("REPAIR_IO[%0d] written in R + 1 of a chained start", m));
    configure(session_word(8'(all_mems()), 0, 0, 0, 2), 32'h1);
    start(1, s);
    wait_until(s.e - 12);
    chain_start(1, s.e - 1);
    void'(post(ADDR_REPAIR + 16'(16 * m + 8), 1, 32'h0000_8584, s.e));
    wait_chained(s.e - 1, next);
    s = next;

    for (int n = 0; n < build.num_mems; n++) if (build.sr[n] > 0) m = n;
    note($sformatf("REPAIR_ROW[%0d][0] written in R + 1 of the next chained start", m));
    wait_until(s.e - 12);
    chain_start(1, s.e - 1);
    void'(post(ADDR_REPAIR + 16'(16 * m), 1, 32'h8000_0002, s.e));
    wait_chained(s.e - 1, next);
    s = next;
    wait_until(s.e + 2);
    readback(s);

    note("ALGO[0] written in the first cycle after an abort, with a start arbitrated there");
    configure(session_word(8'(all_mems()), 1, 0, 0, 2), 32'h1);
    begin
      longint q;
      wait_apb_idle();
      q = vif.cycle + 40 + longint'($urandom_range(30));
      start(0, s, q, 1);
      chain_start(1, q + 2 + longint'(rl));
      void'(post(ADDR_ALGO, 1, 32'h0031_0008, q + 3 + longint'(rl)));
      wait_chained(q + 2 + longint'(rl), next);
      if (!s.aborted || s.e != q + 3 + longint'(rl)) begin
        error("the model did not end the abort in Q + 3 + MAX_RL");
      end
      s = next;
      wait_until(s.e + 2);
      readback(s);
    end
    read(ADDR_ALGO, value);
  endtask

  // Repair register reads decided in E - 1 return the value before the commit
  task test_commit_read();
    session_rec s;
    int changed = 0;
    int repair_rounds = (build.num_mems < 2) ? 4 : 2 * build.num_mems;
    write(ADDR_IRQ_ENABLE, 32'h3F);
    short_algo();
    for (int round = 0; round <= repair_rounds; round++) begin
      int m = round % build.num_mems;
      int slot;
      bit [31:0] old_value;
      string kind = "repair";
      bit [2:0] implemented;

      // Pick an implemented word, so that the commit can change it
      for (int k = 0; k < 3; k++) implemented[k] = repair_mask(m, k) != 0;
      do slot = int'($urandom_range(2)); while (implemented != 0 && !implemented[slot]);
      load_repair();
      if (round % 2 == 1) begin
        for (int n = 0; n < build.num_mems; n++) begin
          mbm_clear_faults(n);
          repairable_faults(n);
        end
      end
      old_value = repair_reg[m][slot];
      if (round == repair_rounds) kind = "go/no-go";
      configure(session_word(8'(all_mems()), round < repair_rounds, 0, 0, 2), 32'h1);
      note($sformatf("%s session, REPAIR word %0d of memory %0d read in E - 4, E - 1 and E + 2",
                     kind, slot, m));
      wait_apb_idle();
      start(1'(round), s);
      void'(post(ADDR_REPAIR + 16'(16 * m + 4 * slot), 0, 0, s.e - 4));
      void'(post(ADDR_REPAIR + 16'(16 * m + 4 * slot), 0, 0, s.e - 1));
      void'(post(ADDR_REPAIR + 16'(16 * m + 4 * slot), 0, 0, s.e + 2));
      wait_until(s.e + 2);
      note($sformatf("memory %0d word %0d: 0x%08h before the commit, 0x%08h after", m, slot,
                     old_value, repair_reg[m][slot]));
      if (repair_reg[m][slot] != old_value) changed++;
      readback(s);
    end
    if (changed == 0) error("no commit changed the word read in E - 1");
  endtask

  function string access_name(bit is_write);
    if (is_write) return "write";
    return "read";
  endfunction

  // A setup phase driven in the decision cycle of an open access. The open access completes
  // as addressed and the intruding setup writes nothing.
  task test_setup_in_access();
    bit [31:0] value;
    bit [15:0] open_addr[$] = '{ADDR_PAUSE_CYCLES, ADDR_BACKGROUND, ADDR_PAUSE_CYCLES,
                               ADDR_LOG_COUNT, ADDR_ALGO + 16'hC, ADDR_IRQ_ENABLE, ADDR_ID};
    bit open_write[$] = '{0, 1, 1, 0, 1, 1, 0};
    bit [31:0] open_data[$] = '{32'h0, 32'h3, 32'h0000_0101, 32'h1, 32'h000C_0004, 32'h0000_0011,
                                32'h0000_8181};
    bit [15:0] intruder_addr[$] = '{ADDR_SESSION_CFG, ADDR_IRQ_ENABLE, ADDR_CTRL, ADDR_LOG_POP,
                                    ADDR_ID, ADDR_SESSION_CFG, ADDR_REPAIR + 16'h8};
    bit intruder_write[$] = '{1, 1, 1, 1, 0, 0, 1};
    write(ADDR_IRQ_ENABLE, 32'h30);
    write(ADDR_PAUSE_CYCLES, 32'h55);
    short_algo();
    early_faults(2);
    configure(session_word(8'(all_mems()), 0, 0, 0, 2), 32'h1);
    run_session_left(1, 2);

    foreach (open_addr[i]) begin
      apb_txn t;
      apb_txn intruder = new();
      wait_apb_idle();
      intruder.addr = intruder_addr[i];
      intruder.write = intruder_write[i];
      t = post(open_addr[i], open_write[i], open_data[i], vif.cycle + 4);
      t.intruder = intruder;
      while (!t.complete) wait_cycles(1);
      note($sformatf("open %s of 0x%03h completed, intruding %s of 0x%03h ignored",
                     access_name(open_write[i]), open_addr[i], access_name(intruder_write[i]),
                     intruder_addr[i]));
      wait_cycles(2);
      read(intruder_addr[i], value);
      read(open_addr[i], value);
      read(ADDR_CTRL, value);
      read(ADDR_STATUS, value);
      read(ADDR_LOG_COUNT, value);
    end

    note("a session after the broken accesses");
    run_session(0);
  endtask

  // Drive one open access with a setup of another register in its decision cycle, then read
  // both registers back. The decision must fall inside or outside the session as asked.
  task intrude(bit [15:0] open_addr, bit open_write, bit [31:0] data, bit [15:0] intruder_addr,
               bit intruder_write, bit want_busy);
    apb_txn t;
    apb_txn intruder = new();
    bit [31:0] value;
    wait_apb_idle();
    intruder.addr = intruder_addr;
    intruder.write = intruder_write;
    t = post(open_addr, open_write, data, vif.cycle + 4);
    t.intruder = intruder;
    while (!t.complete) wait_cycles(1);
    note($sformatf("open %s of 0x%03h data 0x%08h decided in %0d (busy %0d, LOCK %0d), slverr %0d, intruding %s of 0x%03h ignored",
                   access_name(open_write), open_addr, data, t.decision, busy(t.decision), lock,
                   t.slverr, access_name(intruder_write), intruder_addr));
    if (busy(t.decision) != want_busy) begin
      error($sformatf("open access to 0x%03h decided in %0d, outside the planned busy state %0d",
                      open_addr, t.decision, want_busy));
    end

    // Check both registers and the session state against the mirror and the model
    wait_cycles(2);
    read(intruder_addr, value);
    read(open_addr, value);
    read(ADDR_CTRL, value);
    read(ADDR_STATUS, value);
    read(ADDR_IRQ_STATUS, value);
    read(ADDR_IRQ_ENABLE, value);
    read(ADDR_LOG_COUNT, value);
  endtask

  // Setup phases inside open accesses that are refused for a busy block or for LOCK, accepted
  // while a session runs, and reads in a session. Each intruding setup addresses a register
  // with other refusal rules than the open access, and a write that it made would show in
  // the mirror or in the model's session.
  task test_setup_in_session();
    session_rec s;
    write(ADDR_IRQ_ENABLE, 32'h30);
    write(ADDR_PAUSE_CYCLES, 32'h55);
    short_algo();
    early_faults(2);
    configure(session_word(8'(all_mems()), 0, 0, 0, 2), 32'h3);

    note("APB session: accepted, busy-refused and read accesses");
    start(0, s);
    wait_until(s.b + 10);
    intrude(ADDR_CTRL, 1, 32'h0000_0001, ADDR_SESSION_CFG, 1, 1);
    intrude(ADDR_SESSION_CFG, 1, 32'h0000_003F, ADDR_IRQ_ENABLE, 1, 1);
    intrude(ADDR_ALGO + 16'h8, 1, 32'h0000_0001, ADDR_LOG_POP, 1, 1);
    intrude(ADDR_PAUSE_CYCLES, 1, 32'h0000_0010, ADDR_IRQ_STATUS, 1, 1);
    intrude(ADDR_REPAIR + 16'h4, 1, 32'h8000_0003, ADDR_CTRL, 1, 1);
    intrude(ADDR_IRQ_ENABLE, 1, 32'h0000_0031, ADDR_REPAIR, 1, 1);
    intrude(ADDR_IRQ_STATUS, 1, 32'h0000_0010, ADDR_BACKGROUND, 1, 1);
    intrude(16'h00C, 1, 32'h0000_0003, ADDR_IRQ_ENABLE, 1, 1);
    intrude(ADDR_STATUS, 0, 32'h0000_0002, ADDR_CTRL, 1, 1);
    intrude(ADDR_MEM + 16'h4, 0, 32'h0000_0001, ADDR_LOG_POP, 1, 1);
    intrude(ADDR_REPAIR, 0, 32'h0000_003F, ADDR_IRQ_ENABLE, 1, 1);
    intrude(ADDR_LOG_HEAD0, 0, 32'h0000_0000, 16'h008, 0, 1);
    intrude(ADDR_IRQ_ENABLE, 0, 32'h0000_0001, ADDR_ALGO, 1, 1);
    if (vif.cycle >= s.e) error("the session ended before the last intruded access");
    wait_until(s.e + 2);
    readback(s);

    note("LOCK set: locked writes with other targets intruding while idle");
    write(ADDR_CTRL, 32'h100);
    intrude(ADDR_SESSION_CFG, 1, 32'h0000_003F, ADDR_IRQ_ENABLE, 1, 0);
    intrude(ADDR_CTRL, 1, 32'h0000_0011, ADDR_IRQ_ENABLE, 1, 0);
    intrude(ADDR_IRQ_ENABLE, 1, 32'h0000_0031, ADDR_CTRL, 1, 0);

    note("LOCK set: sm_start session with locked, busy and read accesses");
    start(1, s);
    wait_until(s.b + 10);
    intrude(ADDR_CTRL, 1, 32'h0000_0002, ADDR_IRQ_ENABLE, 1, 1);
    intrude(ADDR_BACKGROUND, 1, 32'h0000_0001, ADDR_LOG_POP, 1, 1);
    intrude(ADDR_IRQ_STATUS, 1, 32'h0000_0003, ADDR_CTRL, 1, 1);
    intrude(ADDR_CTRL, 0, 32'h0000_0002, ADDR_PAUSE_CYCLES, 1, 1);
    if (vif.cycle >= s.e) error("the session ended before the last intruded access");
    wait_until(s.e + 2);
    readback(s);

    note("rst_n clears LOCK, then a session after the broken accesses");
    wait_apb_idle();
    reset_pulse(vif.cycle + 2, 3);
    wait_cycles(6);
    run_session(0);
  endtask

  // Pick one of two strings, which a ternary of literals would pad to one width
  function string choose(bit first, string if_set, string if_clear);
    if (first) return if_set;
    return if_clear;
  endfunction

  // Stuck cells on a diagonal of rows and bits, one more than the spares can cover
  function void unrepairable_faults(int m);
    for (int n = 0; n <= build.sr[m] + build.si[m]; n++) begin
      stuck(m, (5 * n + 1) % build.rows[m], random_col(m), n % build.dw[m], n % 2);
    end
  endfunction

  // repair_rst_n low in E - 3, E - 2 and E - 1 of repair sessions that commit every memory,
  // and that leave memory 0 alone as unrepairable. The commit in E - 1 writes over the reset
  // values, and a memory that it leaves alone keeps the zero registers.
  task test_repair_reset_end();
    session_rec s;
    write(ADDR_IRQ_ENABLE, 32'h3F);
    short_algo();
    for (int variant = 0; variant < 6; variant++) begin
      int back = 3 - variant % 3;
      bit leave_alone = variant >= 3;
      int slot;
      bit [15:0] watched;
      do slot = int'($urandom_range(2)); while (repair_mask(0, slot) == 0);
      watched = ADDR_REPAIR + 16'(4 * slot);
      load_repair();
      for (int m = 0; m < build.num_mems; m++) begin
        mbm_clear_faults(m);
        stuck(m, random_row(m), random_col(m), random_bit(m), 1);
      end
      if (leave_alone) begin
        mbm_clear_faults(0);
        unrepairable_faults(0);
      end
      configure(session_word(8'(all_mems()), 1, 0, 0, 2), 32'h1);
      note($sformatf("repair_rst_n in E - %0d of a repair session, memory 0 %s", back,
                     choose(leave_alone, "unrepairable", "repairable")));
      start(1'(variant % 2), s);
      repair_reset_pulse(s.e - longint'(back), 1);
      void'(post(watched, 0, 0, s.e - 4));
      void'(post(watched, 0, 0, s.e - 1));
      void'(post(watched, 0, 0, s.e + 2));
      wait_until(s.e + 2);
      if (leave_alone != (held_mem_status[0][2:0] == 3'd3)) begin
        error($sformatf("memory 0: the model predicts state %0d, the test needs %s",
                        held_mem_status[0][2:0],
                        choose(leave_alone, "UNREPAIRABLE", "a committed state")));
      end
      note($sformatf("memory 0 repair words after the commit: 0x%08h 0x%08h 0x%08h",
                     repair_reg[0][0], repair_reg[0][1], repair_reg[0][2]));
      if (back > 1 && !leave_alone && repair_reg[0] == '{0, 0, 0}) begin
        error("the commit wrote no spare of memory 0, the test needs one");
      end
      readback(s);
    end
    note("go/no-go session with the registers that the last commit left");
    configure(session_word(8'(all_mems()), 0, 0, 0, 2), 32'h1);
    run_session(1);
  endtask

  // Aborts whose flush meets a read in flight. The first failing read of a pass is issued
  // from three cycles before Q to Q + 2, so that it counts or is discarded by its read latency.
  task test_abort_read();
    int step = 6;
    write(ADDR_IRQ_ENABLE, 32'h3F);
    short_algo();

    // Fail the r0 read of address step 6 in every memory, with FAST_ROW 0
    for (int m = 0; m < build.num_mems; m++) begin
      mbm_clear_faults(m);
      stuck(m, step / build.col_mux[m], step % build.col_mux[m], random_bit(m), 1);
    end
    for (int offset = -3; offset <= 2; offset++) begin
      session_rec s;
      longint r;
      longint read_cycle;
      longint q;
      bit analysis = offset % 2 != 0;
      bit abort_sm = $urandom_range(1) != 0;
      configure(session_word(8'(all_mems()), analysis, 0, 0, 2), 32'h1);
      wait_apb_idle();
      r = vif.cycle + 6;

      // The r0 read of a step is slot 1 of it, on the pins in B + 2 + slot
      read_cycle = r + 4 + 2 + 4 * longint'(step) + 1;
      q = read_cycle - longint'(offset);
      note($sformatf("%s with the failing read issued %0d cycles after Q, %s session",
                     choose(abort_sm, "sm_abort", "APB abort"), offset,
                     choose(analysis, "repair", "go/no-go")));
      s = predict(r, 1, q);
      sm_start_at[r] = 1;
      request_abort(abort_sm, q);
      wait_until(s.e + 2);
      if (!s.aborted) error("the model did not take the abort");

      // A read issued in Q - RL or earlier makes its fail event, a later one makes none
      for (int m = 0; m < build.num_mems; m++) begin
        bit [31:0] counted = (offset <= -build.rl[m]) ? 1 : 0;
        if (held_mem_fails[m] != counted) begin
          error($sformatf("memory %0d (RL %0d): the model counts %0d fail events, the rule %0d",
                          m, build.rl[m], held_mem_fails[m], counted));
        end
      end
      readback(s);
    end
    note("restart after the aborts");
    run_session(0);
  endtask

  // Aborts of sessions that the safety manager claims

  localparam bit [31:0] STATUS_CLAIMED_ABORT = 32'h0000_001A;  // ABORTED, DONE, FAIL

  // Raise sm_start in cycle r for one to three cycles; the cycles it stays high
  function int raise_sm_start(longint r);
    int hold = int'($urandom_range(3, 1));
    for (int n = 0; n < hold; n++) sm_start_at[r+longint'(n)] = 1;
    return hold;
  endfunction

  // Wait until just after the rising edge that begins cycle target
  task wait_exact(longint target);
    while (vif.cycle < target) begin
      @(posedge vif.clk);
      #1;
    end
  endtask

  // Compare the result ports in the last drain cycle and in Q + 3 + MAX_RL with the rule
  task check_abort_end(longint q, bit claimed);
    longint last = q + 2 + longint'(build.max_rl);
    if (vif.cycle > last) begin
      error($sformatf("abort end of Q=%0d checked too late, in cycle %0d", q, vif.cycle));
      return;
    end
    wait_exact(last);
    if (vif.done !== 1'b0 || vif.pass !== 1'b0 || vif.fail !== 1'b0) begin
      error($sformatf("Q + 2 + MAX_RL = %0d: done/pass/fail %0d%0d%0d, expected 000", last,
                      vif.done, vif.pass, vif.fail));
    end
    wait_exact(last + 1);
    if (vif.done !== claimed || vif.pass !== 1'b0 || vif.fail !== claimed ||
        vif.bist_active !== 1'b0) begin
      error($sformatf("Q + 3 + MAX_RL = %0d: bist_active/done/pass/fail %0d%0d%0d%0d, %s 0%0d0%0d",
                      last + 1, vif.bist_active, vif.done, vif.pass, vif.fail, "expected",
                      claimed, claimed));
    end else begin
      note($sformatf("Q + 3 + MAX_RL = %0d: done and fail %s", last + 1,
                     choose(claimed, "rose", "stayed low")));
    end
  endtask

  // Read a register and compare it with a value worked out from the rule
  task expect_register(bit [15:0] addr, bit [31:0] expected, string what);
    bit [31:0] value;
    read(addr, value);
    if (value !== expected) begin
      error($sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, value, expected));
    end
  endtask

  // Check the model's abort timing before relying on it
  function void check_predicted_abort(session_rec s, longint q);
    if (!s.aborted || s.e != q + 3 + longint'(build.max_rl)) begin
      error($sformatf("model: abort of Q=%0d ends in %0d, aborted %0d", q, s.e, s.aborted));
    end
  endfunction

  // APB go/no-go session, an sm_start ignored 20 to 220 cycles later, an APB abort after it
  task test_missed_abort();
    write(ADDR_IRQ_ENABLE, 32'h3F);
    short_algo();
    configure(session_word(8'(all_mems()), 0, 0, 0, 2), 32'h1);
    for (int round = 0; round < 3; round++) begin
      session_rec s;
      longint r;
      longint t;
      longint q;
      wait_apb_idle();
      r = vif.cycle + 6;
      t = r + longint'($urandom_range(220, 20));
      q = t + longint'($urandom_range(100, 3));
      note($sformatf("round %0d: APB start R=%0d, sm_start in %0d, APB abort Q=%0d", round, r, t,
                     q));
      s = predict(r, 0, q);
      check_predicted_abort(s, q);
      request_start(0, r);
      void'(raise_sm_start(t));
      if (q >= t + 5) void'(post(ADDR_STATUS, 0, 0, t + 2));
      request_abort(0, q);
      check_abort_end(q, 1);
      expect_register(ADDR_STATUS, STATUS_CLAIMED_ABORT | 32'h80, "STATUS after the abort");
      expect_register(ADDR_IRQ_STATUS, 32'h17, "IRQ_STATUS after the abort");
      wait_until(s.e + 2);
      readback(s);
    end
    note("restart without a missed sm_start");
    run_session(0);
  endtask

  // Abort and sm_start arbitrated in the same cycle while busy: the abort acts and the
  // sm_start sets SM_MISSED. An APB start lost the same way sets no SM_MISSED.
  task test_abort_start_tie();
    write(ADDR_IRQ_ENABLE, 32'h3F);
    short_algo();
    configure(session_word(8'(all_mems()), 0, 0, 0, 2), 32'h1);
    for (int round = 0; round < 4; round++) begin
      session_rec s;
      longint r;
      longint q;
      bit abort_sm = round % 2 != 0;
      bit apb_start = round == 3;
      wait_apb_idle();
      r = vif.cycle + 6;
      q = r + longint'($urandom_range(200, 10));
      note($sformatf("round %0d: %s and %s both in Q=%0d of an APB session", round,
                     choose(abort_sm, "sm_abort", "APB abort"),
                     choose(apb_start, "APB start", "sm_start"), q));
      s = predict(r, 0, q);
      check_predicted_abort(s, q);
      request_start(0, r);
      request_abort(abort_sm, q);
      if (apb_start) void'(post(ADDR_CTRL, 1, 32'h1, q));
      else void'(raise_sm_start(q));
      void'(post(ADDR_STATUS, 0, 0, q + 3));
      check_abort_end(q, !apb_start);
      expect_register(ADDR_STATUS, apb_start ? 32'h10 : STATUS_CLAIMED_ABORT | 32'h80,
                      "STATUS after the abort");
      expect_register(ADDR_IRQ_STATUS, apb_start ? 32'h14 : 32'h17, "IRQ_STATUS after the abort");
      wait_until(s.e + 2);
      readback(s);
    end
    note("restart after the ties");
    run_session(1);
  endtask

  // sm_start arbitrated in each drain cycle of an APB session's abort, up to Q + 2 + MAX_RL,
  // then one arbitrated in Q + 3 + MAX_RL, which is served
  task test_drain_start();
    int rl = build.max_rl;
    write(ADDR_IRQ_ENABLE, 32'h3F);
    short_algo();
    configure(session_word(8'(all_mems()), 0, 0, 0, 2), 32'h1);
    for (int offset = 1; offset <= rl + 2; offset++) begin
      session_rec s;
      session_rec next;
      longint r;
      longint q;
      bit abort_sm = $urandom_range(1) != 0;
      bit served = offset == rl + 2;
      wait_apb_idle();
      r = vif.cycle + 6;
      q = r + longint'($urandom_range(150, 10));
      note($sformatf("%s in Q=%0d, sm_start arbitrated in Q + %0d, %s",
                     choose(abort_sm, "sm_abort", "APB abort"), q, offset + 1,
                     choose(served, "served", "in the drain")));
      s = predict(r, 0, q);
      check_predicted_abort(s, q);
      request_start(0, r);
      request_abort(abort_sm, q);
      if (served) chain_start(1, q + longint'(offset));
      else void'(raise_sm_start(q + longint'(offset)));
      check_abort_end(q, !served);
      if (served) begin
        wait_chained(q + longint'(offset), next);
        wait_until(next.e + 2);
        readback(next);
        expect_register(ADDR_STATUS, 32'h46, "STATUS after the served sm_start");
      end else begin
        expect_register(ADDR_STATUS, STATUS_CLAIMED_ABORT | 32'h80, "STATUS after the abort");
        wait_until(s.e + 2);
        readback(s);
      end
    end
  endtask

  // Software aborts sessions that sm_start started, go/no-go and repair, in a pass, in
  // R + 2, in R + 3 and in E - 1, and a refused one in R + 3
  task test_abort_sm_session();
    session_rec timeline;
    longint length;
    write(ADDR_IRQ_ENABLE, 32'h3F);
    short_algo();
    for (int m = 0; m < build.num_mems; m++) repairable_faults(m);
    configure(session_word(8'(all_mems()), 0, 0, 0, 2), 32'h1);
    note("reference sm_start session for the timeline");
    start(1, timeline);
    wait_until(timeline.e + 2);
    readback(timeline);
    length = timeline.e - timeline.r;
    for (int round = 0; round < 6; round++) begin
      session_rec s;
      longint r;
      longint q;
      string where;
      bit refused = round == 5;
      configure(session_word(refused ? 8'h0 : 8'(all_mems()), round == 1, 0, 0, 2), 32'h1);
      wait_apb_idle();
      r = vif.cycle + 6;
      case (round)
        0, 1: begin
          q = r + 4 + longint'($urandom_range(int'(length / 2), 8));
          where = "in a pass";
        end
        2: begin
          q = r + 1;
          where = "arbitrated in R + 2";
        end
        3, 5: begin
          q = r + 2;
          where = "arbitrated in R + 3";
        end
        default: begin
          q = r + length - 2;
          where = "arbitrated in E - 1";
        end
      endcase
      note($sformatf("APB abort %s of %s %s session started by sm_start", where,
                     choose(refused, "a refused", "an accepted"),
                     choose(round == 1, "repair", "go/no-go")));
      s = predict(r, 1, q);
      check_predicted_abort(s, q);
      void'(raise_sm_start(r));
      request_abort(0, q);
      if (round == 4) begin
        wait_exact(r + length);
        if (vif.done !== 1'b0) error("done rose in E despite the abort in E - 1");
      end
      check_abort_end(q, 1);
      expect_register(ADDR_STATUS, STATUS_CLAIMED_ABORT | 32'h40, "STATUS after the abort");
      expect_register(ADDR_CFG_ERROR, 0, "CFG_ERROR after the abort");
      wait_until(s.e + 2);
      readback(s);
    end
    note("restart after the aborts");
    configure(session_word(8'(all_mems()), 1, 0, 0, 2), 32'h1);
    run_session(1);
  endtask

  // Random sm_start and abort placement over short go/no-go sessions, answered by the
  // safety-manager scoreboard. The first five iterations place aborts in R + 2 and R + 3
  // of accepted and refused sm starts and in E - 1, the rest are drawn.
  task test_sm_random();
    int rl = build.max_rl;
    int iterations = (build.num_mems > 1) ? 12 : 16;
    int forced_placement[5] = '{1, 2, 1, 2, 4};
    bit forced_refused[5] = '{0, 0, 1, 1, 0};
    int answered_before;
    write(ADDR_IRQ_ENABLE, 32'h3F);
    short_algo();
    for (int iteration = 0; iteration < iterations; iteration++) begin
      session_rec s;
      session_rec next;
      longint r;
      longint e;
      longint q = -1;
      longint extra[$];
      int hold = 0;
      int placement = int'($urandom_range(6));
      bit from_sm = $urandom_range(2) != 0;
      bit refused = $urandom_range(3) == 0;
      bit abort_sm;
      bit chain = $urandom_range(3) == 0;
      bit [7:0] select;
      string text;
      if (iteration < 5) begin
        placement = forced_placement[iteration];
        refused = forced_refused[iteration];
        from_sm = 1;
      end

      // Memories, faults and configuration
      do select = 8'($urandom) & 8'(all_mems()); while (select == 0);
      for (int m = 0; m < build.num_mems; m++) begin
        mbm_clear_faults(m);
        if ($urandom_range(2) == 0) stuck(m, random_row(m) % 4, random_col(m), random_bit(m), 1);
      end
      configure(session_word(refused ? 8'h0 : select, 0, 0, 0, 2), 32'h1);
      wait_apb_idle();
      r = vif.cycle + 6;
      e = refused ? r + 4 : r + short_slots(select, 1) + longint'(rl) + 11;

      // Abort placement: none, R + 2, R + 3, in the session, E - 1, or E where it finds
      // the block idle
      case (placement)
        0: q = -1;
        1: q = r + 1;
        2: q = r + 2;
        3: q = (e - r > 8) ? r + 3 + longint'($urandom_range(int'(e - r) - 6)) : r + 2;
        4: q = e - 2;
        5: q = e - 1;
        default: q = -1;
      endcase
      abort_sm = (!from_sm && q >= 0 && q < r + 3) || $urandom_range(1) != 0;
      text = $sformatf("iteration %0d: %s %s start R=%0d, E=%0d", iteration,
                       choose(refused, "refused", "accepted"), source_name(from_sm), r, e);
      if (q >= 0) begin
        text = {text, $sformatf(", %s Q=%0d", choose(abort_sm, "sm_abort", "APB abort"), q)};
      end
      s = predict(r, from_sm, q);
      if (q < 0 || q == e - 1) begin
        if (s.aborted || s.e != e) begin
          error($sformatf("model: session ends in %0d, the rule %0d", s.e, e));
        end
      end else begin
        check_predicted_abort(s, q);
      end
      if (from_sm) hold = raise_sm_start(r);
      else request_start(0, r);
      if (q >= 0) request_abort(abort_sm, q);

      // sm_start rises while busy: random ones, one in Q, one in the last drain cycle,
      // each a single cycle with a low cycle before it
      begin
        longint first = r + longint'(hold) + 1;
        longint last = s.e - (chain ? 3 : 2);
        longint candidates[$];
        if (s.aborted && q >= first && $urandom_range(1) != 0) candidates.push_back(q);
        if (s.aborted && $urandom_range(1) != 0) candidates.push_back(s.e - 2);
        repeat ($urandom_range(3)) begin
          if (last >= first) begin
            candidates.push_back(first + longint'($urandom_range(int'(last - first))));
          end
        end
        candidates.sort();
        foreach (candidates[i]) begin
          if (candidates[i] < first || candidates[i] > last) continue;
          if (extra.size() > 0 && candidates[i] <= extra[$] + 1) continue;
          extra.push_back(candidates[i]);
          sm_start_at[candidates[i]] = 1;
        end
      end
      if (extra.size() > 0) text = {text, ", sm_start while busy in"};
      foreach (extra[i]) text = {text, $sformatf(" %0d", extra[i])};
      if (chain) text = {text, $sformatf(", sm_start served in %0d", s.e - 1)};
      note(text);

      answered_before = sm_answered;
      if (chain) begin
        chain_start(1, s.e - 1);
        wait_chained(s.e - 1, next);
        wait_until(next.e + 2);
        readback(next);
      end else begin
        wait_until(s.e + 2);
        readback(s);
      end
      note($sformatf("iteration %0d: %0d sm_start rises answered", iteration,
                     sm_answered - answered_before));
      foreach (sm_waiting[i]) error($sformatf("sm_start of cycle %0d has no done after its session",
                                              sm_waiting[i].r));
      sm_waiting.delete();
    end
  endtask

  // Requests that meet an abort's drain in APB sessions that no sm_start claims: a second
  // abort, an APB start lost to the abort, a W1C of ABORT and rst_n. done stays low in each.
  task test_drain_meet();
    int rl = build.max_rl;
    write(ADDR_IRQ_ENABLE, 32'h3F);
    short_algo();
    early_faults(2);
    configure(session_word(8'(all_mems()), 0, 0, 0, 2), 32'h1);
    for (int meet = 0; meet < 5; meet++) begin
      session_rec s;
      longint r;
      longint q;
      bit [31:0] value;
      wait_apb_idle();
      r = vif.cycle + 6;
      q = r + 10 + longint'($urandom_range(40));
      s = predict(r, 0, q);
      check_predicted_abort(s, q);
      request_start(0, r);
      case (meet)
        0: begin
          note("sm_abort in Q, APB abort arbitrated in the last drain cycle");
          request_abort(1, q);
          request_abort(0, q + 1 + longint'(rl));
        end
        1: begin
          note("APB abort in Q, sm_abort arbitrated in the first drain cycle");
          request_abort(0, q);
          request_abort(1, q + 1);
        end
        2: begin
          note("sm_abort and APB start in Q");
          request_abort(1, q);
          void'(post(ADDR_CTRL, 1, 32'h1, q));
        end
        3: begin
          note("W1C of ABORT in the last drain cycle");
          request_abort(1, q);
          void'(post(ADDR_IRQ_STATUS, 1, 32'h4, q + 2 + longint'(rl)));
        end
        default: begin
          note("rst_n in the last drain cycle");
          request_abort(1, q);
          reset_pulse(q + 2 + longint'(rl), 2);
        end
      endcase
      if (meet < 4) begin
        check_abort_end(q, 0);
        wait_until(s.e + 2);
        readback(s);
      end else begin
        wait_until(q + 8 + longint'(rl));
        read(ADDR_STATUS, value);
        mbm_fill(seed + 1);
        write(ADDR_IRQ_ENABLE, 32'h3F);
      end
    end
    note("restart after the meets");
    run_session(0);
  endtask
endclass
