// Ring nonzero proof harness

module rlb_formal_ring #(
    parameter int NUM_CHAINS = 16,
    parameter int NUM_CHANNELS = 2,
    parameter int PRPG_WIDTH = 16,
    parameter int DECOMP_WIDTH = 16,
    parameter int NUM_DOMAINS = 2,
    parameter int NUM_GROUPS = 2,
    parameter int SEED_ENTRIES = 2,
    localparam int SEED_INDEX_WIDTH = (SEED_ENTRIES > 1) ? $clog2(SEED_ENTRIES) : 1
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                  [    NUM_CHANNELS-1:0] chan_in,
    input rlb_pkg::session_cfg_t                        next_cfg,
    input logic                                         cfg_write,
    input logic                                         start_request,
    input logic                                         finish,
    input logic                                         clear,
    input logic                                         seed_load,
    input logic                                         start_seed_load,
    input logic                  [SEED_INDEX_WIDTH-1:0] seed_index,
    input logic                  [    DECOMP_WIDTH-1:0] seed_data,
    input logic                                         pattern_step,
    input logic                                         capture_arm,
    input logic                                         shift_adv,
    input logic                                         first_adv,
    input logic                                         last_adv
);

  import rlb_pkg::*;

  rlb_cfg_if #(
      .SEED_ENTRIES(SEED_ENTRIES),
      .DECOMP_WIDTH(DECOMP_WIDTH)
  ) cfg_bus ();
  rlb_ctl_if #(.SEED_ENTRIES(SEED_ENTRIES)) ctl_bus ();
  rlb_scan_if #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_GROUPS(NUM_GROUPS)
  ) scan_bus ();

  rlb_pattern_gen #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .PRPG_WIDTH  (PRPG_WIDTH),
      .DECOMP_WIDTH(DECOMP_WIDTH),
      .NUM_DOMAINS (NUM_DOMAINS),
      .NUM_GROUPS  (NUM_GROUPS),
      .SEED_ENTRIES(SEED_ENTRIES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .chan_in(chan_in),
      .cfg(cfg_bus.pattern),
      .ctl(ctl_bus.pattern),
      .scan(scan_bus.pattern)
  );

  // Start from reset
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  always_comb begin
    if (!reset_seen) assume (!rst_n);
  end

  // Hold the shadow configuration for a whole session
  // A start comes at least one cycle after the last configuration change, as a start
  // in R + 3 follows the shadow load in R + 1.
  session_cfg_t cfg_q;
  logic cfg_changed;
  logic in_session;
  logic start;

  assign start = start_request && !in_session && !clear && !cfg_changed && rst_n;

  always_ff @(posedge clk) begin
    if (cfg_write && !in_session && !start) cfg_q <= next_cfg;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_changed <= 1'b0;
      in_session  <= 1'b0;
    end else begin
      cfg_changed <= cfg_write && !in_session && !start;
      if (clear || finish) begin
        in_session <= 1'b0;
      end else if (start) begin
        in_session <= 1'b1;
      end
    end
  end

  // Drive the unit as the session controller and chain interface do
  assign cfg_bus.cfg = cfg_q;
  assign cfg_bus.shadow_load = 1'b0;
  assign cfg_bus.seed_data = seed_data;
  assign cfg_bus.seed_nonzero = '0;
  assign cfg_bus.seed_nonzero_full = '0;

  assign ctl_bus.start = start;
  assign ctl_bus.clear = clear;
  // A deterministic start may come without a seed load, which the controller never issues
  assign ctl_bus.seed_load = (start && (cfg_q.mode == MODE_LBIST || start_seed_load)) ||
      (in_session && seed_load);
  assign ctl_bus.seed_index = seed_index;
  assign ctl_bus.pattern_step = in_session && pattern_step;
  assign ctl_bus.capture_arm = capture_arm;
  assign ctl_bus.shift_go = 1'b0;
  assign ctl_bus.unload_en = 1'b0;
  assign ctl_bus.shift_ready = 1'b0;

  assign scan_bus.shift_adv = in_session && shift_adv;
  assign scan_bus.first_adv = first_adv;
  assign scan_bus.last_adv = last_adv;
  assign scan_bus.so_data = '0;
  assign scan_bus.so_valid = 1'b0;

  // Track an LBIST session from its first seed load
  logic seed_load_q;
  logic lbist_loaded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seed_load_q  <= 1'b0;
      lbist_loaded <= 1'b0;
    end else begin
      seed_load_q <= ctl_bus.seed_load && !clear;
      if (start || clear) begin
        lbist_loaded <= 1'b0;
      end else if (in_session && cfg_q.mode == MODE_LBIST && seed_load_q) begin
        lbist_loaded <= 1'b1;
      end
    end
  end

  // Ring and PRPG never all zero
  always_comb begin
    if (reset_seen) begin
      assert (dut.ring != '0);
      if (lbist_loaded) assert (dut.ring[PRPG_WIDTH-1:0] != '0);
    end
  end

  // Stages above the PRPG stay zero in an LBIST session
  if (DECOMP_WIDTH > PRPG_WIDTH) begin : g_upper
    always_comb begin
      if (reset_seen && lbist_loaded) assert (dut.ring[DECOMP_WIDTH-1:PRPG_WIDTH] == '0);
    end
  end

endmodule
