// Session controller cover points

module rlb_mbist_ctrl_cover
  import rlb_mbist_pkg::*;
#(
    parameter int NUM_MEMS = 1
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              sm_start_edge,
    input logic                              apb_start,
    input logic                              start_request,
    input logic                              abort_request,
    input logic                              busy,
    input logic                              start_win,
    input logic                              abort_win,
    input logic                              sm_missed_now,
    input logic                              checking,
    input logic                              refusing,
    input logic                              launching,
    input logic                              running,
    input logic                              finishing,
    input logic                              draining,
    input logic                              drain_end,
    input logic                              finish_done,
    input logic                              refuse_done,
    input logic                              abort_done,
    input logic                              bist_active,
    input logic                              tail_active,
    input logic                              decide,
    input logic                              analysis_pass,
    input logic                              retest_pass,
    input logic        [    ROUND_WIDTH-1:0] round,
    input logic        [       NUM_MEMS-1:0] active,
    input logic        [CFG_ERROR_WIDTH-1:0] causes,
    input logic                              analysis_en,
    input logic                              serial,
    input logic                              fast_row,
    input logic                              sm_missed,
    input logic                              commit,
    input mem_result_t                       mem_result   [NUM_MEMS]
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic any_clean;
  logic any_failed;
  logic any_not_tested;
  logic any_tested;
  logic any_rows_only;
  logic any_ios_only;
  logic any_rows_and_ios;
  logic any_unrepairable;
  logic any_retest_failed;
  logic any_repaired_after_bad;

  // Sort the memory states that the session end shows
  always_comb begin
    any_clean = 1'b0;
    any_failed = 1'b0;
    any_not_tested = 1'b0;
    any_tested = 1'b0;
    any_rows_only = 1'b0;
    any_ios_only = 1'b0;
    any_rows_and_ios = 1'b0;
    any_unrepairable = 1'b0;
    any_retest_failed = 1'b0;
    any_repaired_after_bad = 1'b0;
    for (int m = 0; m < NUM_MEMS; m++) begin
      unique case (mem_result[m].state)
        STATE_NOT_TESTED: any_not_tested = 1'b1;
        STATE_CLEAN: any_clean = 1'b1;
        STATE_FAILED: any_failed = 1'b1;
        STATE_UNREPAIRABLE: any_unrepairable = 1'b1;
        STATE_RETEST_FAILED: any_retest_failed = 1'b1;
        STATE_REPAIRED: begin
          if (mem_result[m].ios_used == '0) any_rows_only = 1'b1;
          else if (mem_result[m].rows_used == '0) any_ios_only = 1'b1;
          else any_rows_and_ios = 1'b1;
          if (mem_result[m].bad_rows != '0 || mem_result[m].bad_ios != '0) begin
            any_repaired_after_bad = 1'b1;
          end
        end
        default: ;
      endcase
      if (mem_result[m].state != STATE_NOT_TESTED) any_tested = 1'b1;
    end
  end

  // Start requests that meet
  c_sm_start_beats_apb_start :
  cover property (sm_start_edge && apb_start && !busy);

  c_apb_start_busy :
  cover property (apb_start && busy && !abort_request);

  c_sm_start_busy :
  cover property (sm_missed_now);

  c_start_lost_to_abort :
  cover property (start_request && abort_win);

  c_sm_start_ties_abort :
  cover property (sm_start_edge && abort_win);

  c_sm_start_in_drain :
  cover property (sm_start_edge && draining);

  c_idle_abort_with_start :
  cover property (abort_request && start_win);

  c_idle_abort :
  cover property (abort_request && !busy);

  c_start_in_last_busy_cycle :
  cover property (start_request && finishing);

  c_start_as_done_rises :
  cover property (start_win && $past(finish_done));

  c_start_after_abort :
  cover property (start_win && $past(drain_end));

  // Abort in each phase of a session
  c_abort_in_check :
  cover property (abort_win && checking);

  c_abort_before_begin :
  cover property (abort_win && launching && !bist_active);

  c_abort_meets_refusal :
  cover property (abort_win && refusing);

  c_abort_in_pass :
  cover property (abort_win && running && !tail_active);

  c_abort_after_last_slot :
  cover property (abort_win && running && tail_active);

  c_abort_between_passes :
  cover property (abort_win && launching && bist_active);

  c_abort_in_retest :
  cover property (abort_win && running && retest_pass);

  c_abort_in_later_round :
  cover property (abort_win && round != '0);

  c_abort_in_last_busy_cycle :
  cover property (abort_win && finishing);

  c_abort_during_drain :
  cover property (abort_request && draining);

  c_abort_ends_claim :
  cover property (abort_done);

  // Every cause of a refused start
  c_cfg_error_mem_select :
  cover property (refuse_done && causes[CFG_ERR_MEM_SELECT]);

  c_cfg_error_algo_length :
  cover property (refuse_done && causes[CFG_ERR_ALGO_LENGTH]);

  c_cfg_error_background :
  cover property (refuse_done && causes[CFG_ERR_BACKGROUND]);

  c_cfg_error_pause :
  cover property (refuse_done && causes[CFG_ERR_PAUSE]);

  c_cfg_error_no_read :
  cover property (refuse_done && causes[CFG_ERR_NO_READ]);

  // Session kinds at a normal end
  c_gonogo_parallel_end :
  cover property (finish_done && !analysis_en && !serial);

  c_gonogo_serial_end :
  cover property (finish_done && !analysis_en && serial);

  c_repair_parallel_end :
  cover property (finish_done && analysis_en && !serial);

  c_repair_serial_end :
  cover property (finish_done && analysis_en && serial);

  c_fast_row_end :
  cover property (finish_done && fast_row);

  c_sm_missed_end :
  cover property (finish_done && sm_missed);

  // Passes
  c_parallel_pass_of_several :
  cover property (decide && $countones(active) > 1);

  c_analysis_in_later_round :
  cover property (decide && analysis_pass && round != '0);

  // Memory states shown at the session end
  c_mem_clean_after_repair :
  cover property ($past(finish_done) && analysis_en && any_clean);

  c_mem_failed :
  cover property ($past(finish_done) && any_failed);

  c_mem_not_tested_beside_tested :
  cover property ($past(finish_done) && any_not_tested && any_tested);

  c_mem_repaired_rows_only :
  cover property ($past(finish_done) && any_rows_only);

  c_mem_repaired_ios_only :
  cover property ($past(finish_done) && any_ios_only);

  c_mem_repaired_rows_and_ios :
  cover property ($past(finish_done) && any_rows_and_ios);

  c_mem_repaired_after_bad_spare :
  cover property ($past(finish_done) && any_repaired_after_bad);

  c_mem_unrepairable :
  cover property ($past(finish_done) && any_unrepairable);

  c_mem_retest_failed :
  cover property ($past(finish_done) && any_retest_failed);

  // Reset by rst_n in mid-session
  // These points are written without the reset disable, and each needs rst_n high in the
  // cycle before, so the random state before the first reset cannot hit them.
  c_reset_in_pass :
  cover property (disable iff (1'b0) !rst_n && $past(rst_n) && running && !tail_active);

  c_reset_after_last_slot :
  cover property (disable iff (1'b0) !rst_n && $past(rst_n) && running && tail_active);

  c_reset_in_last_busy_cycle :
  cover property (disable iff (1'b0) !rst_n && $past(rst_n) && finishing);

  c_reset_meets_commit :
  cover property (disable iff (1'b0) !rst_n && $past(rst_n) && commit);

  c_reset_during_drain :
  cover property (disable iff (1'b0) !rst_n && $past(rst_n) && draining);

endmodule

bind rlb_mbist_ctrl rlb_mbist_ctrl_cover #(
    .NUM_MEMS(NUM_MEMS)
) u_ctrl_cover (
    .clk(clk),
    .rst_n(rst_n),
    .sm_start_edge(sm_start_edge),
    .apb_start(apb_start_q),
    .start_request(start_request),
    .abort_request(abort_request),
    .busy(busy_q),
    .start_win(start_win),
    .abort_win(abort_win),
    .sm_missed_now(sm_missed_now),
    .checking(state_q == CTRL_CHECK),
    .refusing(state_q == CTRL_REFUSE),
    .launching(state_q == CTRL_LAUNCH),
    .running(state_q == CTRL_RUN),
    .finishing(state_q == CTRL_FINISH),
    .draining(state_q == CTRL_DRAIN),
    .drain_end(drain_end),
    .finish_done(finish_done),
    .refuse_done(refuse_done),
    .abort_done(abort_done),
    .bist_active(bist_active_q),
    .tail_active(tail_q != '0),
    .decide(decide),
    .analysis_pass(kind_q == PASS_ANALYSIS),
    .retest_pass(kind_q == PASS_RETEST),
    .round(round_q),
    .active(active_q),
    .causes(causes_q),
    .analysis_en(cfg.cfg.analysis_en),
    .serial(cfg.cfg.serial),
    .fast_row(cfg.cfg.fast_row),
    .sm_missed(flags_q.sm_missed),
    .commit(stat.commit),
    .mem_result(stat.mem_result)
);
