// SRAM BIST session controller assertions

module rlb_mbist_ctrl_checker
  import rlb_mbist_pkg::*;
#(
    parameter int NUM_MEMS = 1,
    parameter mem_params_t MEM_ROWS = mem_params_t'(64),
    parameter mem_params_t MEM_COL_MUX = mem_params_t'(4),
    parameter mem_params_t MEM_SPARE_ROWS = mem_params_t'(1),
    parameter mem_params_t MEM_SPARE_IOS = mem_params_t'(1),
    parameter int MAX_RL = 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        busy,
    input logic                        bist_active,
    input logic                        done,
    input logic                        pass,
    input logic                        fail,
    input logic                        sm_session,
    input logic                        sm_missed,
    input logic                        aborted,
    input logic                        cfg_err,
    input logic [ CFG_ERROR_WIDTH-1:0] cfg_error,
    input logic                        sm_start_edge,
    input logic                        start_win,
    input logic                        abort_win,
    input logic                        shadow_load,
    input logic                        session_clear,
    input logic                        log_clear,
    input logic                        running,
    input logic                        decide,
    input logic                        analysis_pass,
    input logic                        seq_start,
    input logic                        seq_halt,
    input logic [WORD_COUNT_WIDTH-1:0] max_words,
    input logic                        retest,
    input logic [     ROUND_WIDTH-1:0] round,
    input logic [        NUM_MEMS-1:0] test_en,
    input logic [        NUM_MEMS-1:0] active,
    input logic [        NUM_MEMS-1:0] load_repair,
    input logic [        NUM_MEMS-1:0] bira_clear,
    input logic [        NUM_MEMS-1:0] analyze,
    input logic                        flush,
    input logic [        NUM_MEMS-1:0] failed,
    input logic [        NUM_MEMS-1:0] fail_seen,
    input logic                        commit,
    input logic [       IRQ_WIDTH-1:0] events
);

  // Recompute the largest word count of a set of memories
  function automatic logic [WORD_COUNT_WIDTH-1:0] largest_words(input logic [NUM_MEMS-1:0] set);
    int result = 0;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (set[m] && lane(MEM_ROWS, m) * lane(MEM_COL_MUX, m) > result) begin
        result = lane(MEM_ROWS, m) * lane(MEM_COL_MUX, m);
      end
    end
    return WORD_COUNT_WIDTH'(result);
  endfunction

  // Find the most rounds any memory of the build can need
  function automatic int most_rounds();
    int result = 1;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (lane(MEM_SPARE_ROWS, m) + lane(MEM_SPARE_IOS, m) + 1 > result) begin
        result = lane(MEM_SPARE_ROWS, m) + lane(MEM_SPARE_IOS, m) + 1;
      end
    end
    return result;
  endfunction

  localparam int MOST_ROUNDS = most_rounds();

  // Result ports
  a_pass_fail_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(pass && fail));

  a_done_has_result :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> (pass ^ fail));

  a_result_needs_done :
  assert property (@(posedge clk) disable iff (!rst_n) !done |-> !pass && !fail);

  a_active_done_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(bist_active && done));

  a_active_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) bist_active |-> busy);

  a_missed_fails :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(done) && sm_missed |-> fail);

  // Busy includes a tie with an acting abort and the abort's drain
  a_missed_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) sm_start_edge && busy |=> sm_missed);

  a_done_event :
  assert property (@(posedge clk) disable iff (!rst_n) events[IRQ_DONE] |=> $rose(done));

  a_event_before_done :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(done) |-> $past(events[IRQ_DONE]));

  a_fail_event :
  assert property (@(posedge clk) disable iff (!rst_n) events[IRQ_FAIL] |=> done && fail);

  a_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !bist_active && !done && !pass && !fail);

  a_cfg_error_flag :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_err == (cfg_error != '0));

  // Start arbitration
  a_start_strobes_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_load == start_win && session_clear == start_win && log_clear == start_win);

  a_start_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_win |-> !busy);

  a_start_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_win |=> busy && !done && !bist_active && cfg_error == '0 && !aborted && !sm_missed);

  a_abort_needs_busy :
  assert property (@(posedge clk) disable iff (!rst_n) abort_win |-> busy);

  a_begin_or_refuse :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_win ##1 !abort_win [* START_TO_BEGIN - 2] |=> bist_active ^ done);

  // An abort arbitrated in R + 2 or R + 3 keeps bist_active low through its drain, and done
  // low unless the session carries a claim of the safety manager
  // Write the two cases apart, because Verilator 5.052 matched only the longer delay of
  // a ##[1:2] antecedent.
  a_aborted_start_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_win ##1 abort_win |=> (!bist_active && !done) [* MAX_RL + 1] ##1
      !bist_active && done == (sm_session || sm_missed));

  a_late_abort_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_win ##2 abort_win |=> (!bist_active && !done) [* MAX_RL + 1] ##1
      !bist_active && done == (sm_session || sm_missed));

  // Abort drain
  a_flush_is_abort :
  assert property (@(posedge clk) disable iff (!rst_n) flush == seq_halt);

  a_flush_follows_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort_win |=> flush);

  a_drain_holds_test_en :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> $stable(
      test_en
  ) [* MAX_RL] ##1 test_en == '0);

  a_drain_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush |-> (busy && !done) [* MAX_RL + 1] ##1 !busy && !bist_active && aborted);

  // The drain's end answers a claim of the safety manager with done and fail
  a_abort_claim_done :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      aborted
  ) |-> done == (sm_session || sm_missed) && fail == done && !pass && $past(
      events[IRQ_FAIL]
  ) == done);

  a_drain_no_launch :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush |-> (!seq_start && load_repair == '0 && bira_clear == '0) [* MAX_RL + 1]);

  a_busy_ends :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      busy
  ) && $past(
      rst_n
  ) |-> done || aborted);

  // Pass strobes
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy |-> test_en == '0 && active == '0 && analyze == '0 && !seq_start);

  // A pass loads the repair outputs in test mode, and the end of a repair session loads
  // the committed value as test mode ends. The load is the port interface's, which an
  // abort that wins in E - 1 holds low while the controller's own flop stays high.
  a_load_within_test_en :
  assert property (@(posedge clk) disable iff (!rst_n) (load_repair & ~test_en) == '0 || commit);

  a_clear_within_load :
  assert property (@(posedge clk) disable iff (!rst_n) (bira_clear & ~load_repair) == '0);

  a_load_then_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_repair != '0 && !commit |=> seq_start || flush);

  a_start_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) seq_start |-> $past(
      load_repair
  ) == active && active != '0 && (active & ~test_en) == '0);

  a_max_words :
  assert property (@(posedge clk) disable iff (!rst_n) seq_start |-> max_words == largest_words(
      active
  ));

  a_settings_from_launch :
  assert property (@(posedge clk) disable iff (!rst_n) seq_start |-> $stable(
      max_words
  ) && $stable(
      retest
  ) && $stable(
      round
  ) && $stable(
      active
  ));

  a_settings_stable :
  assert property (@(posedge clk) disable iff (!rst_n) running && !decide |=> $stable(
      max_words
  ) && $stable(
      retest
  ) && $stable(
      round
  ) && $stable(
      active
  ) && $stable(
      test_en
  ));

  a_round_bound :
  assert property (@(posedge clk) disable iff (!rst_n) seq_start |-> int'(round) < MOST_ROUNDS);

  a_rounds_only_in_repair :
  assert property (@(posedge clk) disable iff (!rst_n) seq_start && round != '0 |-> retest ||
      analysis_pass);

  a_analyze_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      analyze != '0 |-> running && analysis_pass && (analyze & ~active) == '0);

  // The analyzers and the controller count the same fail events
  a_fail_seen_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide && analysis_pass |-> ((fail_seen ^ failed) & active) == '0);

  // Commit
  a_commit_then_done :
  assert property (@(posedge clk) disable iff (!rst_n) commit |=> done);

  a_commit_needs_busy :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> busy && test_en == '0);

endmodule

bind rlb_mbist_ctrl rlb_mbist_ctrl_checker #(
    .NUM_MEMS(NUM_MEMS),
    .MEM_ROWS(MEM_ROWS),
    .MEM_COL_MUX(MEM_COL_MUX),
    .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
    .MEM_SPARE_IOS(MEM_SPARE_IOS),
    .MAX_RL(MAX_RL)
) u_ctrl_checker (
    .clk(clk),
    .rst_n(rst_n),
    .busy(busy_q),
    .bist_active(bist_active_q),
    .done(done_q),
    .pass(pass_q),
    .fail(fail_q),
    .sm_session(flags_q.sm_session),
    .sm_missed(flags_q.sm_missed),
    .aborted(flags_q.aborted),
    .cfg_err(flags_q.cfg_err),
    .cfg_error(cfg_error_q),
    .sm_start_edge(sm_start_edge),
    .start_win(start_win),
    .abort_win(abort_win),
    .shadow_load(cfg.shadow_load),
    .session_clear(stat.session_clear),
    .log_clear(log.clear),
    .running(state_q == CTRL_RUN),
    .decide(decide),
    .analysis_pass(kind_q == PASS_ANALYSIS),
    .seq_start(seq_start_q),
    .seq_halt(seq.halt),
    .max_words(max_words_q),
    .retest(seq.retest),
    .round(round_q),
    .test_en(test_en_q),
    .active(active_q),
    .load_repair(ports.load_repair),
    .bira_clear(bira_clear_q),
    .analyze(analyze_q),
    .flush(flush_q),
    .failed(failed_q),
    .fail_seen(bira.fail_seen),
    .commit(stat.commit),
    .events(stat.events)
);
