// Rancocas SRAM BIST session controller

module rlb_mbist_ctrl
  import rlb_mbist_pkg::*;
#(
    parameter int NUM_MEMS = 1,
    parameter mem_params_t MEM_ROWS = mem_params_t'(64),
    parameter mem_params_t MEM_COL_MUX = mem_params_t'(4),
    parameter mem_params_t MEM_SPARE_ROWS = mem_params_t'(1),
    parameter mem_params_t MEM_SPARE_IOS = mem_params_t'(1),
    parameter int MAX_RL = 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  sm_start,
    input  logic                  sm_abort,
    output logic                  bist_active,
    output logic                  done,
    output logic                  pass,
    output logic                  fail,
           rlb_mbist_cfg_if.ctrl  cfg,
           rlb_mbist_stat_if.ctrl stat,
           rlb_mbist_seq_if.ctrl  seq,
           rlb_mbist_port_if.ctrl ports,
           rlb_mbist_bira_if.ctrl bira,
           rlb_mbist_fail_if.sink fails,
           rlb_mbist_log_if.ctrl  log
);

  // The last slot is on op_if in Z - 1 and the decision falls in D = Z + MAX_RL + 4
  localparam int TAIL_LENGTH = MAX_RL + 5;
  localparam int DRAIN_WIDTH = $clog2(MAX_RL + 1);

  typedef logic [NUM_MEMS-1:0] mem_mask_t;
  typedef logic [WORD_COUNT_WIDTH-1:0] words_t;
  typedef logic [MAX_SPARES-1:0] spares_t;
  typedef logic [DRAIN_WIDTH-1:0] drain_t;

  typedef enum logic [2:0] {
    CTRL_IDLE,
    CTRL_CHECK,
    CTRL_REFUSE,
    CTRL_LAUNCH,
    CTRL_RUN,
    CTRL_FINISH,
    CTRL_DRAIN
  } ctrl_state_e;

  typedef enum logic [1:0] {
    PASS_GO_NO_GO,
    PASS_ANALYSIS,
    PASS_RETEST
  } pass_kind_e;

  // Word count of a memory
  function automatic words_t mem_words(input int m);
    return words_t'(lane(MEM_ROWS, m) * lane(MEM_COL_MUX, m));
  endfunction

  // Memories that win the largest-word search over memory m, ties to the lower index
  function automatic mem_mask_t outranking(input int m);
    mem_mask_t result = '0;
    for (int n = 0; n < NUM_MEMS; n++) begin
      if (n != m && (mem_words(n) > mem_words(m) || (mem_words(n) == mem_words(m) && n < m))) begin
        result[n] = 1'b1;
      end
    end
    return result;
  endfunction

  // Implemented spare slots
  function automatic spares_t spare_slots(input int count);
    spares_t result = '0;
    for (int s = 0; s < MAX_SPARES; s++) begin
      result[s] = s < count;
    end
    return result;
  endfunction

  // Count the enabled slots of a solution
  function automatic logic [SPARE_COUNT_WIDTH-1:0] spare_count(input spares_t enables);
    logic [SPARE_COUNT_WIDTH-1:0] result = '0;
    for (int s = 0; s < MAX_SPARES; s++) begin
      result = result + SPARE_COUNT_WIDTH'(enables[s]);
    end
    return result;
  endfunction

  // Keep the lowest set bit
  function automatic mem_mask_t lowest(input mem_mask_t mask);
    return mask & (~mask + mem_mask_t'(1));
  endfunction

  localparam logic [MAX_MEMS-1:0] IMPLEMENTED_MEMS = MAX_MEMS'((1 << NUM_MEMS) - 1);

  // Register the request inputs
  logic sm_start_q;
  logic sm_start_prev_q;
  logic sm_abort_q;
  logic sm_abort_prev_q;
  logic apb_start_q;
  logic apb_abort_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sm_start_q <= 1'b0;
      sm_start_prev_q <= 1'b0;
      sm_abort_q <= 1'b0;
      sm_abort_prev_q <= 1'b0;
      apb_start_q <= 1'b0;
      apb_abort_q <= 1'b0;
    end else begin
      sm_start_q <= sm_start;
      sm_start_prev_q <= sm_start_q;
      sm_abort_q <= sm_abort;
      sm_abort_prev_q <= sm_abort_q;
      apb_start_q <= stat.apb_start;
      apb_abort_q <= stat.apb_abort;
    end
  end

  // Session state
  ctrl_state_e state_q;
  logic busy_q;
  drain_t drain_q;
  logic [TAIL_LENGTH-1:0] tail_q;
  logic [CFG_ERROR_WIDTH-1:0] causes_q;

  // Pass plan
  pass_kind_e kind_q;
  logic [ROUND_WIDTH-1:0] round_q;
  words_t max_words_q;
  mem_mask_t remaining_q;
  mem_mask_t test_en_q;
  mem_mask_t active_q;
  mem_mask_t load_repair_q;
  mem_mask_t bira_clear_q;
  mem_mask_t analyze_q;
  logic seq_start_q;
  logic flush_q;

  // Per-memory progress
  mem_state_e outcome_q[NUM_MEMS];
  spares_t bad_rows_q[NUM_MEMS];
  spares_t bad_ios_q[NUM_MEMS];
  mem_mask_t failed_q;
  spares_t marked_rows_q[NUM_MEMS];
  spares_t marked_ios_q[NUM_MEMS];

  // Results
  logic bist_active_q;
  logic done_q;
  logic pass_q;
  logic fail_q;
  status_t flags_q;
  logic [CFG_ERROR_WIDTH-1:0] cfg_error_q;
  mem_result_t mem_result_q[NUM_MEMS];

  // Arbitrate the requests of this cycle
  logic sm_start_edge;
  logic sm_abort_edge;
  logic start_request;
  logic abort_request;
  logic start_win;
  logic abort_win;
  logic start_ignored;
  logic sm_missed_now;

  assign sm_start_edge = sm_start_q & ~sm_start_prev_q;
  assign sm_abort_edge = sm_abort_q & ~sm_abort_prev_q;
  assign start_request = sm_start_edge | apb_start_q;
  assign abort_request = sm_abort_edge | apb_abort_q;

  // A second abort during the drain changes nothing, so the drain is never restarted
  assign abort_win = abort_request && busy_q && (state_q != CTRL_DRAIN);
  assign start_win = start_request && !busy_q;
  assign start_ignored = (start_request && busy_q) || (sm_start_edge && apb_start_q);

  // Count an sm_start that ties with an abort or falls in its drain as missed too. The
  // abort then ends the session with done, which answers that sm_start.
  assign sm_missed_now = sm_start_edge && busy_q;

  assign cfg.shadow_load = start_win;
  assign stat.session_clear = start_win;
  assign log.clear = start_win;

  // Check the shadow configuration
  logic [ALGO_ENTRIES-1:0] element_used;
  logic [ALGO_ENTRIES-1:0] element_pause;
  logic [ALGO_ENTRIES-1:0] element_reads;
  logic [ALGO_ENTRIES-1:0] pause_used;
  logic [ALGO_ENTRIES-1:0] read_used;
  logic [CFG_ERROR_WIDTH-1:0] causes;

  always_comb begin
    for (int e = 0; e < ALGO_ENTRIES; e++) begin
      element_used[e]  = ALGO_LENGTH_WIDTH'(e) < cfg.cfg.algo_length;
      element_pause[e] = cfg.algorithm[e].pause;
      element_reads[e] = 1'b0;
      for (int k = 0; k < MAX_OPS; k++) begin
        if (k <= int'(cfg.algorithm[e].nops) && !cfg.algorithm[e].write[k]) begin
          element_reads[e] = 1'b1;
        end
      end
    end
  end

  assign pause_used = element_used & element_pause;
  assign read_used  = element_used & element_reads & ~element_pause;

  always_comb begin
    causes = '0;
    causes[CFG_ERR_MEM_SELECT] = (cfg.cfg.mem_select == '0) ||
        ((cfg.cfg.mem_select & ~IMPLEMENTED_MEMS) != '0);
    causes[CFG_ERR_ALGO_LENGTH] = (cfg.cfg.algo_length == '0) ||
        (cfg.cfg.algo_length > ALGO_LENGTH_WIDTH'(ALGO_ENTRIES));
    causes[CFG_ERR_BACKGROUND] = cfg.cfg.background == '0;
    causes[CFG_ERR_PAUSE] = (cfg.cfg.pause_cycles == '0) && (pause_used != '0);
    causes[CFG_ERR_NO_READ] = cfg.cfg.analysis_en && (read_used == '0);
  end

  // Judge every memory of the pass in the decision cycle
  logic decide;
  mem_mask_t selected;
  mem_mask_t continuing;
  mem_state_e verdict[NUM_MEMS];
  pass_kind_e first_kind;

  assign decide = (state_q == CTRL_RUN) && tail_q[TAIL_LENGTH-1];
  assign selected = cfg.cfg.mem_select[NUM_MEMS-1:0];
  assign first_kind = cfg.cfg.analysis_en ? PASS_ANALYSIS : PASS_GO_NO_GO;

  always_comb begin
    for (int m = 0; m < NUM_MEMS; m++) begin
      verdict[m] = STATE_NOT_TESTED;
      continuing[m] = 1'b0;
      unique case (kind_q)
        PASS_ANALYSIS: begin
          if (round_q == '0 && !failed_q[m]) begin
            verdict[m] = STATE_CLEAN;
          end else if (bira.found[m]) begin
            continuing[m] = active_q[m];
          end else begin
            verdict[m] = STATE_UNREPAIRABLE;
          end
        end
        PASS_RETEST: begin
          if (!failed_q[m]) begin
            verdict[m] = STATE_REPAIRED;
          end else if (((marked_rows_q[m] & ~bad_rows_q[m]) != '0) ||
                       ((marked_ios_q[m] & ~bad_ios_q[m]) != '0)) begin
            continuing[m] = active_q[m];
          end else begin
            verdict[m] = STATE_RETEST_FAILED;
          end
        end
        default: begin
          verdict[m] = failed_q[m] ? STATE_FAILED : STATE_CLEAN;
        end
      endcase
    end
  end

  // Plan the next pass: the first one at the check, a later one at the decision
  mem_mask_t plan_set;
  mem_mask_t plan_remaining;
  pass_kind_e plan_kind;
  logic [ROUND_WIDTH-1:0] plan_round;
  mem_mask_t plan_top;
  words_t plan_words;

  always_comb begin
    plan_set = '0;
    plan_remaining = remaining_q;
    plan_kind = first_kind;
    plan_round = '0;
    if (state_q == CTRL_CHECK) begin
      if (cfg.cfg.serial) begin
        plan_set = lowest(selected);
        plan_remaining = selected & ~plan_set;
      end else begin
        plan_set = selected;
        plan_remaining = '0;
      end
    end else if (continuing != '0) begin
      plan_set   = continuing;
      plan_kind  = (kind_q == PASS_ANALYSIS) ? PASS_RETEST : PASS_ANALYSIS;
      plan_round = (kind_q == PASS_RETEST) ? round_q + ROUND_WIDTH'(1) : round_q;
    end else begin
      plan_set = lowest(remaining_q);
      plan_remaining = remaining_q & ~plan_set;
    end
  end

  // Pick WMAX from the one memory of the plan that no other memory of it outranks
  always_comb begin
    plan_words = '0;
    for (int m = 0; m < NUM_MEMS; m++) begin
      plan_top[m] = plan_set[m] && ((plan_set & outranking(m)) == '0);
      if (plan_top[m]) begin
        plan_words = plan_words | mem_words(m);
      end
    end
  end

  // Sequence the session
  logic check_pass;
  logic launch_plan;
  logic drain_end;
  logic finish_done;
  logic refuse_done;
  logic claimed;
  logic abort_done;

  assign check_pass  = (state_q == CTRL_CHECK) && (causes == '0) && !abort_win;
  assign launch_plan = check_pass || (decide && !abort_win && plan_set != '0);
  assign drain_end   = (state_q == CTRL_DRAIN) && (drain_q == '0);
  assign finish_done = (state_q == CTRL_FINISH) && !abort_win;
  assign refuse_done = (state_q == CTRL_REFUSE) && !abort_win;

  // End an aborted session with done and fail when the safety manager started or missed it
  assign claimed    = flags_q.sm_session || flags_q.sm_missed || sm_missed_now;
  assign abort_done = drain_end && claimed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q  <= CTRL_IDLE;
      busy_q   <= 1'b0;
      drain_q  <= '0;
      causes_q <= '0;
    end else begin
      if (abort_win) begin
        state_q <= CTRL_DRAIN;
        drain_q <= drain_t'(MAX_RL);
      end else begin
        unique case (state_q)
          CTRL_IDLE: begin
            if (start_win) begin
              state_q <= CTRL_CHECK;
              busy_q  <= 1'b1;
            end
          end
          CTRL_CHECK: begin
            state_q <= (causes == '0) ? CTRL_LAUNCH : CTRL_REFUSE;
          end
          CTRL_REFUSE: begin
            state_q <= CTRL_IDLE;
            busy_q  <= 1'b0;
          end
          CTRL_LAUNCH: begin
            state_q <= CTRL_RUN;
          end
          CTRL_RUN: begin
            if (decide) begin
              state_q <= (plan_set != '0) ? CTRL_LAUNCH : CTRL_FINISH;
            end
          end
          CTRL_FINISH: begin
            state_q <= CTRL_IDLE;
            busy_q  <= 1'b0;
          end
          CTRL_DRAIN: begin
            drain_q <= drain_q - drain_t'(1);
            if (drain_end) begin
              state_q <= CTRL_IDLE;
              busy_q  <= 1'b0;
            end
          end
          default: begin
            state_q <= CTRL_IDLE;
            busy_q  <= 1'b0;
          end
        endcase
      end

      // Keep the causes for the refusal in the next cycle
      if (state_q == CTRL_CHECK) begin
        causes_q <= causes;
      end
    end
  end

  // Count the drain of the read pipeline after the last slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_q <= '0;
    end else if (abort_win || state_q != CTRL_RUN) begin
      tail_q <= '0;
    end else begin
      tail_q <= {tail_q[TAIL_LENGTH-2:0], seq.last};
    end
  end

  // Load the plan and pace the pass strobes
  // An abort freezes test_en at the value of its arbitration cycle, so mem_test_en holds
  // its Q + 2 value for MAX_RL more cycles while the reads in flight come back.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kind_q <= PASS_GO_NO_GO;
      round_q <= '0;
      max_words_q <= '0;
      remaining_q <= '0;
      test_en_q <= '0;
      active_q <= '0;
      load_repair_q <= '0;
      bira_clear_q <= '0;
      analyze_q <= '0;
      seq_start_q <= 1'b0;
      flush_q <= 1'b0;
    end else begin
      load_repair_q <= '0;
      bira_clear_q <= '0;
      seq_start_q <= 1'b0;
      flush_q <= abort_win;

      if (abort_win) begin
        analyze_q <= '0;
      end else if (launch_plan) begin
        kind_q <= plan_kind;
        round_q <= plan_round;
        max_words_q <= plan_words;
        remaining_q <= plan_remaining;
        test_en_q <= cfg.cfg.analysis_en ? (test_en_q | plan_set) : plan_set;
        active_q <= plan_set;
        load_repair_q <= plan_set;
        bira_clear_q <= (plan_kind == PASS_ANALYSIS) ? plan_set : '0;
        analyze_q <= '0;
      end else if (decide) begin
        test_en_q <= '0;
        analyze_q <= '0;
        load_repair_q <= cfg.cfg.analysis_en ? selected : '0;
      end else if (state_q == CTRL_LAUNCH) begin
        seq_start_q <= 1'b1;
        analyze_q   <= bira_clear_q;
      end else if (state_q == CTRL_FINISH || drain_end) begin
        active_q <= '0;
        remaining_q <= '0;
      end

      if (state_q == CTRL_DRAIN && drain_q == drain_t'(1)) begin
        test_en_q <= '0;
      end
    end
  end

  // Collect the fail events and spare marks of the pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failed_q <= '0;
      for (int m = 0; m < NUM_MEMS; m++) begin
        marked_rows_q[m] <= '0;
        marked_ios_q[m]  <= '0;
      end
    end else if (start_win || decide) begin
      failed_q <= '0;
      for (int m = 0; m < NUM_MEMS; m++) begin
        marked_rows_q[m] <= '0;
        marked_ios_q[m]  <= '0;
      end
    end else begin
      for (int m = 0; m < NUM_MEMS; m++) begin
        if (fails.fail[m].valid && active_q[m]) begin
          failed_q[m] <= 1'b1;
          if (kind_q == PASS_RETEST) begin
            marked_rows_q[m] <= marked_rows_q[m] | ports.mark_row[m];
            marked_ios_q[m]  <= marked_ios_q[m] | ports.mark_io[m];
          end
        end
      end
    end
  end

  // Record each memory's verdict and the spares its retests condemned
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int m = 0; m < NUM_MEMS; m++) begin
        outcome_q[m]  <= STATE_NOT_TESTED;
        bad_rows_q[m] <= '0;
        bad_ios_q[m]  <= '0;
      end
    end else if (start_win) begin
      for (int m = 0; m < NUM_MEMS; m++) begin
        outcome_q[m]  <= STATE_NOT_TESTED;
        bad_rows_q[m] <= '0;
        bad_ios_q[m]  <= '0;
      end
    end else if (decide && !abort_win) begin
      for (int m = 0; m < NUM_MEMS; m++) begin
        if (active_q[m] && !continuing[m]) begin
          outcome_q[m] <= verdict[m];
        end
        if (active_q[m] && kind_q == PASS_RETEST) begin
          bad_rows_q[m] <= bad_rows_q[m] | marked_rows_q[m];
          bad_ios_q[m]  <= bad_ios_q[m] | marked_ios_q[m];
        end
      end
    end
  end

  // Judge the session and build the commit
  // The ports load the committed value in E - 1 too, so a memory's repair outputs
  // do not fall back to the old registers for a cycle when it leaves test mode.
  logic result_pass;
  mem_mask_t settled;
  repair_t commit_value[NUM_MEMS];
  repair_mode_e final_mode[NUM_MEMS];

  always_comb begin
    for (int m = 0; m < NUM_MEMS; m++) begin
      settled[m] = (outcome_q[m] == STATE_CLEAN) || (outcome_q[m] == STATE_REPAIRED);
      commit_value[m] = (outcome_q[m] == STATE_REPAIRED) ? bira.solution[m] : '0;
      final_mode[m] = (outcome_q[m] == STATE_REPAIRED) ? REPAIR_SOLUTION :
          (outcome_q[m] == STATE_CLEAN) ? REPAIR_OFF : REPAIR_REGISTERS;
    end
  end

  assign result_pass = ((selected & ~settled) == '0) && !flags_q.sm_missed && !sm_missed_now;

  // Update the result ports and status
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bist_active_q <= 1'b0;
      done_q <= 1'b0;
      pass_q <= 1'b0;
      fail_q <= 1'b0;
      flags_q <= '0;
      cfg_error_q <= '0;
    end else begin
      if (finish_done || drain_end) begin
        bist_active_q <= 1'b0;
      end else if (state_q == CTRL_LAUNCH && !abort_win) begin
        bist_active_q <= 1'b1;
      end

      if (start_win) begin
        done_q <= 1'b0;
        pass_q <= 1'b0;
        fail_q <= 1'b0;
      end else if (refuse_done) begin
        done_q <= 1'b1;
        fail_q <= 1'b1;
      end else if (finish_done) begin
        done_q <= 1'b1;
        pass_q <= result_pass;
        fail_q <= !result_pass;
      end else if (abort_done) begin
        done_q <= 1'b1;
        fail_q <= 1'b1;
      end

      if (start_win) begin
        cfg_error_q <= '0;
      end else if (refuse_done) begin
        cfg_error_q <= causes_q;
      end

      if (start_win) begin
        flags_q <= '0;
        flags_q.sm_session <= sm_start_edge;
      end else begin
        if (refuse_done) begin
          flags_q.cfg_err <= 1'b1;
        end
        if (drain_end) begin
          flags_q.aborted <= 1'b1;
        end
        if (sm_missed_now) begin
          flags_q.sm_missed <= 1'b1;
        end
      end
    end
  end

  // Publish the memory states at the session end
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int m = 0; m < NUM_MEMS; m++) begin
        mem_result_q[m] <= '0;
      end
    end else if (start_win) begin
      for (int m = 0; m < NUM_MEMS; m++) begin
        mem_result_q[m] <= '0;
      end
    end else if (finish_done) begin
      for (int m = 0; m < NUM_MEMS; m++) begin
        mem_result_q[m].state <= outcome_q[m];
        mem_result_q[m].bad_rows <= bad_rows_q[m];
        mem_result_q[m].bad_ios <= bad_ios_q[m];
        mem_result_q[m].rows_used <= spare_count(
            commit_value[m].row_en & spare_slots(lane(MEM_SPARE_ROWS, m))
        );
        mem_result_q[m].ios_used <= spare_count(
            commit_value[m].io_en & spare_slots(lane(MEM_SPARE_IOS, m))
        );
      end
    end
  end

  // Drive the result ports
  assign bist_active = bist_active_q;
  assign done = done_q;
  assign pass = pass_q;
  assign fail = fail_q;

  // Drive the status interface
  always_comb begin
    stat.status = flags_q;
    stat.status.busy = busy_q;
    stat.status.done = done_q;
    stat.status.pass = pass_q;
    stat.status.fail = fail_q;
  end

  assign stat.cfg_error = cfg_error_q;
  assign stat.commit = finish_done && cfg.cfg.analysis_en;
  assign stat.commit_mask = selected & settled;

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
    assign stat.mem_result[m] = mem_result_q[m];
    assign stat.commit_value[m] = commit_value[m];
    assign ports.repair_mode[m] = (state_q == CTRL_FINISH) ? final_mode[m] :
        (kind_q == PASS_ANALYSIS) ? REPAIR_OFF :
        (kind_q == PASS_RETEST) ? REPAIR_SOLUTION : REPAIR_REGISTERS;
    assign bira.good_rows[m] = spare_slots(lane(MEM_SPARE_ROWS, m)) & ~bad_rows_q[m];
    assign bira.good_ios[m] = spare_slots(lane(MEM_SPARE_IOS, m)) & ~bad_ios_q[m];
  end

  // Raise each event in the cycle whose end makes its change visible
  always_comb begin
    stat.events = '0;
    stat.events[IRQ_DONE] = refuse_done || finish_done || abort_done;
    stat.events[IRQ_FAIL] = refuse_done || (finish_done && !result_pass) || abort_done;
    stat.events[IRQ_ABORT] = drain_end;
    stat.events[IRQ_CFG_ERR] = refuse_done;
    stat.events[IRQ_START_IGNORED] = start_ignored;
  end

  // Drive the sequencer, ports and analyzers
  assign seq.start = seq_start_q;
  assign seq.halt = flush_q;
  assign seq.max_words = max_words_q;
  assign seq.retest = kind_q == PASS_RETEST;
  assign seq.round = round_q;

  assign ports.test_en = test_en_q;
  assign ports.active = active_q;
  assign ports.load_repair = (state_q == CTRL_FINISH && abort_win) ? '0 : load_repair_q;
  assign ports.flush = flush_q;

  assign bira.clear = bira_clear_q;
  assign bira.analyze = analyze_q;

endmodule
