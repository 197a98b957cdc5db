// Rancocas-LBIST session controller

module rlb_session_ctrl #(
    parameter int NUM_CHAINS = 64,
    parameter int MAX_CHAIN_LENGTH = 512,
    parameter int LONGEST_CHAIN = MAX_CHAIN_LENGTH,
    parameter int NUM_CHANNELS = 4,
    parameter int DECOMP_WIDTH = 64,
    parameter int NUM_DOMAINS = 8,
    parameter int NUM_GROUPS = 8,
    parameter int SEED_ENTRIES = 16,
    parameter int MASK_ENTRIES = 64
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               sm_start,
    input  logic               sm_abort,
    output logic               bist_active,
    output logic               done,
    output logic               pass,
    output logic               fail,
           rlb_cfg_if.session  cfg,
           rlb_stat_if.session stat,
           rlb_ctl_if.session  ctl,
           rlb_scan_if.session scan,
           rlb_sig_if.session  sig
);

  localparam int SEED_INDEX_WIDTH = (SEED_ENTRIES > 1) ? $clog2(SEED_ENTRIES) : 1;
  localparam int UNLOAD_LATENCY = rlb_pkg::tree_stages(NUM_CHAINS, NUM_CHANNELS) + 2;
  // The result loads at the end of T_P + D + 1, which is D + 2 cycles after the last advance
  localparam int TAIL_LENGTH = UNLOAD_LATENCY + 2;

  typedef logic [rlb_pkg::SHIFT_LENGTH_WIDTH-1:0] length_t;
  typedef logic [rlb_pkg::PATTERN_COUNT_WIDTH-1:0] pattern_t;
  typedef logic [rlb_pkg::INTERVAL_WIDTH-1:0] interval_t;
  typedef logic [rlb_pkg::SEED_COUNT_WIDTH-1:0] seed_count_t;
  typedef logic [SEED_INDEX_WIDTH-1:0] seed_index_t;
  typedef logic [rlb_pkg::MASK_COUNT_WIDTH-1:0] mask_count_t;
  typedef logic [rlb_pkg::WARMUP_WIDTH-1:0] warmup_t;
  typedef logic [rlb_pkg::CAPTURE_LENGTH_WIDTH-1:0] capture_t;
  typedef logic [rlb_pkg::WARMUP_SPAN_WIDTH-1:0] span_t;
  typedef logic [rlb_pkg::WARMUP_LEAD_WIDTH-1:0] lead_t;
  typedef rlb_pkg::weight_e weight_t;
  typedef logic [rlb_pkg::HIST_COUNT_WIDTH-1:0] hist_count_t;

  localparam int WEIGHT_WIDTH = rlb_pkg::WEIGHT_CODE_WIDTH;

  localparam length_t SHIFT_LENGTH_MIN = length_t'(LONGEST_CHAIN);
  localparam length_t SHIFT_LENGTH_MAX = length_t'(MAX_CHAIN_LENGTH);
  localparam pattern_t PATTERN_COUNT_MAX = pattern_t'(rlb_pkg::MAX_PATTERNS);
  localparam seed_count_t SEED_COUNT_MAX = seed_count_t'(SEED_ENTRIES);
  localparam mask_count_t MASK_COUNT_MAX = mask_count_t'(MASK_ENTRIES);
  localparam warmup_t WARMUP_MAX = warmup_t'(DECOMP_WIDTH);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_CHECK,
    ST_DECIDE,
    ST_RUN
  } state_e;

  // Request input flops
  // The safety-manager pins are taken on their rising edges, so a pulse held too long is
  // still one request.
  logic sm_start_q;
  logic sm_start_prev_q;
  logic sm_abort_q;
  logic sm_abort_prev_q;
  logic sm_start_edge;
  logic sm_abort_edge;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sm_start_q <= 1'b0;
      sm_start_prev_q <= 1'b0;
      sm_abort_q <= 1'b0;
      sm_abort_prev_q <= 1'b0;
    end else begin
      sm_start_q <= sm_start;
      sm_start_prev_q <= sm_start_q;
      sm_abort_q <= sm_abort;
      sm_abort_prev_q <= sm_abort_q;
    end
  end

  assign sm_start_edge = sm_start_q & ~sm_start_prev_q;
  assign sm_abort_edge = sm_abort_q & ~sm_abort_prev_q;

  // Session state
  state_e state_q;
  logic busy_q;
  logic source_sm_q;
  rlb_pkg::cfg_error_t causes_q;
  logic clear_q;

  // Control outputs
  logic start_q;
  logic shift_go_q;
  logic unload_en_q;
  logic capture_arm_q;
  logic seed_load_q;
  logic pattern_step_q;
  seed_index_t seed_entry_q;

  // Phase tracking
  logic phase_active_q;
  logic await_first_q;
  pattern_t phase_index_q;
  logic last_phase_q;
  interval_t interval_left_q;
  logic reseed_next_q;
  logic [TAIL_LENGTH-1:0] tail_q;

  // Result and status flops
  logic bist_active_q;
  logic done_q;
  logic pass_q;
  logic fail_q;
  rlb_pkg::session_flags_t flags_q;
  rlb_pkg::cfg_error_t cfg_error_q;

  // Arbitrate the requests of this cycle
  logic start_request;
  logic abort_request;
  logic abort_win;
  logic start_win;
  logic start_ignored;
  logic sm_missed_now;

  // An abort acts only on a busy block, so an idle abort never stops a start. An sm_start
  // ignored as busy is missed, also when it loses to an abort in the same cycle.
  assign start_request = sm_start_edge | stat.apb_start;
  assign abort_request = sm_abort_edge | stat.apb_abort;
  assign abort_win = abort_request & busy_q;
  assign start_win = start_request & ~busy_q;
  assign start_ignored = (start_request & busy_q) | (sm_start_edge & stat.apb_start);
  assign sm_missed_now = sm_start_edge & busy_q;

  assign cfg.shadow_load = start_win;

  // Check the shadow configuration
  logic deterministic;
  logic [SEED_ENTRIES-1:0] seeds_in_use;
  logic [SEED_ENTRIES-1:0] seeds_valid;
  logic seed_count_valid;
  logic weight_reserved;
  capture_t capture_cycles;
  span_t warmup_span;
  span_t gap_span;
  rlb_pkg::cfg_error_t causes;

  assign deterministic = cfg.cfg.mode == rlb_pkg::MODE_DETERMINISTIC;
  assign seeds_valid = deterministic ? cfg.seed_nonzero_full : cfg.seed_nonzero;

  // Compare the warm-up with the settle time and window: W·N above SETTLE + C + N
  assign capture_cycles = rlb_pkg::capture_length(
      rlb_pkg::MAX_DOMAINS'(cfg.cfg.domain_en[NUM_DOMAINS-1:0]),
      cfg.cfg.pulses,
      cfg.cfg.stagger,
      cfg.cfg.gap
  );
  assign warmup_span = span_t'(cfg.cfg.warmup) * (span_t'(cfg.cfg.shift_div) + span_t'(1));
  assign gap_span = span_t'(cfg.cfg.settle) + span_t'(capture_cycles) +
      span_t'(cfg.cfg.shift_div) + span_t'(1);

  assign seed_count_valid = (cfg.cfg.seed_count != '0) && (cfg.cfg.seed_count <= SEED_COUNT_MAX);

  always_comb begin
    for (int entry = 0; entry < SEED_ENTRIES; entry++) begin
      seeds_in_use[entry] = (entry == 0) ||
          (cfg.cfg.reseed_en && seed_count_valid &&
           (seed_count_t'(entry) < cfg.cfg.seed_count));
    end
  end

  always_comb begin
    weight_reserved = 1'b0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      if (weight_t'(cfg.cfg.weight[group*WEIGHT_WIDTH+:WEIGHT_WIDTH]) == rlb_pkg::WEIGHT_RESERVED)
      begin
        weight_reserved = 1'b1;
      end
    end
  end

  always_comb begin
    causes.shift_length = (cfg.cfg.shift_length < SHIFT_LENGTH_MIN) ||
        (cfg.cfg.shift_length > SHIFT_LENGTH_MAX);
    causes.pattern_count = (cfg.cfg.pattern_count == '0) ||
        (cfg.cfg.pattern_count > PATTERN_COUNT_MAX);
    causes.settle = cfg.cfg.settle == '0;
    causes.domain = cfg.cfg.domain_en[NUM_DOMAINS-1:0] == '0;
    causes.reseed = cfg.cfg.reseed_en && ((cfg.cfg.reseed_interval == '0) || !seed_count_valid);
    causes.zero_seed = |(seeds_in_use & ~seeds_valid);
    causes.weight = weight_reserved;
    causes.mode = deterministic && source_sm_q;
    causes.mask_en = cfg.cfg.mask_en && ((cfg.cfg.mask_interval == '0) ||
        (cfg.cfg.mask_count == '0) || (cfg.cfg.mask_count > MASK_COUNT_MAX));
    causes.warmup = deterministic && ((cfg.cfg.warmup > WARMUP_MAX) || (warmup_span > gap_span));
  end

  // Register the warm-up lead for the pattern generator
  // Subtract one stage after the check's two sums, to keep the check path free of new
  // loads. The lead is valid from B, and the pattern generator first reads it at B + 5.
  span_t warmup_span_q;
  span_t gap_span_q;
  lead_t warmup_lead_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      warmup_span_q <= '0;
      gap_span_q <= '0;
      warmup_lead_q <= '0;
    end else begin
      warmup_span_q <= warmup_span;
      gap_span_q <= gap_span;
      warmup_lead_q <= lead_t'(gap_span_q - warmup_span_q);
    end
  end

  // Follow the chain interface's strobes through the running phase
  logic last_advance;
  logic phase_ready;
  logic go_now;
  logic reseed_due;
  seed_count_t seed_entry_next;
  logic finish;

  assign last_advance = phase_active_q && scan.shift_adv && scan.last_adv;
  assign reseed_due = cfg.cfg.reseed_en && (interval_left_q == interval_t'(1));
  assign seed_entry_next = seed_count_t'(seed_entry_q) + seed_count_t'(1);
  assign finish = tail_q[TAIL_LENGTH-1];

  // Start S0 of a deterministic session from the sync event, every other phase from
  // the capture sequencer
  assign phase_ready = (deterministic && await_first_q) ? ctl.sync_ready : ctl.shift_ready;
  assign go_now = phase_ready && (state_q == ST_RUN) && !phase_active_q && !shift_go_q &&
      (tail_q == '0) && !abort_win && !finish;

  // Sequence the session state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      busy_q <= 1'b0;
      source_sm_q <= 1'b0;
      causes_q <= '0;
      clear_q <= 1'b0;
      start_q <= 1'b0;
    end else begin
      clear_q <= abort_win;
      start_q <= 1'b0;

      if (abort_win) begin
        state_q <= ST_IDLE;
        busy_q  <= 1'b0;
      end else begin
        unique case (state_q)
          ST_IDLE: begin
            if (start_win) begin
              state_q <= ST_CHECK;
              busy_q <= 1'b1;
              source_sm_q <= sm_start_edge;
            end
          end
          ST_CHECK: begin
            causes_q <= causes;
            start_q  <= causes == '0;
            state_q  <= ST_DECIDE;
          end
          ST_DECIDE: begin
            if (start_q) begin
              state_q <= ST_RUN;
            end else begin
              state_q <= ST_IDLE;
              busy_q  <= 1'b0;
            end
          end
          ST_RUN: begin
            if (finish) begin
              state_q <= ST_IDLE;
              busy_q  <= 1'b0;
            end
          end
          default: begin
            state_q <= ST_IDLE;
            busy_q  <= 1'b0;
          end
        endcase
      end
    end
  end

  // Issue shift phases from lookahead
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shift_go_q <= 1'b0;
      unload_en_q <= 1'b0;
      capture_arm_q <= 1'b0;
      phase_active_q <= 1'b0;
      await_first_q <= 1'b0;
      tail_q <= '0;
    end else begin
      shift_go_q <= 1'b0;
      tail_q <= {tail_q[TAIL_LENGTH-2:0], last_advance && last_phase_q};

      if (abort_win || finish) begin
        unload_en_q <= 1'b0;
        capture_arm_q <= 1'b0;
        tail_q <= '0;
      end else if (go_now) begin
        shift_go_q <= 1'b1;
        unload_en_q <= phase_index_q != '0;
        capture_arm_q <= !last_phase_q;
      end

      if (abort_win || finish) begin
        phase_active_q <= 1'b0;
      end else if (shift_go_q) begin
        phase_active_q <= 1'b1;
      end else if (last_advance) begin
        phase_active_q <= 1'b0;
      end

      if (state_q == ST_CHECK) begin
        await_first_q <= 1'b1;
      end else if (go_now || abort_win) begin
        await_first_q <= 1'b0;
      end
    end
  end

  // Count patterns and seed intervals
  // The next pattern's seed entry is worked out when its predecessor's phase is issued.
  // LBIST loads it in the cycle after the last strobe, and deterministic mode fetches it
  // with shift_go into the pattern generator's seed copy, ahead of the reload in the gap.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seed_load_q <= 1'b0;
      pattern_step_q <= 1'b0;
      seed_entry_q <= '0;
      phase_index_q <= '0;
      last_phase_q <= 1'b0;
      interval_left_q <= '0;
      reseed_next_q <= 1'b0;
    end else begin
      seed_load_q <= 1'b0;
      pattern_step_q <= 1'b0;
      last_phase_q <= phase_index_q == cfg.cfg.pattern_count;

      if (state_q == ST_CHECK) begin
        seed_load_q <= (causes == '0) && !abort_win;
        seed_entry_q <= '0;
        phase_index_q <= '0;
        interval_left_q <= cfg.cfg.reseed_interval;
        reseed_next_q <= 1'b0;
      end else begin
        if (go_now && !last_phase_q) begin
          reseed_next_q <= reseed_due;
          seed_load_q   <= deterministic && reseed_due;
          if (reseed_due) begin
            interval_left_q <= cfg.cfg.reseed_interval;
            if (seed_entry_next == cfg.cfg.seed_count) begin
              seed_entry_q <= '0;
            end else begin
              seed_entry_q <= seed_entry_next[SEED_INDEX_WIDTH-1:0];
            end
          end else begin
            interval_left_q <= interval_left_q - interval_t'(1);
          end
        end
        if (last_advance && !abort_win) begin
          pattern_step_q <= 1'b1;
          if (!last_phase_q) begin
            phase_index_q <= phase_index_q + pattern_t'(1);
            seed_load_q   <= !deterministic && reseed_next_q;
          end
        end
      end
    end
  end

  // Expand K into the interval mask 2^K - 1
  pattern_t history_mask_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_mask_q <= '0;
    end else begin
      for (int bit_index = 0; bit_index < rlb_pkg::PATTERN_COUNT_WIDTH; bit_index++) begin
        history_mask_q[bit_index] <= bit_index < int'(cfg.cfg.history_shift);
      end
    end
  end

  // Mark the snapshot of pattern p at the last strobe of S(p + 1)
  // Fullness is checked here rather than at the write, so the write strobe stays a flop. A
  // pattern period of at least seven cycles keeps the count final by then.
  logic snapshot_due;
  logic [UNLOAD_LATENCY:0] snapshot_q;
  logic snapshot;
  hist_count_t hist_count_q;
  logic hist_last;

  assign snapshot_due = last_advance && unload_en_q && cfg.cfg.hist_en &&
      ((phase_index_q & history_mask_q) == '0) && !hist_count_q[rlb_pkg::HIST_INDEX_WIDTH];

  // Delay it to T + D, when the MISR holds the whole unload
  // An abort arbitrated in Q + 1 drops every snapshot of cycle Q + 2 or later.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snapshot_q <= '0;
    end else if (abort_win) begin
      snapshot_q <= '0;
    end else begin
      snapshot_q <= {snapshot_q[UNLOAD_LATENCY-1:0], snapshot_due};
    end
  end

  assign snapshot  = snapshot_q[UNLOAD_LATENCY];
  assign hist_last = snapshot && (hist_count_q == hist_count_t'(rlb_pkg::HIST_ENTRIES - 1));

  // Count the entries written in this session
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hist_count_q <= '0;
    end else if (start_win) begin
      hist_count_q <= '0;
    end else if (snapshot) begin
      hist_count_q <= hist_count_q + hist_count_t'(1);
    end
  end

  // Decide the result of a start and of a session
  logic decide;
  logic refuse;
  logic refuse_done;
  logic finish_done;
  logic missed;
  logic result_pass;
  logic claim;
  logic abort_done;
  logic fail_done;

  assign decide = state_q == ST_DECIDE;
  assign refuse = decide && !start_q;
  assign refuse_done = refuse && !abort_win;
  assign finish_done = finish && !abort_win;
  assign missed = flags_q.sm_missed || sm_missed_now;
  assign result_pass = sig.match && !missed;

  // A session whose start came from sm_start, or that missed one, carries a claim of the
  // safety manager, and an abort answers that claim with done and fail
  assign claim = flags_q.sm_session || missed;
  assign abort_done = abort_win && claim;
  assign fail_done = refuse_done || abort_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bist_active_q <= 1'b0;
      done_q <= 1'b0;
      pass_q <= 1'b0;
      fail_q <= 1'b0;
      flags_q <= '0;
      cfg_error_q <= '0;
    end else begin
      if (clear_q || finish) begin
        bist_active_q <= 1'b0;
      end else if (decide && start_q) begin
        bist_active_q <= 1'b1;
      end

      // Drop the previous result as soon as a start wins, so the ports never show it
      // while the new start is checked
      if (start_win) begin
        done_q <= 1'b0;
        pass_q <= 1'b0;
        fail_q <= 1'b0;
      end else if (fail_done) begin
        done_q <= 1'b1;
        fail_q <= 1'b1;
      end else if (finish_done) begin
        done_q <= 1'b1;
        pass_q <= result_pass;
        fail_q <= !result_pass;
      end

      if (start_win) begin
        cfg_error_q <= '0;
      end else if (refuse) begin
        cfg_error_q <= causes_q;
      end

      // Clear the flags with the result, then collect this session's events
      if (start_win) begin
        flags_q <= '0;
        flags_q.sm_session <= sm_start_edge;
      end else begin
        if (refuse) begin
          flags_q.cfg_err <= 1'b1;
        end
        if (abort_win) begin
          flags_q.aborted <= 1'b1;
        end
        if (finish_done) begin
          flags_q.sig_match <= sig.match;
        end
        if (sm_missed_now) begin
          flags_q.sm_missed <= 1'b1;
        end
        if (ctl.zero_guard) begin
          flags_q.zero_guard <= 1'b1;
        end
        if (hist_last) begin
          flags_q.hist_full <= 1'b1;
        end
      end
    end
  end

  // Drive the interfaces
  assign bist_active = bist_active_q;
  assign done = done_q;
  assign pass = pass_q;
  assign fail = fail_q;

  assign ctl.start = start_q;
  assign ctl.clear = clear_q;
  assign ctl.shift_go = shift_go_q;
  assign ctl.unload_en = unload_en_q;
  assign ctl.capture_arm = capture_arm_q;
  assign ctl.seed_load = seed_load_q;
  assign ctl.seed_index = seed_entry_q;
  assign ctl.pattern_step = pattern_step_q;
  assign ctl.warmup_lead = warmup_lead_q;

  assign stat.busy = busy_q;
  assign stat.done = done_q;
  assign stat.pass = pass_q;
  assign stat.fail = fail_q;
  assign stat.flags = flags_q;
  assign stat.cfg_error = cfg_error_q;
  assign stat.snapshot = snapshot;
  assign stat.hist_count = hist_count_q;

  // Raise each event one cycle ahead of its visible change
  always_comb begin
    stat.events = '0;
    stat.events.done = fail_done || finish_done;
    stat.events.fail = fail_done || (finish_done && !result_pass);
    stat.events.aborted = abort_win;
    stat.events.cfg_err = refuse;
    stat.events.start_ignored = start_ignored;
    stat.events.zero_guard = ctl.zero_guard;
    stat.events.hist_full = hist_last;
  end

endmodule
