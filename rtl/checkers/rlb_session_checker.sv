// Session controller assertions

module rlb_session_checker #(
    parameter int NUM_CHAINS = 64,
    parameter int NUM_CHANNELS = 4,
    parameter int PATTERN_COUNT_WIDTH = rlb_pkg::PATTERN_COUNT_WIDTH,
    parameter int HISTORY_SHIFT_WIDTH = rlb_pkg::HISTORY_SHIFT_WIDTH,
    parameter int HIST_COUNT_WIDTH = rlb_pkg::HIST_COUNT_WIDTH,
    parameter int WARMUP_LEAD_WIDTH = rlb_pkg::WARMUP_LEAD_WIDTH
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           bist_active,
    input logic                           done,
    input logic                           pass,
    input logic                           fail,
    input logic                           busy,
    input logic                           sm_missed,
    input logic                           cfg_error_any,
    input logic                           shadow_load,
    input logic                           abort_win,
    input logic                           running,
    input logic                           deciding,
    input logic                           phase_active,
    input logic                           last_advance,
    input logic                           last_phase,
    input logic [PATTERN_COUNT_WIDTH-1:0] phase_index,
    input logic [PATTERN_COUNT_WIDTH-1:0] pattern_count,
    input logic                           start,
    input logic                           clear,
    input logic                           shift_go,
    input logic                           shift_ready,
    input logic                           unload_en,
    input logic                           capture_arm,
    input logic                           seed_load,
    input logic                           pattern_step,
    input logic                           event_done,
    input logic                           event_fail,
    input logic                           deterministic,
    input logic                           await_first,
    input logic                           sync_ready,
    input logic                           shift_adv,
    input logic                           hist_en,
    input logic [HISTORY_SHIFT_WIDTH-1:0] history_shift,
    input logic                           snapshot,
    input logic [   HIST_COUNT_WIDTH-1:0] hist_count,
    input logic                           hist_full,
    input logic                           event_hist_full,
    input logic                           sm_start_edge,
    input logic                           apb_start,
    input logic                           abort_request,
    input logic                           event_start_ignored,
    input logic                           sm_session,
    input logic                           cfg_err,
    input logic [  WARMUP_LEAD_WIDTH-1:0] warmup_lead
);

  localparam int TAIL_LENGTH = rlb_pkg::tree_stages(NUM_CHAINS, NUM_CHANNELS) + 4;

  logic quiet;
  assign quiet = !bist_active && !start && !shift_go && !unload_en && !capture_arm && !seed_load &&
      !pattern_step;

  // With an acting abort: the session carries a claim of the safety manager when its start
  // came from sm_start or it missed one, the sm_start that loses to the abort included
  logic claim;
  assign claim = sm_session || sm_missed || sm_start_edge;

  // Result ports
  a_pass_fail_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(pass && fail));

  a_done_has_result :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> (pass ^ fail));

  a_result_needs_done :
  assert property (@(posedge clk) disable iff (!rst_n) !done |-> !pass && !fail);

  // Only an abort with a claim raises done in Q + 2, while bist_active still follows the schedule
  a_active_done_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) bist_active && done |-> clear);

  a_missed_fails :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(done) && sm_missed |-> fail);

  a_event_done :
  assert property (@(posedge clk) disable iff (!rst_n) event_done |=> done);

  // Start timing
  // An abort arbitrated in the cycle of ctl.start leaves bist_active on schedule in B, and
  // a_abort_claim_done judges done there
  a_accept_at_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_load ##2 start |=> bist_active && ($past(abort_win) || (!done && !pass && !fail)));

  a_active_rise_from_start :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      bist_active
  ) |-> $past(
      start
  ) && $past(
      shadow_load, 3
  ));

  a_start_from_arbitration :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> $past(shadow_load, 2));

  a_refuse_at_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_load ##1 !abort_win ##1 (!start && !abort_win) |=>
      done && fail && !pass && !bist_active && cfg_error_any);

  a_result_cleared_at_win :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_load |=> !done && !pass && !fail);

  a_busy_after_win :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_load |=> busy);

  // Start arbitration: one winner per cycle, on an idle block, and sm_start takes a tie
  a_win_on_idle_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_load == ((sm_start_edge || apb_start) && !busy));

  a_start_once_per_win :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !bist_active && !$past(
      shadow_load
  ));

  a_tie_to_sm :
  assert property (@(posedge clk) disable iff (!rst_n)
      sm_start_edge && apb_start && !busy |=> sm_session);

  a_tie_ignored :
  assert property (@(posedge clk) disable iff (!rst_n)
      sm_start_edge && apb_start |-> event_start_ignored);

  // A reset ends a session with no result
  a_busy_ends_with_result :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      busy
  ) && $past(
      rst_n
  ) |-> $rose(
      done
  ) || $past(
      abort_request
  ));

  a_refused_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && fail && cfg_err && !shadow_load |=> done && fail && !pass);

  // Abort
  a_abort_clear :
  assert property (@(posedge clk) disable iff (!rst_n) abort_win |=> clear && !busy);

  a_abort_no_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_win && !claim |=> !done && !pass && !fail);

  a_abort_claim_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_win && claim |=> done && fail && !pass);

  a_abort_claim_events :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_win |-> event_done == claim && event_fail == claim);

  a_tie_sets_missed :
  assert property (@(posedge clk) disable iff (!rst_n) sm_start_edge && abort_win |=> sm_missed);

  // The result that an abort leaves in Q + 2 holds until the next start wins
  logic abort_result_q;
  logic abort_claim_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_result_q <= 1'b0;
      abort_claim_q  <= 1'b0;
    end else if (shadow_load) begin
      abort_result_q <= 1'b0;
    end else if (abort_win) begin
      abort_result_q <= 1'b1;
      abort_claim_q  <= claim;
    end
  end

  a_abort_result_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_result_q |-> done == abort_claim_q && fail == abort_claim_q && !pass);

  a_abort_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_win ##2 1'b1 |-> (quiet until deciding));

  // The pattern generator relies on clear coming alone
  a_clear_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear |-> !start && !shift_go && !seed_load && !pattern_step && !unload_en && !capture_arm);

  // Warm-up lead
  a_warmup_lead_stable :
  assert property (@(posedge clk) disable iff (!rst_n) running && $past(
      running
  ) |-> $stable(
      warmup_lead
  ));

  // Shift phases
  a_shift_go_after_ready :
  assert property (@(posedge clk) disable iff (!rst_n) shift_go |-> $past(
      shift_ready
  ) || $past(
      sync_ready && deterministic
  ));

  a_phase_flags_stable :
  assert property (@(posedge clk) disable iff (!rst_n) phase_active && !abort_win |=> $stable(
      capture_arm
  ) && $stable(
      unload_en
  ));

  a_seed_load_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      seed_load |-> start || pattern_step || (deterministic && shift_go));

  // Deterministic sessions: S0 waits for the first shift step after the sync event
  a_sync_first_go :
  assert property (@(posedge clk) disable iff (!rst_n) shift_go && deterministic && $past(
      await_first
  ) |-> $past(
      sync_ready
  ));

  a_sync_wait_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && deterministic && await_first |-> !shift_go && !shift_adv);

  a_pattern_limit :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> phase_index <= pattern_count);

  a_last_phase_unarmed :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_go && last_phase |-> !capture_arm && unload_en);

  // Session end
  a_end_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
      (last_advance && last_phase && !abort_win) ##1 (!abort_win) [* TAIL_LENGTH] |=>
      $rose(
      done
  ) && $fell(
      bist_active
  ));

  // Signature history: the schedule worked out from the phases, apart from the unit's own masking
  localparam int UNLOAD_LATENCY = rlb_pkg::tree_stages(NUM_CHAINS, NUM_CHANNELS) + 2;
  localparam int HIST_ENTRIES = rlb_pkg::HIST_ENTRIES;
  localparam logic [HIST_COUNT_WIDTH-1:0] HIST_FULL_COUNT = HIST_COUNT_WIDTH'(HIST_ENTRIES);
  localparam logic [HIST_COUNT_WIDTH-1:0] HIST_LAST_COUNT = HIST_COUNT_WIDTH'(HIST_ENTRIES - 1);

  longint unloads_q;
  int expected_count_q;
  logic [UNLOAD_LATENCY:0] expected_q;
  logic expected_due;

  // Snapshot of pattern p at the last strobe of S(p + 1), when p + 1 is a multiple of 2^K
  assign expected_due = last_advance && unload_en && hist_en && !abort_win &&
      ((unloads_q + 1) % (longint'(1) << history_shift)) == 0 && expected_count_q < HIST_ENTRIES;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unloads_q <= 0;
      expected_count_q <= 0;
      expected_q <= '0;
    end else begin
      if (shadow_load) begin
        unloads_q <= 0;
      end else if (last_advance && unload_en) begin
        unloads_q <= unloads_q + 1;
      end

      if (shadow_load) begin
        expected_count_q <= 0;
      end else if (expected_q[UNLOAD_LATENCY]) begin
        expected_count_q <= expected_count_q + 1;
      end

      // Write the MISR of cycle T + D, with T one cycle after the last strobe
      if (abort_win) begin
        expected_q <= '0;
      end else begin
        expected_q <= {expected_q[UNLOAD_LATENCY-1:0], expected_due};
      end
    end
  end

  a_snapshot_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) snapshot == expected_q[UNLOAD_LATENCY]);

  a_hist_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n) hist_count <= HIST_FULL_COUNT);

  a_hist_count_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !shadow_load && !snapshot |=> hist_count == $past(
      hist_count
  ));

  a_hist_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      snapshot && !shadow_load |=> hist_count == $past(
      hist_count
  ) + 1);

  a_hist_count_clear :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_load |=> hist_count == '0);

  a_no_snapshot_after_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      hist_full || hist_count == HIST_FULL_COUNT |-> !snapshot);

  a_hist_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      hist_full == (hist_count == HIST_FULL_COUNT));

  a_hist_full_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_hist_full |-> snapshot && hist_count == HIST_LAST_COUNT);

  a_snapshot_not_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(snapshot && shadow_load));

endmodule

bind rlb_session_ctrl rlb_session_checker #(
    .NUM_CHAINS  (NUM_CHAINS),
    .NUM_CHANNELS(NUM_CHANNELS)
) u_session_checker (
    .clk(clk),
    .rst_n(rst_n),
    .bist_active(bist_active),
    .done(done),
    .pass(pass),
    .fail(fail),
    .busy(busy_q),
    .sm_missed(flags_q.sm_missed),
    .cfg_error_any(cfg_error_q != '0),
    .shadow_load(start_win),
    .abort_win(abort_win),
    .running(state_q == ST_RUN),
    .deciding(state_q == ST_DECIDE),
    .phase_active(phase_active_q),
    .last_advance(last_advance),
    .last_phase(last_phase_q),
    .phase_index(phase_index_q),
    .pattern_count(cfg.cfg.pattern_count),
    .start(start_q),
    .clear(clear_q),
    .shift_go(shift_go_q),
    .shift_ready(ctl.shift_ready),
    .unload_en(unload_en_q),
    .capture_arm(capture_arm_q),
    .seed_load(seed_load_q),
    .pattern_step(pattern_step_q),
    .event_done(stat.events.done),
    .event_fail(stat.events.fail),
    .deterministic(deterministic),
    .await_first(await_first_q),
    .sync_ready(ctl.sync_ready),
    .shift_adv(scan.shift_adv),
    .hist_en(cfg.cfg.hist_en),
    .history_shift(cfg.cfg.history_shift),
    .snapshot(snapshot),
    .hist_count(hist_count_q),
    .hist_full(flags_q.hist_full),
    .event_hist_full(stat.events.hist_full),
    .sm_start_edge(sm_start_edge),
    .apb_start(stat.apb_start),
    .abort_request(abort_request),
    .event_start_ignored(stat.events.start_ignored),
    .sm_session(flags_q.sm_session),
    .cfg_err(flags_q.cfg_err),
    .warmup_lead(warmup_lead_q)
);
