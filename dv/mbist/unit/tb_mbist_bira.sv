// Repair analyzer unit testbench

module tb_mbist_bira #(
    parameter int ROWS = 16,
    parameter int DATA_WIDTH = 64,
    parameter int SPARE_ROWS = 2,
    parameter int SPARE_IOS = 2
);
  import rlb_mbist_pkg::*;

  localparam longint WATCHDOG_CYCLES = 20_000_000;
  localparam int MAX_REPORTED = 20;
  localparam int MAX_EVENTS = 32;
  localparam int SPARES = SPARE_ROWS + SPARE_IOS;
  localparam int NUM_ORDERS = num_analyzers(SPARE_ROWS, SPARE_IOS);
  localparam logic [MAX_DATA_WIDTH-1:0] WORD_MASK =
      (DATA_WIDTH >= MAX_DATA_WIDTH) ? '1 : (64'd1 << DATA_WIDTH) - 64'd1;
  localparam logic [MAX_SPARES-1:0] ALL_GOOD_ROWS = MAX_SPARES'((1 << SPARE_ROWS) - 1);
  localparam logic [MAX_SPARES-1:0] ALL_GOOD_IOS = MAX_SPARES'((1 << SPARE_IOS) - 1);

  typedef logic [MAX_DATA_WIDTH-1:0] mask_t;

  // Verdict of one map from the subset search
  typedef struct {
    bit repairable;
    int minimum;
  } verdict_t;

  // Result of the specification's analyzer rule
  typedef struct {
    bit found;
    repair_t solution;
  } rule_result_t;

  // Counts of one spare kind
  typedef struct {
    int maps;
    int repairable;
    int misses;
    int false_claims;
    int non_minimal;
    int bad_solutions;
    int fail_seen_errors;
    int rule_mismatches;
  } tally_t;

  logic clk;
  logic rst_n;
  bit   reset_low;

  rlb_mbist_bira_if #(.NUM_MEMS(1)) bira_bus ();
  rlb_mbist_mem_if mem_bus ();

  // Copy the analyzer's results into the shared bus as the top level does
  assign bira_bus.fail_seen[0] = mem_bus.fail_seen;
  assign bira_bus.found[0] = mem_bus.found;
  assign bira_bus.solution[0] = mem_bus.solution;

  rlb_mbist_bira #(
      .MEM_INDEX(0),
      .NUM_MEMS(1),
      .ROWS(ROWS),
      .DATA_WIDTH(DATA_WIDTH),
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_IOS(SPARE_IOS)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .bira (bira_bus.bira),
      .mem  (mem_bus.bira)
  );

  // Clock and cycle count
  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint cycle;
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  string test_name;
  string config_name;
  int errors;
  string first_error;

  function automatic void report(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= MAX_REPORTED) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Current fail map and its spare limits
  int num_events;
  int event_row[MAX_EVENTS];
  mask_t event_mask[MAX_EVENTS];
  logic [MAX_SPARES-1:0] good_rows;
  logic [MAX_SPARES-1:0] good_ios;

  function automatic int count_ones(logic [63:0] value);
    return $countones(value);
  endfunction

  function automatic string map_text();
    string text = $sformatf(
        "good rows %b good IOs %b, %0d events:", good_rows, good_ios, num_events
    );
    for (int e = 0; e < num_events; e++)
    text = {text, $sformatf(" (row %0d, mask %h)", event_row[e], event_mask[e])};
    return text;
  endfunction

  // Draw a nonzero fail mask of one of several densities
  function automatic mask_t random_mask();
    mask_t mask;
    int bit_index = $urandom % DATA_WIDTH;
    case ($urandom % 7)
      0: mask = mask_t'(1) << bit_index;
      1: mask = (mask_t'(1) << bit_index) | (mask_t'(1) << ($urandom % DATA_WIDTH));
      2: mask = {$urandom, $urandom} & {$urandom, $urandom} & {$urandom, $urandom};
      3: mask = {$urandom, $urandom};
      4: mask = {$urandom, $urandom} | {$urandom, $urandom};
      5: mask = WORD_MASK;
      default: mask = ((mask_t'(1) << (1 + $urandom % 6)) - 1) << bit_index;
    endcase
    mask &= WORD_MASK;
    if (mask == 0) mask = mask_t'(1) << bit_index;
    return mask;
  endfunction

  function automatic void add_event(int row, mask_t mask);
    if (num_events == MAX_EVENTS) return;
    event_row[num_events]  = row;
    event_mask[num_events] = mask;
    num_events++;
  endfunction

  // Draw a map from faulty rows, faulty IOs and single cells, shuffled, with
  // fails of one word sometimes merged into a single read
  function automatic void draw_map();
    num_events = 0;
    if ($urandom % 32 == 0) return;
    if ($urandom % 4 == 0) begin
      int count = 1 + $urandom % 12;
      repeat (count) add_event($urandom % ROWS, random_mask());
    end else begin
      int faulty_rows = $urandom % (SPARE_ROWS + 2);
      int faulty_ios = $urandom % (SPARE_IOS + 2);
      int cells = $urandom % 3;
      repeat (faulty_rows) begin
        int row = $urandom % ROWS;
        repeat (1 + $urandom % 4) add_event(row, random_mask());
      end
      repeat (faulty_ios) begin
        int bit_index = $urandom % DATA_WIDTH;
        repeat (1 + $urandom % 4) add_event($urandom % ROWS, mask_t'(1) << bit_index);
      end
      repeat (cells) begin
        int row = $urandom % ROWS;
        int bit_index = $urandom % DATA_WIDTH;
        repeat (1 + $urandom % 2) add_event(row, mask_t'(1) << bit_index);
      end
    end

    // Shuffle
    for (int e = num_events - 1; e > 0; e--) begin
      int other = $urandom % (e + 1);
      int row = event_row[e];
      mask_t mask = event_mask[e];
      event_row[e] = event_row[other];
      event_mask[e] = event_mask[other];
      event_row[other] = row;
      event_mask[other] = mask;
    end

    // Merge some fails of one row into one word
    for (int e = 0; e < num_events; e++) begin
      for (int later = e + 1; later < num_events; later++) begin
        if (event_row[later] == event_row[e] && $urandom % 3 == 0) begin
          event_mask[e] |= event_mask[later];
          for (int move = later; move < num_events - 1; move++) begin
            event_row[move]  = event_row[move+1];
            event_mask[move] = event_mask[move+1];
          end
          num_events--;
          later--;
        end
      end
    end
  endfunction

  // Draw spare limits, every spare good or a random set with at least one bad
  function automatic void draw_spares(bit faulty);
    good_rows = ALL_GOOD_ROWS;
    good_ios  = ALL_GOOD_IOS;
    if (!faulty || SPARES == 0) return;
    do begin
      good_rows = MAX_SPARES'($urandom) & ALL_GOOD_ROWS;
      good_ios  = MAX_SPARES'($urandom) & ALL_GOOD_IOS;
    end while (good_rows == ALL_GOOD_ROWS && good_ios == ALL_GOOD_IOS);
  endfunction

  // Search every set of at most the good row count of faulty rows, and count the
  // IOs that the rest of the fails need
  function automatic verdict_t search();
    verdict_t verdict;
    int rows[$];
    mask_t row_fails[$];
    int row_limit = count_ones(64'(good_rows));
    int io_limit = count_ones(64'(good_ios));
    verdict.repairable = 0;
    verdict.minimum = 1 << 30;

    // Collect faulty rows
    for (int e = 0; e < num_events; e++) begin
      int found[$] = rows.find_first_index(r) with (r == event_row[e]);
      if (found.size() == 0) begin
        rows.push_back(event_row[e]);
        row_fails.push_back(event_mask[e]);
      end else row_fails[found[0]] |= event_mask[e];
    end

    // Try the empty set, single rows and pairs
    for (int first = -1; first < rows.size(); first++) begin
      for (int second = -1; second < rows.size(); second++) begin
        mask_t ios = '0;
        int used;
        if (first >= 0 && second <= first) continue;
        used = int'(first >= 0) + int'(second >= 0);
        if (used > row_limit) continue;
        for (int r = 0; r < rows.size(); r++) if (r != first && r != second) ios |= row_fails[r];
        if (count_ones(ios) <= io_limit) begin
          verdict.repairable = 1;
          if (used + count_ones(ios) < verdict.minimum) verdict.minimum = used + count_ones(ios);
        end
      end
    end
    return verdict;
  endfunction

  // Check a claimed solution: good slots only, zero unused slots, every fail covered
  function automatic bit solution_ok(repair_t solution, output int spares, output string why);
    spares = 0;
    why = "";
    for (int s = 0; s < MAX_SPARES; s++) begin
      if (solution.row_en[s]) begin
        spares++;
        if (!good_rows[s]) why = $sformatf("spare row %0d is not a good slot", s);
        else if (int'(solution.row_addr[s]) >= ROWS)
          why = $sformatf("spare row %0d has row %0d", s, solution.row_addr[s]);
      end else if (solution.row_addr[s] != 0) why = $sformatf("unused spare row %0d not zero", s);
      if (solution.io_en[s]) begin
        spares++;
        if (!good_ios[s]) why = $sformatf("spare IO %0d is not a good slot", s);
        else if (int'(solution.io_index[s]) >= DATA_WIDTH)
          why = $sformatf("spare IO %0d has index %0d", s, solution.io_index[s]);
      end else if (solution.io_index[s] != 0) why = $sformatf("unused spare IO %0d not zero", s);
    end
    if (why != "") return 0;

    // Cover every failing bit
    for (int e = 0; e < num_events; e++) begin
      mask_t left = event_mask[e];
      bit row_covered = 0;
      for (int s = 0; s < MAX_SPARES; s++) begin
        if (solution.row_en[s] && int'(solution.row_addr[s]) == event_row[e]) row_covered = 1;
        if (solution.io_en[s]) left &= ~(mask_t'(1) << solution.io_index[s]);
      end
      if (!row_covered && left != 0) begin
        why = $sformatf("row %0d bits %h are not covered", event_row[e], left);
        return 0;
      end
    end
    return 1;
  endfunction

  // Run the analyzer rule: one analyzer per ordering of the row and IO choices in
  // lexicographic order, row before IO, then the fewest spares, lowest number on a tie
  function automatic rule_result_t analyzer_rule();
    rule_result_t result;
    int best = -1;
    int best_spares = 0;
    int best_rows[$];
    int best_ios[$];
    int order = 0;
    int rows_placed = 0;
    int ios_placed = 0;
    int row_limit = count_ones(64'(good_rows));
    int io_limit = count_ones(64'(good_ios));
    result.found = 0;
    result.solution = '0;

    // A set bit k of a code is an IO choice at position SPARES - 1 - k
    for (int code = 0; code < (1 << SPARES); code++) begin
      int rows[$];
      int ios[$];
      int next = 0;
      bit failed = 0;
      if (count_ones(64'(code)) != SPARE_IOS) continue;
      for (int e = 0; e < num_events && !failed; e++) begin
        mask_t left = event_mask[e];
        int hit[$] = rows.find_first_index(r) with (r == event_row[e]);
        if (hit.size() != 0) continue;
        foreach (ios[i]) left &= ~(mask_t'(1) << ios[i]);
        for (int b = 0; b < DATA_WIDTH && !failed; b++) begin
          bit io_choice;
          if (!left[b]) continue;
          if (next == SPARES) begin
            failed = 1;
            break;
          end
          io_choice = code[SPARES-1-next];
          next++;
          if (io_choice) begin
            if (ios.size() == io_limit) failed = 1;
            else ios.push_back(b);
          end else begin
            if (rows.size() == row_limit) failed = 1;
            else rows.push_back(event_row[e]);
            break;
          end
        end
      end
      if (!failed && (best < 0 || rows.size() + ios.size() < best_spares)) begin
        best = order;
        best_spares = rows.size() + ios.size();
        best_rows = rows;
        best_ios = ios;
      end
      order++;
    end
    if (order != NUM_ORDERS) report($sformatf("rule model built %0d orders", order));
    if (best < 0) return result;

    // Map the k-th allocation to the k-th good slot
    result.found = 1;
    for (int s = 0; s < MAX_SPARES; s++) begin
      if (good_rows[s] && rows_placed < best_rows.size()) begin
        result.solution.row_en[s]   = 1'b1;
        result.solution.row_addr[s] = MAX_ROW_WIDTH'(best_rows[rows_placed]);
        rows_placed++;
      end
      if (good_ios[s] && ios_placed < best_ios.size()) begin
        result.solution.io_en[s] = 1'b1;
        result.solution.io_index[s] = MAX_IO_WIDTH'(best_ios[ios_placed]);
        ios_placed++;
      end
    end
    return result;
  endfunction

  // Drive one cycle at the falling edge. Fields of an idle event are random.
  task automatic step(bit clear, bit analyze, bit valid = 0, int row = 0, mask_t mask = '0);
    fail_event_t fail;
    @(negedge clk);
    rst_n = !reset_low;
    fail = fail_event_t'({$urandom, $urandom, $urandom, $urandom});
    fail.valid = valid;
    if (valid) begin
      fail.row = MAX_ROW_WIDTH'(row);
      fail.mask = mask;
      fail.column = MAX_COL_WIDTH'($urandom);
    end
    bira_bus.clear[0] = clear;
    bira_bus.analyze[0] = analyze;
    bira_bus.good_rows[0] = good_rows;
    bira_bus.good_ios[0] = good_ios;
    mem_bus.fail = fail;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED %s: cycle watchdog at %0d", test_name, cycle);
      $fatal(1);
    end
  endtask

  // Clear, feed the map with analyze high, then hold two cycles for the results.
  // A map without events still holds analyze for three cycles.
  task automatic feed_map(bit gaps);
    step(1, 0);
    for (int e = 0; e < num_events; e++) begin
      if (gaps) repeat (($urandom % 3 == 0) ? 1 + $urandom % 3 : 0) step(0, 1);
      step(0, 1, 1, event_row[e], event_mask[e]);
    end
    if (num_events == 0) step(0, 1);
    step(0, 1);
    step(0, 1);
  endtask

  // Check the registered results against the search and count the outcome
  function automatic void check_verdict(ref tally_t tally);
    verdict_t verdict = search();
    rule_result_t rule = analyzer_rule();
    bit found = bira_bus.found[0];
    int spares;
    string why;
    tally.maps++;
    if (verdict.repairable) tally.repairable++;
    if (bira_bus.fail_seen[0] !== (num_events > 0)) begin
      tally.fail_seen_errors++;
      report($sformatf("fail_seen %b with %s", bira_bus.fail_seen[0], map_text()));
    end

    // The rule itself must agree with the search
    if (rule.found != verdict.repairable || (rule.found && count_ones(
            64'({rule.solution.row_en, rule.solution.io_en})
        ) != verdict.minimum)) begin
      tally.rule_mismatches++;
      report($sformatf("analyzer rule and search disagree on %s", map_text()));
    end

    if (found !== 1'b1 && found !== 1'b0) report("found is unknown");
    if (verdict.repairable && !found) begin
      tally.misses++;
      report($sformatf("missed repair, %0d spares suffice: %s", verdict.minimum, map_text()));
    end else if (!verdict.repairable && found) begin
      tally.false_claims++;
      report($sformatf("claimed repair of an unrepairable map: %s", map_text()));
    end else if (found) begin
      if (!solution_ok(bira_bus.solution[0], spares, why)) begin
        tally.bad_solutions++;
        report($sformatf("solution %h: %s, %s", bira_bus.solution[0], why, map_text()));
      end else if (spares != verdict.minimum) begin
        tally.non_minimal++;
        report($sformatf(
               "solution uses %0d spares, minimum %0d: %s", spares, verdict.minimum, map_text()));
      end
    end
  endfunction

  // Compare with the exact solution of the analyzer rule
  function automatic void check_exact(ref tally_t tally);
    rule_result_t rule = analyzer_rule();
    tally.maps++;
    if (rule.found) tally.repairable++;
    if (bira_bus.fail_seen[0] !== (num_events > 0)) begin
      tally.fail_seen_errors++;
      report($sformatf("fail_seen %b with %s", bira_bus.fail_seen[0], map_text()));
    end
    if (bira_bus.found[0] !== rule.found ||
        (rule.found && bira_bus.solution[0] !== rule.solution)) begin
      tally.rule_mismatches++;
      report($sformatf(
             "found %b solution %h, rule gives found %b solution %h: %s",
             bira_bus.found[0],
             bira_bus.solution[0],
             rule.found,
             rule.solution,
             map_text()
             ));
    end
  endfunction

  function automatic void print_tally(string kind, tally_t tally);
    string counts = $sformatf(
        "maps=%0d repairable=%0d misses=%0d false_claims=%0d",
        tally.maps,
        tally.repairable,
        tally.misses,
        tally.false_claims
    );
    string others = $sformatf(
        "non_minimal=%0d bad_solutions=%0d fail_seen_errors=%0d rule_mismatches=%0d",
        tally.non_minimal,
        tally.bad_solutions,
        tally.fail_seen_errors,
        tally.rule_mismatches
    );
    $display("BIRA_MAPS config=%s test=%s spares=%s %s %s", config_name, test_name, kind, counts,
             others);
  endfunction

  // Random maps against the search, every spare good, then with bad spares
  task automatic run_random(int maps_per_kind, bit exact);
    for (bit faulty = 0;; faulty = 1) begin
      tally_t tally = '{default: 0};
      string  kind = faulty ? "faulty" : "good";
      for (int i = 0; i < maps_per_kind; i++) begin
        draw_map();
        draw_spares(faulty);

        // Back to back, or after idle cycles with analyze low
        if ($urandom % 4 == 0) repeat (1 + $urandom % 3) step(0, 0);
        feed_map(1'($urandom));
        if (exact) check_exact(tally);
        else check_verdict(tally);

        // Hold analyze past the read and expect the same results
        if ($urandom % 8 == 0) begin
          logic seen = bira_bus.fail_seen[0];
          logic found = bira_bus.found[0];
          repair_t solution = bira_bus.solution[0];
          repeat (1 + $urandom % 3) step(0, 1);
          if (bira_bus.fail_seen[0] !== seen || bira_bus.found[0] !== found ||
              (found && bira_bus.solution[0] !== solution))
            report($sformatf("results changed with analyze high and no event: %s", map_text()));
        end
        if ((i + 1) % 2000 == 0)
          $display("progress: %s spares, %0d maps, %0d errors", kind, i + 1, errors);
      end
      print_tally(kind, tally);
      if (faulty) break;
    end
  endtask

  // Events with analyze low, as in a retest pass, must leave the results alone
  task automatic run_idle_events(int maps);
    tally_t tally = '{default: 0};
    for (int i = 0; i < maps; i++) begin
      logic seen;
      logic found;
      repair_t solution;
      draw_map();
      draw_spares(1'($urandom));
      feed_map(0);
      check_verdict(tally);
      seen = bira_bus.fail_seen[0];
      found = bira_bus.found[0];
      solution = bira_bus.solution[0];
      repeat (4 + $urandom % 8) begin
        step(0, 0, 1, $urandom % ROWS, random_mask());
        if (bira_bus.fail_seen[0] !== seen || bira_bus.found[0] !== found ||
            (found && bira_bus.solution[0] !== solution))
          report($sformatf("results changed by events with analyze low after %s", map_text()));
      end
      step(0, 0);
      step(0, 0);
    end
    print_tally("mixed", tally);
  endtask

  // Reset in the middle of a map, then a fresh map from its clear
  task automatic run_resets(int maps);
    tally_t tally = '{default: 0};
    for (int i = 0; i < maps; i++) begin
      int cut;
      draw_map();
      draw_spares(1'($urandom));
      cut = $urandom % (num_events + 2);
      step(1, 0);
      for (int e = 0; e < cut && e < num_events; e++) step(0, 1, 1, event_row[e], event_mask[e]);
      reset_low = 1;
      repeat (1 + $urandom % 3)
      step(1'($urandom), 1'($urandom), 1'($urandom), $urandom % ROWS, random_mask());
      reset_low = 0;
      draw_map();
      draw_spares(1'($urandom));
      feed_map(1'($urandom));
      check_verdict(tally);
    end
    print_tally("mixed", tally);
  endtask

  task automatic run_test();
    int maps;
    case (test_name)
      "bira_random": begin
        if (!$value$plusargs("MAPS=%d", maps)) maps = 10_000;
        run_random(maps, 0);
      end
      "bira_exact": begin
        if (!$value$plusargs("MAPS=%d", maps)) maps = 2_000;
        run_random(maps, 1);
      end
      "bira_idle_events": run_idle_events(500);
      "bira_reset": run_resets(500);
      default: begin
        $display("TEST FAILED %s: unknown test name", test_name);
        $fatal(1);
      end
    endcase
  endtask

  initial begin
    int seed;
    errors = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "bira_random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    config_name = $sformatf("r%0di%0d_w%0d_rows%0d", SPARE_ROWS, SPARE_IOS, DATA_WIDTH, ROWS);
    $display("test %s: spare rows %0d spare IOs %0d width %0d rows %0d analyzers %0d seed %0d",
             test_name, SPARE_ROWS, SPARE_IOS, DATA_WIDTH, ROWS, NUM_ORDERS, seed);

    // Reset
    good_rows = ALL_GOOD_ROWS;
    good_ios  = ALL_GOOD_IOS;
    reset_low = 1;
    repeat (4) step(0, 0);
    reset_low = 0;

    run_test();
    repeat (4) step(0, 0);

    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $display("PASS");
      $finish;
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED %s: %s", test_name, first_error);
      $display("FAIL");
      $fatal(1);
    end
  end

endmodule
