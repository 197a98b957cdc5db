// Session controller cover points

module rlb_session_cover #(
    parameter int MAX_CHAIN_LENGTH = 512,
    parameter int LONGEST_CHAIN = MAX_CHAIN_LENGTH,
    parameter int DECOMP_WIDTH = 64
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                [ rlb_pkg::SHIFT_LENGTH_WIDTH-1:0] shift_length,
    input logic                [       rlb_pkg::WARMUP_WIDTH-1:0] warmup,
    input logic                                                   mask_en,
    input logic                [     rlb_pkg::INTERVAL_WIDTH-1:0] mask_interval,
    input logic                [   rlb_pkg::MASK_COUNT_WIDTH-1:0] mask_count,
    input logic                                                   sm_start_edge,
    input logic                                                   apb_start,
    input logic                                                   apb_abort,
    input logic                                                   sm_abort,
    input logic                                                   busy,
    input logic                                                   sm_session,
    input logic                                                   sm_missed,
    input logic                                                   start_win,
    input logic                                                   abort_win,
    input logic                                                   refuse,
    input logic                                                   finish,
    input logic                                                   done,
    input logic                                                   phase_active,
    input logic                                                   go_now,
    input logic                                                   last_phase,
    input logic                                                   reseed_due,
    input logic                [rlb_pkg::PATTERN_COUNT_WIDTH-1:0] phase_index,
    input rlb_pkg::cfg_error_t                                    causes,
    input logic                                                   deterministic,
    input logic                [  rlb_pkg::WARMUP_SPAN_WIDTH-1:0] warmup_span,
    input logic                [  rlb_pkg::WARMUP_SPAN_WIDTH-1:0] gap_span,
    input logic                                                   hist_last
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic start_request;
  logic abort_request;
  logic finish_done;
  logic mask_change_next;
  logic aborted_mid_shift;

  assign start_request = sm_start_edge || apb_start;
  assign abort_request = sm_abort || apb_abort;
  assign finish_done = finish && !abort_win;

  // Mask entry of pattern p + 1 differs from that of pattern p
  assign mask_change_next = mask_en && (mask_count > 1) && (mask_interval != '0) &&
      ((phase_index + 1) % rlb_pkg::PATTERN_COUNT_WIDTH'(mask_interval) == '0);

  // Remember an abort in mid-shift until a later session ends
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aborted_mid_shift <= 1'b0;
    end else if (abort_win && phase_active) begin
      aborted_mid_shift <= 1'b1;
    end else if (finish_done) begin
      aborted_mid_shift <= 1'b0;
    end
  end

  // Start and abort requests that meet
  c_sm_start_beats_apb_start :
  cover property (sm_start_edge && apb_start && !busy);

  c_abort_beats_start_busy :
  cover property (abort_request && start_request && busy);

  c_idle_abort_with_start :
  cover property (abort_request && start_request && !busy);

  c_ctrl_start_and_abort :
  cover property (apb_start && apb_abort);

  c_idle_abort :
  cover property (abort_request && !busy);

  c_apb_start_busy :
  cover property (apb_start && busy && !abort_request);

  c_sm_start_busy :
  cover property (sm_start_edge && busy && !abort_request);

  c_sm_start_lost_to_abort :
  cover property (sm_start_edge && abort_win);

  // An abort that ends a session carrying a claim of the safety manager, and one whose only
  // claim is the sm_start that loses to it
  c_abort_ends_claimed_session :
  cover property (abort_win && (sm_session || sm_missed));

  c_abort_claimed_by_tie :
  cover property (abort_win && sm_start_edge && !sm_session && !sm_missed);

  c_start_in_last_busy_cycle :
  cover property (start_request && busy && finish);

  c_start_as_done_rises :
  cover property (start_win && done && $past(finish));

  c_abort_in_last_busy_cycle :
  cover property (abort_win && finish);

  c_abort_meets_refusal :
  cover property (abort_win && refuse);

  c_start_after_abort :
  cover property (start_win && $past(abort_win));

  c_restart_after_mid_shift_abort :
  cover property (finish_done && aborted_mid_shift);

  // Every cause of a refused start
  c_cfg_error_shift_length :
  cover property (refuse && causes.shift_length);

  c_cfg_error_pattern_count :
  cover property (refuse && causes.pattern_count);

  c_cfg_error_settle :
  cover property (refuse && causes.settle);

  c_cfg_error_domain :
  cover property (refuse && causes.domain);

  c_cfg_error_reseed :
  cover property (refuse && causes.reseed);

  c_cfg_error_zero_seed :
  cover property (refuse && causes.zero_seed);

  c_cfg_error_weight :
  cover property (refuse && causes.weight);

  c_cfg_error_mode :
  cover property (refuse && causes.mode);

  c_cfg_error_mask_en :
  cover property (refuse && causes.mask_en);

  c_cfg_error_warmup :
  cover property (refuse && causes.warmup);

  // Session settings at a normal end
  c_shift_length_max_beside_one :
  cover property (finish_done && LONGEST_CHAIN == MAX_CHAIN_LENGTH && LONGEST_CHAIN > 1 &&
      shift_length == rlb_pkg::SHIFT_LENGTH_WIDTH'(MAX_CHAIN_LENGTH));

  c_shift_length_one :
  cover property (finish_done && shift_length == 1);

  c_det_warmup_zero :
  cover property (finish_done && deterministic && warmup == '0);

  c_det_warmup_max :
  cover property (finish_done && deterministic && warmup == rlb_pkg::WARMUP_WIDTH'(DECOMP_WIDTH));

  c_det_warmup_fit_edge :
  cover property (finish_done && deterministic && warmup_span == gap_span);

  // Reseed and mask change on one pattern boundary
  c_reseed_with_mask_change :
  cover property (go_now && !last_phase && reseed_due && mask_change_next);

  // History filling to 64 entries
  c_history_full :
  cover property (hist_last);

endmodule

bind rlb_session_ctrl rlb_session_cover #(
    .MAX_CHAIN_LENGTH(MAX_CHAIN_LENGTH),
    .LONGEST_CHAIN(LONGEST_CHAIN),
    .DECOMP_WIDTH(DECOMP_WIDTH)
) u_session_cover (
    .clk(clk),
    .rst_n(rst_n),
    .shift_length(cfg.cfg.shift_length),
    .warmup(cfg.cfg.warmup),
    .mask_en(cfg.cfg.mask_en),
    .mask_interval(cfg.cfg.mask_interval),
    .mask_count(cfg.cfg.mask_count),
    .sm_start_edge(sm_start_edge),
    .apb_start(stat.apb_start),
    .apb_abort(stat.apb_abort),
    .sm_abort(sm_abort_q),
    .busy(busy_q),
    .sm_session(flags_q.sm_session),
    .sm_missed(flags_q.sm_missed),
    .start_win(start_win),
    .abort_win(abort_win),
    .refuse(refuse),
    .finish(finish),
    .done(done_q),
    .phase_active(phase_active_q),
    .go_now(go_now),
    .last_phase(last_phase_q),
    .reseed_due(reseed_due),
    .phase_index(phase_index_q),
    .causes(causes_q),
    .deterministic(deterministic),
    .warmup_span(warmup_span),
    .gap_span(gap_span),
    .hist_last(hist_last)
);
