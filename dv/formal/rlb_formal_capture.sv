// Capture sequencer proof harness

module rlb_formal_capture
  import rlb_pkg::*;
#(
    parameter int NUM_DOMAINS = 2,
    parameter int NUM_CHAINS = 16,
    parameter int MAX_CHAIN_LENGTH = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          load_request,
    input logic                          go_request,
    input logic                          final_phase,
    input logic                          unload_request,
    input logic                          abort_request,
    input logic [   SHIFT_DIV_WIDTH-1:0] shift_div,
    input logic [      SETTLE_WIDTH-1:0] settle,
    input logic [       NUM_DOMAINS-1:0] domain_en,
    input logic [      PULSES_WIDTH-1:0] pulses,
    input logic                          stagger,
    input logic [         GAP_WIDTH-1:0] gap,
    input logic [SHIFT_LENGTH_WIDTH-1:0] shift_length,
    input logic [        NUM_CHAINS-1:0] chain_so
);

  // The rise of scan_en leads a shift pulse by N + 3 cycles
  localparam int MARGIN = 4;

  typedef logic [NUM_DOMAINS-1:0] domain_mask_t;
  typedef logic [SETTLE_WIDTH-1:0] settle_count_t;
  typedef logic [3:0] margin_count_t;

  typedef enum logic [1:0] {
    MODEL_IDLE,
    MODEL_ARMED,
    MODEL_RUN
  } model_state_e;

  rlb_cfg_if #(
      .SEED_ENTRIES(1),
      .DECOMP_WIDTH(16)
  ) cfg_bus ();

  rlb_ctl_if #(.SEED_ENTRIES(1)) ctl_bus ();

  rlb_scan_if #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_GROUPS(1)
  ) scan_bus ();

  domain_mask_t scan_en;
  domain_mask_t cut_clk_en;
  logic [NUM_CHAINS-1:0] chain_si;

  rlb_chain_if #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_CHAIN_LENGTH(MAX_CHAIN_LENGTH),
      .NUM_GROUPS(1)
  ) u_chain_if (
      .clk(clk),
      .rst_n(rst_n),
      .chain_si(chain_si),
      .chain_so(chain_so),
      .cfg(cfg_bus.unit),
      .ctl(ctl_bus.chain),
      .scan(scan_bus.chain)
  );

  rlb_capture_seq #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_capture_seq (
      .clk(clk),
      .rst_n(rst_n),
      .scan_en(scan_en),
      .cut_clk_en(cut_clk_en),
      .cfg(cfg_bus.unit),
      .ctl(ctl_bus.capture),
      .scan(scan_bus.capture)
  );

  // Reset in the first cycle only
  logic initialized = 1'b0;

  always_ff @(posedge clk) initialized <= 1'b1;

  always_comb assume (rst_n == initialized);

  // Accept legal configurations only
  logic legal_config;

  assign legal_config = settle != '0 && domain_en != '0 && shift_length != '0 &&
      shift_length <= SHIFT_LENGTH_WIDTH'(MAX_CHAIN_LENGTH);

  always_comb begin
    if (load_request) assume (legal_config);
  end

  // Model the session controller
  // The shadow loads two cycles ahead of ctl.start as it does at R + 1. A phase is issued
  // from shift_ready or any later cycle, which covers the deterministic start from the
  // sync event.
  model_state_e model_state;
  session_cfg_t shadow;
  logic [1:0] arm_delay;
  logic ready_seen;
  logic phase_open;
  logic shift_go_q;
  logic capture_arm_q;
  logic unload_en_q;
  logic clear_q;
  logic last_strobe;

  assign last_strobe = scan_bus.shift_adv && scan_bus.last_adv;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_state <= MODEL_IDLE;
      shadow <= '0;
      arm_delay <= '0;
      ready_seen <= 1'b0;
      phase_open <= 1'b0;
      shift_go_q <= 1'b0;
      capture_arm_q <= 1'b0;
      unload_en_q <= 1'b0;
      clear_q <= 1'b0;
    end else begin
      arm_delay <= {arm_delay[0], 1'b0};
      shift_go_q <= 1'b0;
      clear_q <= 1'b0;

      if (ctl_bus.shift_ready) ready_seen <= 1'b1;
      if (last_strobe) phase_open <= 1'b0;

      unique case (model_state)
        MODEL_IDLE: begin
          if (load_request && !clear_q) begin
            model_state <= MODEL_ARMED;
            arm_delay <= 2'b01;
            shadow <= '0;
            shadow.shift_div <= shift_div;
            shadow.settle <= settle;
            shadow.domain_en <= MAX_DOMAINS'(domain_en);
            shadow.pulses <= pulses;
            shadow.stagger <= stagger;
            shadow.gap <= gap;
            shadow.shift_length <= shift_length;
          end
        end
        MODEL_ARMED: begin
          if (arm_delay[1]) begin
            model_state <= MODEL_RUN;
            ready_seen  <= 1'b0;
          end
        end
        MODEL_RUN: begin
          if ((ready_seen || ctl_bus.shift_ready) && go_request && !phase_open && !shift_go_q) begin
            shift_go_q <= 1'b1;
            phase_open <= 1'b1;
            ready_seen <= 1'b0;
            capture_arm_q <= !final_phase;
            unload_en_q <= unload_request;
          end
          if (last_strobe && !capture_arm_q) begin
            model_state <= MODEL_IDLE;
          end
        end
        default: model_state <= MODEL_IDLE;
      endcase

      // Abort from any state but idle
      if (abort_request && model_state != MODEL_IDLE) begin
        model_state <= MODEL_IDLE;
        arm_delay <= '0;
        clear_q <= 1'b1;
        phase_open <= 1'b0;
        capture_arm_q <= 1'b0;
        unload_en_q <= 1'b0;
        shift_go_q <= 1'b0;
      end
    end
  end

  assign cfg_bus.cfg = shadow;
  assign ctl_bus.start = arm_delay[1] && model_state == MODEL_ARMED;
  assign ctl_bus.clear = clear_q;
  assign ctl_bus.shift_go = shift_go_q;
  assign ctl_bus.unload_en = unload_en_q;
  assign ctl_bus.capture_arm = capture_arm_q;
  assign scan_bus.ps_data = '0;
  assign scan_bus.hold = '0;

  // Count down the settle time and the shift margin per domain
  // Each counter reloads while scan_en is on its other level, so it reaches zero
  // exactly when scan_en has held the level for the programmed number of cycles.
  domain_mask_t scan_en_prev;
  settle_count_t settle_left[NUM_DOMAINS];
  margin_count_t margin_left[NUM_DOMAINS];
  logic advance_q;
  logic window_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_en_prev <= '0;
      advance_q <= 1'b0;
      window_open <= 1'b0;
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        settle_left[domain] <= '0;
        margin_left[domain] <= '0;
      end
    end else begin
      scan_en_prev <= scan_en;
      advance_q <= scan_bus.shift_adv;
      if (clear_q || shift_go_q) begin
        window_open <= 1'b0;
      end else if (last_strobe && capture_arm_q) begin
        window_open <= 1'b1;
      end
      for (int domain = 0; domain < NUM_DOMAINS; domain++) begin
        if (scan_en[domain]) begin
          settle_left[domain] <= shadow.settle;
          margin_left[domain] <= (margin_left[domain] == '0) ? '0 :
              margin_left[domain] - margin_count_t'(1);
        end else begin
          settle_left[domain] <= (settle_left[domain] == '0) ? '0 :
              settle_left[domain] - settle_count_t'(1);
          margin_left[domain] <= margin_count_t'(shadow.shift_div) + margin_count_t'(MARGIN);
        end
      end
    end
  end

  // Check the scan enable of every domain around its pulses
  for (genvar domain = 0; domain < NUM_DOMAINS; domain++) begin : g_domain
    logic capture_pulse;
    logic shift_pulse;

    assign capture_pulse = cut_clk_en[domain] && !scan_en[domain];
    assign shift_pulse   = cut_clk_en[domain] && scan_en[domain];

    always_comb begin
      if (initialized && rst_n) begin
        settle_before_capture : assert (!capture_pulse || settle_left[domain] == '0);
        capture_in_window : assert (!capture_pulse || (window_open && shadow.domain_en[domain]));
        shift_only_on_strobe :
        assert (!shift_pulse || (advance_q && cut_clk_en == '1 && scan_en == '1));
        margin_before_shift : assert (!shift_pulse || margin_left[domain] == '0);
        stable_in_pulse : assert (!cut_clk_en[domain] || scan_en[domain] == scan_en_prev[domain]);
      end
    end
  end

  // Relate the settle counters to the sequencer timer
  // PDR does not converge within the time budget without these lemmas, because the settle
  // time runs to 255 cycles. They are proved like every other assertion, and the state
  // values are the sequencer's own encoding.
  localparam logic [2:0] STATE_SETTLE = 3'd2;
  localparam logic [2:0] STATE_PULSE = 3'd3;
  localparam logic [2:0] STATE_GAP = 3'd4;

  logic [2:0] sequencer_state;
  logic [SETTLE_WIDTH:0] sequencer_timer;

  assign sequencer_state = u_capture_seq.state;
  assign sequencer_timer = (SETTLE_WIDTH + 1)'(u_capture_seq.timer);

  for (genvar domain = 0; domain < NUM_DOMAINS; domain++) begin : g_lemma
    logic enabled;
    logic [SETTLE_WIDTH:0] left;

    assign enabled = shadow.domain_en[domain];
    assign left = (SETTLE_WIDTH + 1)'(settle_left[domain]);

    always_comb begin
      if (initialized && rst_n && model_state == MODEL_RUN) begin
        settle_tracks_timer :
        assert (!(sequencer_state == STATE_SETTLE && enabled) ||
                (left == sequencer_timer + (scan_en[domain] ? 9'd1 : 9'd2) &&
                 sequencer_timer < (SETTLE_WIDTH + 1)'(shadow.settle)));
        settle_done_in_pulse :
        assert (!(sequencer_state == STATE_PULSE && enabled) || (left <= 9'd1 && !scan_en[domain]));
        settle_done_in_gap :
        assert (!(sequencer_state == STATE_GAP && enabled) || (left == '0 && !scan_en[domain]));
      end
    end
  end

endmodule
