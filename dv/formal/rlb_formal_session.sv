// Start arbitration proof harness

module rlb_formal_session
  import rlb_pkg::*;
#(
    parameter int NUM_CHAINS = 16,
    parameter int MAX_CHAIN_LENGTH = 4,
    parameter int NUM_DOMAINS = 2,
    parameter int SEED_ENTRIES = 1,
    parameter int PATTERN_LIMIT = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            sm_start,
    input logic                            sm_abort,
    input logic                            apb_start,
    input logic                            apb_abort,
    input session_cfg_t                    staging,
    input logic         [SEED_ENTRIES-1:0] seed_nonzero,
    input logic         [SEED_ENTRIES-1:0] seed_nonzero_full,
    input logic                            shift_adv,
    input logic                            last_adv,
    input logic                            shift_ready,
    input logic                            sync_ready,
    input logic                            zero_guard,
    input logic                            match
);

  rlb_cfg_if #(
      .SEED_ENTRIES(SEED_ENTRIES),
      .DECOMP_WIDTH(16)
  ) cfg_bus ();

  rlb_stat_if stat_bus ();

  rlb_ctl_if #(.SEED_ENTRIES(SEED_ENTRIES)) ctl_bus ();

  rlb_scan_if #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_GROUPS(1)
  ) scan_bus ();

  rlb_sig_if #(.MISR_WIDTH(16)) sig_bus ();

  logic bist_active;
  logic done;
  logic pass;
  logic fail;

  rlb_session_ctrl #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_CHAIN_LENGTH(MAX_CHAIN_LENGTH),
      .LONGEST_CHAIN(1),
      .NUM_CHANNELS(1),
      .DECOMP_WIDTH(16),
      .NUM_DOMAINS(NUM_DOMAINS),
      .NUM_GROUPS(1),
      .SEED_ENTRIES(SEED_ENTRIES),
      .MASK_ENTRIES(1)
  ) u_session_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .sm_start(sm_start),
      .sm_abort(sm_abort),
      .bist_active(bist_active),
      .done(done),
      .pass(pass),
      .fail(fail),
      .cfg(cfg_bus.session),
      .stat(stat_bus.session),
      .ctl(ctl_bus.session),
      .scan(scan_bus.session),
      .sig(sig_bus.session)
  );

  // Reset in the first cycle only
  logic initialized = 1'b0;

  always_ff @(posedge clk) initialized <= 1'b1;

  always_comb assume (rst_n == initialized);

  // Keep the counters of a session small
  always_comb begin
    assume (staging.pattern_count <= PATTERN_COUNT_WIDTH'(PATTERN_LIMIT));
    assume (staging.reseed_interval <= INTERVAL_WIDTH'(PATTERN_LIMIT));
    assume (staging.mask_interval <= INTERVAL_WIDTH'(PATTERN_LIMIT));
  end

  // Load the shadow as the register file does
  session_cfg_t shadow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= '0;
    end else if (cfg_bus.shadow_load) begin
      shadow <= staging;
    end
  end

  assign cfg_bus.cfg = shadow;
  assign cfg_bus.seed_nonzero = seed_nonzero;
  assign cfg_bus.seed_nonzero_full = seed_nonzero_full;
  assign stat_bus.apb_start = apb_start;
  assign stat_bus.apb_abort = apb_abort;
  assign scan_bus.shift_adv = shift_adv;
  assign scan_bus.last_adv = last_adv;
  assign ctl_bus.shift_ready = shift_ready;
  assign ctl_bus.sync_ready = sync_ready;
  assign ctl_bus.zero_guard = zero_guard;
  assign sig_bus.match = match;

  // Follow the requests into their arbitration cycle
  logic sm_start_q;
  logic sm_start_prev;
  logic sm_abort_q;
  logic sm_abort_prev_q;
  logic sm_edge;
  logic start_request;
  logic abort_request;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sm_start_q <= 1'b0;
      sm_start_prev <= 1'b0;
      sm_abort_q <= 1'b0;
      sm_abort_prev_q <= 1'b0;
    end else begin
      sm_start_q <= sm_start;
      sm_start_prev <= sm_start_q;
      sm_abort_q <= sm_abort;
      sm_abort_prev_q <= sm_abort_q;
    end
  end

  assign sm_edge = sm_start_q && !sm_start_prev;
  assign start_request = sm_edge || apb_start;
  assign abort_request = (sm_abort_q && !sm_abort_prev_q) || apb_abort;

  // Track each winning start to its decision cycle B
  // refuse_rule holds the refusal causes that need no seed or warm-up arithmetic.
  logic [2:0] win_delay;
  logic [2:0] abort_delay;
  logic won_by_sm;
  logic refuse_rule;
  logic both_requests;
  logic busy_prev;
  logic done_prev;
  logic refused_result;
  logic abort_acts;
  logic claim;
  logic claimed;
  logic tie_lost;

  assign abort_acts = abort_request && stat_bus.busy;

  // A session carries a claim of the safety manager when sm_start started it or it missed
  // one, the sm_start that loses to an acting abort included
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim <= 1'b0;
    end else if (cfg_bus.shadow_load) begin
      claim <= sm_edge;
    end else if (sm_edge && stat_bus.busy) begin
      claim <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_delay <= '0;
      abort_delay <= '0;
      won_by_sm <= 1'b0;
      both_requests <= 1'b0;
      busy_prev <= 1'b0;
      done_prev <= 1'b0;
      refused_result <= 1'b0;
      claimed <= 1'b0;
      tie_lost <= 1'b0;
    end else begin
      win_delay   <= {win_delay[1:0], cfg_bus.shadow_load};
      abort_delay <= {abort_delay[1:0], abort_acts};
      claimed <= claim || sm_edge;
      tie_lost <= sm_edge && abort_acts;
      if (cfg_bus.shadow_load) won_by_sm <= sm_edge;
      both_requests <= sm_edge && apb_start && !stat_bus.busy;
      busy_prev <= stat_bus.busy;
      done_prev <= done;
      if (cfg_bus.shadow_load) begin
        refused_result <= 1'b0;
      end else if (done && fail && stat_bus.flags.cfg_err) begin
        refused_result <= 1'b1;
      end
    end
  end

  assign refuse_rule = shadow.settle == '0 || shadow.domain_en[NUM_DOMAINS-1:0] == '0 ||
      shadow.pattern_count == '0 || shadow.shift_length == '0 ||
      shadow.shift_length > SHIFT_LENGTH_WIDTH'(MAX_CHAIN_LENGTH) ||
      (shadow.mode == MODE_DETERMINISTIC && won_by_sm);

  logic decision_cycle;
  logic not_aborted;

  assign decision_cycle = win_delay[2];
  assign not_aborted = !abort_delay[0] && !abort_delay[1];

  always_comb begin
    if (initialized && rst_n) begin
      // One start per arbitration, and only on an idle block
      win_needs_idle_request : assert (cfg_bus.shadow_load == (start_request && !stat_bus.busy));
      start_from_one_win :
      assert (!ctl_bus.start || (win_delay[1] && !win_delay[0] && !bist_active));
      sm_wins_tie : assert (!both_requests || (stat_bus.flags.sm_session && won_by_sm));
      tie_flags_ignored : assert (!(sm_edge && apb_start) || stat_bus.events.start_ignored);

      // Busy follows the winning start, the result and the abort
      busy_rises_after_win : assert (!(stat_bus.busy && !busy_prev) || win_delay[0]);
      busy_falls_with_end :
      assert (!(!stat_bus.busy && busy_prev) || (done && !done_prev) || abort_delay[0]);

      // Every start decided at B: it runs, it is refused with done and fail, or it was aborted
      decided_at_b :
      assert (!(decision_cycle && not_aborted) ||
              (bist_active != (done && fail && !pass && stat_bus.flags.cfg_err)));
      refused_by_rule :
      assert (!(decision_cycle && not_aborted && refuse_rule) || (done && fail && !bist_active));
      refused_result_held : assert (!refused_result || (done && fail && !pass));

      // An abort answers a claim with done and fail in Q + 2, and leaves no result without one
      abort_result :
      assert (!abort_delay[0] || (done == claimed && fail == claimed && !pass));
      abort_events :
      assert (!abort_acts || (stat_bus.events.done == (claim || sm_edge) &&
                              stat_bus.events.fail == (claim || sm_edge)));
      tie_sets_missed : assert (!tie_lost || stat_bus.flags.sm_missed);
    end
  end

endmodule
