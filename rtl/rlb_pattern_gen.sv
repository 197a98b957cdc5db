// Rancocas-LBIST pattern generator

module rlb_pattern_gen #(
    parameter int NUM_CHAINS   = 64,
    parameter int NUM_CHANNELS = 4,
    parameter int PRPG_WIDTH   = 32,
    parameter int DECOMP_WIDTH = 64,
    parameter int NUM_DOMAINS  = 8,
    parameter int NUM_GROUPS   = 8,
    parameter int SEED_ENTRIES = 16
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CHANNELS-1:0] chan_in,
    rlb_cfg_if.pattern cfg,
    rlb_ctl_if.pattern ctl,
    rlb_scan_if.pattern scan
);

  import rlb_pkg::*;

  localparam int ROWS = 2 * NUM_CHAINS;
  localparam int HOLD_WIDTH = $bits(HOLD_SELECT_INIT);
  localparam bit WIDE_RING = DECOMP_WIDTH > PRPG_WIDTH;
  localparam logic [DECOMP_WIDTH-1:0] GUARD_STATE = ZERO_GUARD_STATE[DECOMP_WIDTH-1:0];

  typedef logic [DECOMP_WIDTH-1:0] ring_t;
  typedef logic [SHIFT_DIV_WIDTH-1:0] divider_t;
  typedef logic [WARMUP_WIDTH-1:0] warmup_t;
  typedef logic [SHIFT_LENGTH_WIDTH-1:0] length_t;
  typedef logic [WARMUP_LEAD_WIDTH-1:0] lead_t;

  // Check the build
  if (PRPG_WIDTH < POLY_MIN_DEGREE || PRPG_WIDTH > POLY_MAX_DEGREE) begin : g_bad_prpg
    $error("PRPG_WIDTH has no polynomials in the table");
  end
  if (DECOMP_WIDTH < PRPG_WIDTH || DECOMP_WIDTH > MAX_WIDTH) begin : g_bad_decomp
    $error("DECOMP_WIDTH out of range");
  end
  if (NUM_GROUPS < 1 || NUM_GROUPS > MAX_GROUPS || NUM_GROUPS > HOLD_WIDTH) begin : g_bad_groups
    $error("NUM_GROUPS out of range");
  end
  if (NUM_DOMAINS < 1 || NUM_DOMAINS > MAX_DOMAINS) begin : g_bad_domains
    $error("NUM_DOMAINS out of range");
  end
  if (SEED_ENTRIES < 1 || SEED_ENTRIES > MAX_SEED_ENTRIES) begin : g_bad_seeds
    $error("SEED_ENTRIES out of range");
  end
  if (!ps_table_ok(PRPG_WIDTH, ROWS)) begin : g_bad_phase_shifter
    $fatal(1, "phase-shifter rows are not distinct for this PRPG_WIDTH and NUM_CHAINS");
  end
  if (!ps_table_ok(DECOMP_WIDTH, ROWS)) begin : g_bad_det_phase_shifter
    $fatal(1, "phase-shifter rows are not distinct for this DECOMP_WIDTH and NUM_CHAINS");
  end

  function automatic logic [HOLD_WIDTH-1:0] hold_step(input logic [HOLD_WIDTH-1:0] state);
    return {state[HOLD_WIDTH-2:0], 1'b0} ^ (state[HOLD_WIDTH-1] ? HOLD_SELECT_MASK : '0);
  endfunction

  // Stages fed by each channel
  function automatic ring_t channel_stages(input int channel);
    ring_t stages;
    stages = '0;
    stages[injector_stage(channel, NUM_CHANNELS, DECOMP_WIDTH)] = 1'b1;
    return stages;
  endfunction

  // Feedback masks of the selectable polynomials
  ring_t poly_lbist[POLYS_PER_DEGREE];
  ring_t poly_det  [POLYS_PER_DEGREE];

  for (genvar s = 0; s < POLYS_PER_DEGREE; s++) begin : g_poly
    assign poly_lbist[s] = DECOMP_WIDTH'(poly_mask(PRPG_WIDTH, s));
    assign poly_det[s]   = DECOMP_WIDTH'(poly_mask(DECOMP_WIDTH, s));
  end

  // Copy the session's mode, polynomial and weight codes next to their loads. The
  // shadow configuration is stable from shadow_load, four cycles before the first
  // ring step.
  logic det;
  ring_t feedback;
  logic [NUM_GROUPS-1:0] group_and;
  logic [NUM_GROUPS-1:0] group_or;
  divider_t shift_div;
  warmup_t warmup;
  length_t shift_length;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      det <= 1'b0;
      feedback <= '0;
      group_and <= '0;
      group_or <= '0;
      shift_div <= '0;
      warmup <= '0;
      shift_length <= '0;
    end else begin
      det <= cfg.cfg.mode == MODE_DETERMINISTIC;
      feedback <= (cfg.cfg.mode == MODE_DETERMINISTIC) ? poly_det[cfg.cfg.prpg_poly] :
          poly_lbist[cfg.cfg.prpg_poly];
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_and[g] <= (cfg.cfg.mode == MODE_LBIST) &&
            (weight_e'(cfg.cfg.weight[g*WEIGHT_CODE_WIDTH+:WEIGHT_CODE_WIDTH]) == WEIGHT_QUARTER);
        group_or[g] <= (cfg.cfg.mode == MODE_LBIST) &&
            (weight_e'(cfg.cfg.weight[g*WEIGHT_CODE_WIDTH+:WEIGHT_CODE_WIDTH]) ==
             WEIGHT_THREE_QUARTERS);
      end
      shift_div <= cfg.cfg.shift_div;
      warmup <= cfg.cfg.warmup;
      shift_length <= cfg.cfg.shift_length;
    end
  end

  // Register the channels
  logic [NUM_CHANNELS-1:0] chan_q;
  logic chan0_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_q <= '0;
      chan0_prev <= 1'b0;
    end else begin
      chan_q <= chan_in;
      chan0_prev <= chan_q[0];
    end
  end

  // Fold the channels onto their injector stages
  ring_t inject;

  always_comb begin
    inject = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      inject ^= channel_stages(c) & {DECOMP_WIDTH{chan_q[c]}};
    end
  end

  // Wait for the sync event from cycle B + 2
  logic [1:0] start_delay;
  logic sync_wait;
  logic sync_event;

  assign sync_event = sync_wait && chan_q[0] && !chan0_prev;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.clear) begin
      start_delay <= '0;
      sync_wait   <= 1'b0;
    end else begin
      start_delay <= {start_delay[0], ctl.start};
      if (ctl.start || sync_event) begin
        sync_wait <= 1'b0;
      end else if (start_delay[1] && det) begin
        sync_wait <= 1'b1;
      end
    end
  end

  // Time the warm-up of the next pattern from the last pulse of this one
  // The first warm-up step of pattern p + 1 comes SETTLE + C + N + 1 - W·N cycles after
  // the last pulse of pattern p. The start check keeps the lead from going negative.
  logic  next_event;
  logic  next_reload;
  logic  lead_wait;
  lead_t lead_count;
  logic  train_go;

  assign next_event = det && scan.shift_adv && scan.last_adv && ctl.capture_arm;
  assign train_go   = (sync_event && shift_div == '0) || (lead_wait && lead_count == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.clear || ctl.start) begin
      next_reload <= 1'b0;
      lead_wait   <= 1'b0;
      lead_count  <= '0;
    end else begin
      next_reload <= next_event;
      if (next_event) begin
        lead_wait  <= 1'b1;
        lead_count <= ctl.warmup_lead;
      end else if (sync_event && shift_div != '0) begin
        lead_wait  <= 1'b1;
        lead_count <= lead_t'(shift_div) - lead_t'(1);
      end else if (lead_wait) begin
        lead_wait  <= lead_count != '0;
        lead_count <= lead_count - lead_t'(1);
      end
    end
  end

  // Run the W + L ring steps of a pattern, N cycles apart
  logic train_on;
  divider_t train_divider;
  warmup_t warm_left;
  length_t shift_left;
  logic sync_train;
  logic issue;
  warmup_t warm_now;
  length_t shift_now;
  logic warm_issue;
  logic shift_issue;
  logic sync_train_now;
  logic det_step;
  logic det_step_done;
  logic shift_step;
  logic sync_ready;

  assign warm_now = train_go ? warmup : warm_left;
  assign shift_now = train_go ? shift_length : shift_left;
  assign issue = train_go || (train_on && train_divider == shift_div);
  assign warm_issue = issue && (warm_now != '0);
  assign shift_issue = issue && (warm_now == '0);
  assign sync_train_now = sync_train || sync_event;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.clear || ctl.start) begin
      train_on <= 1'b0;
      train_divider <= '0;
      warm_left <= '0;
      shift_left <= '0;
      sync_train <= 1'b0;
    end else begin
      if (issue) begin
        train_on <= warm_issue || (shift_now != length_t'(1));
        train_divider <= '0;
        warm_left <= warm_issue ? warm_now - warmup_t'(1) : '0;
        shift_left <= warm_issue ? shift_now : shift_now - length_t'(1);
      end else if (train_on) begin
        train_divider <= train_divider + divider_t'(1);
      end
      if (shift_issue) begin
        sync_train <= 1'b0;
      end else if (sync_event) begin
        sync_train <= 1'b1;
      end
    end
  end

  // Register the step strobes
  always_ff @(posedge clk) begin
    if (!rst_n || ctl.clear) begin
      det_step <= 1'b0;
      det_step_done <= 1'b0;
      shift_step <= 1'b0;
      sync_ready <= 1'b0;
    end else begin
      det_step <= issue && !ctl.start;
      det_step_done <= det_step;
      shift_step <= shift_issue && !ctl.start;
      sync_ready <= shift_issue && sync_train_now && !ctl.start;
    end
  end

  assign ctl.sync_ready = sync_ready;

  // Read the seed entry in the request cycle
  assign cfg.seed_index = ctl.seed_index;

  // Track the load: seed data arrives, then ps_data is refreshed
  logic seed_pending;
  logic refresh_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seed_pending <= 1'b0;
      refresh_pending <= 1'b0;
    end else begin
      seed_pending <= ctl.seed_load && !ctl.clear;
      refresh_pending <= seed_pending && !ctl.clear;
    end
  end

  // Hold the seed of the coming pattern
  // Deterministic mode reloads the ring from this copy at every pattern, so the
  // reload in the gap never waits for a table read.
  ring_t pattern_seed;
  logic  pattern_seed_zero;

  always_ff @(posedge clk) begin
    if (seed_pending && det) begin
      pattern_seed <= cfg.seed_data;
    end
  end

  // Mark the copy as zero until a seed is taken, because the copy itself is not reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pattern_seed_zero <= 1'b1;
    end else if (seed_pending && det) begin
      pattern_seed_zero <= cfg.seed_data == '0;
    end
  end

  // In LBIST mode the ring runs one step ahead of ps_data. Every advance copies the
  // phase-shifter outputs of the ring into ps_data and steps the ring in the same edge,
  // which keeps the step logic out of the XOR trees and serves back-to-back shift_adv
  // at N = 1. A seed load therefore loads the ring and then takes one refresh advance.
  // In deterministic mode the ring steps on its own schedule and ps_data follows one
  // cycle after each step.
  ring_t ring;
  ring_t shifted;
  ring_t stepped;
  ring_t lbist_seed;
  logic  top_bit;
  logic  lbist_load;
  logic  lbist_advance;
  logic  det_reload;
  logic  ring_step;
  logic  lbist_seed_zero;
  logic  step_zero;
  logic  guard_fire;
  logic  zero_guard;

  // Step the ring: shift, feedback, then one injector per stage
  if (WIDE_RING) begin : g_wide_ring
    localparam ring_t LBIST_STAGES = ring_t'((65'd1 << PRPG_WIDTH) - 65'd1);

    assign top_bit = det ? ring[DECOMP_WIDTH-1] : ring[PRPG_WIDTH-1];
    assign shifted = {ring[DECOMP_WIDTH-2:0], 1'b0} & (det ? '1 : LBIST_STAGES);
  end else begin : g_same_ring
    assign top_bit = ring[DECOMP_WIDTH-1];
    assign shifted = {ring[DECOMP_WIDTH-2:0], 1'b0};
  end

  assign stepped = (shifted ^ (feedback & {DECOMP_WIDTH{top_bit}})) ^
      (inject & {DECOMP_WIDTH{det}});
  assign lbist_seed = DECOMP_WIDTH'(cfg.seed_data[PRPG_WIDTH-1:0]);
  assign lbist_seed_zero = lbist_seed == '0;
  assign step_zero = stepped == '0;
  assign lbist_load = seed_pending && !det && !ctl.clear;
  assign lbist_advance = !det && (scan.shift_adv || refresh_pending);
  assign det_reload = det && (sync_event || next_reload);
  assign ring_step = lbist_advance || (det && det_step);
  assign guard_fire = lbist_load ? lbist_seed_zero : det_reload ? pattern_seed_zero :
      ring_step && step_zero;

  // Load or step the ring, with the zero guard on both
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring <= GUARD_STATE;
    end else if (lbist_load) begin
      ring <= lbist_seed_zero ? GUARD_STATE : lbist_seed;
    end else if (det_reload) begin
      ring <= pattern_seed_zero ? GUARD_STATE : pattern_seed;
    end else if (ring_step) begin
      ring <= step_zero ? GUARD_STATE : stepped;
    end
  end

  // Flag the zero guard
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zero_guard <= 1'b0;
    end else begin
      zero_guard <= guard_fire && !ctl.clear;
    end
  end

  assign ctl.zero_guard = zero_guard;

  // Phase shifters and weighting
  logic [PRPG_WIDTH-1:0] prpg_state;
  logic [NUM_CHAINS-1:0] offered;

  assign prpg_state = ring[PRPG_WIDTH-1:0];

  for (genvar chain = 0; chain < NUM_CHAINS; chain++) begin : g_chain
    localparam int GROUP = chain % NUM_GROUPS;
    localparam logic [PRPG_WIDTH-1:0] DATA_TAPS = PRPG_WIDTH'(ps_row(PRPG_WIDTH, ROWS, 2 * chain));
    localparam logic [PRPG_WIDTH-1:0] WEIGHT_TAPS = PRPG_WIDTH'(ps_row(
        PRPG_WIDTH, ROWS, 2 * chain + 1
    ));
    logic data_bit;
    logic weight_bit;
    logic weighted;

    // Check the row taps, which the cast to PRPG_WIDTH would drop if outside the register
    if ($countones(DATA_TAPS) != PS_TAPS || $countones(WEIGHT_TAPS) != PS_TAPS) begin : g_bad_row
      $fatal(1, "phase-shifter row of chain %0d has taps outside the PRPG", chain);
    end

    assign data_bit = ^(prpg_state & DATA_TAPS);
    assign weight_bit = ^(prpg_state & WEIGHT_TAPS);
    assign weighted = group_and[GROUP] ? data_bit && weight_bit
                    : group_or[GROUP] ? data_bit || weight_bit : data_bit;

    // Use the data rows over the whole ring in deterministic mode
    if (WIDE_RING) begin : g_det_taps
      localparam ring_t DET_TAPS = DECOMP_WIDTH'(ps_row(DECOMP_WIDTH, ROWS, 2 * chain));
      assign offered[chain] = det ? ^(ring & DET_TAPS) : weighted;
    end else begin : g_shared_taps
      assign offered[chain] = weighted;
    end
  end

  // Register the bits for the next pulse
  logic [NUM_CHAINS-1:0] ps_data;

  always_ff @(posedge clk) begin
    if (lbist_advance || (det && det_step_done)) begin
      ps_data <= offered;
    end
  end

  assign scan.ps_data = ps_data;

  // Step the hold-select register per shift phase
  logic [HOLD_WIDTH-1:0] hold_select;
  logic [NUM_GROUPS-1:0] hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_select <= HOLD_SELECT_INIT;
    end else if (ctl.start) begin
      hold_select <= HOLD_SELECT_INIT;
    end else if (ctl.pattern_step) begin
      hold_select <= hold_step(hold_select);
    end
  end

  // Register the hold flags, never held in deterministic mode
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold <= '0;
    end else begin
      hold <= cfg.cfg.low_toggle[NUM_GROUPS-1:0] & hold_select[NUM_GROUPS-1:0] & {NUM_GROUPS{!det}};
    end
  end

  assign scan.hold = hold;

endmodule
