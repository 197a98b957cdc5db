// Capture sequencer cover points

module rlb_capture_cover #(
    parameter int NUM_DOMAINS = 8
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             window_load,
    input logic [          NUM_DOMAINS-1:0] enabled,
    input logic [rlb_pkg::SETTLE_WIDTH-1:0] settle,
    input logic [rlb_pkg::PULSES_WIDTH-1:0] pulses,
    input logic                             stagger,
    input logic [   rlb_pkg::GAP_WIDTH-1:0] gap
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic staggered;
  logic all_staggered;

  // Staggered windows need two enabled domains before the gap shows
  assign staggered = window_load && stagger && ($countones(enabled) > 1);
  assign all_staggered = staggered && (NUM_DOMAINS == rlb_pkg::MAX_DOMAINS) && (&enabled);

  // Pulses per domain
  c_pulses_1 :
  cover property (window_load && pulses == 0);

  c_pulses_2 :
  cover property (window_load && pulses == 1);

  c_pulses_3 :
  cover property (window_load && pulses == 2);

  c_pulses_4 :
  cover property (window_load && pulses == 3);

  // Settle and gap extremes
  c_settle_min :
  cover property (window_load && settle == 1);

  c_settle_max :
  cover property (window_load && settle == '1);

  c_gap_zero :
  cover property (staggered && gap == '0);

  c_gap_max :
  cover property (staggered && gap == '1);

  c_simultaneous :
  cover property (window_load && !stagger && ($countones(enabled) > 1));

  // Four pulses across eight staggered domains
  c_four_pulses_eight_staggered :
  cover property (all_staggered && pulses == '1);

endmodule

bind rlb_capture_seq rlb_capture_cover #(
    .NUM_DOMAINS(NUM_DOMAINS)
) u_capture_cover (
    .clk(clk),
    .rst_n(rst_n),
    .window_load(window_load),
    .enabled(enabled),
    .settle(cfg.cfg.settle),
    .pulses(cfg.cfg.pulses),
    .stagger(cfg.cfg.stagger),
    .gap(cfg.cfg.gap)
);
