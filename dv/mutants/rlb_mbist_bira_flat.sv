// Repair analyzer with flat ports for equivalence proofs

module rlb_mbist_bira_flat
  import rlb_mbist_pkg::*;
#(
    parameter int ROWS = 13,
    parameter int DATA_WIDTH = 64,
    parameter int SPARE_ROWS = 2,
    parameter int SPARE_IOS = 2
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    input  logic                  analyze,
    input  logic [MAX_SPARES-1:0] good_rows,
    input  logic [MAX_SPARES-1:0] good_ios,
    input  fail_event_t           fail,
    output logic                  fail_seen,
    output logic                  found,
    output repair_t               solution
);

  // Force a reset in the first cycle
  // The initial value exists for the proof only. Outputs are compared from the
  // second cycle on, once every control flop of the unit has been reset.
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  rlb_mbist_bira_if #(.NUM_MEMS(1)) bira_bus ();
  rlb_mbist_mem_if mem_bus ();

  // Drive the analyzer's inputs
  assign bira_bus.clear[0] = clear;
  assign bira_bus.analyze[0] = analyze;
  assign bira_bus.good_rows[0] = good_rows;
  assign bira_bus.good_ios[0] = good_ios;
  assign mem_bus.fail = fail;

  // Show its results from the second cycle on
  assign fail_seen = started && mem_bus.fail_seen;
  assign found = started && mem_bus.found;
  assign solution = started ? mem_bus.solution : '0;

  rlb_mbist_bira #(
      .MEM_INDEX(0),
      .NUM_MEMS(1),
      .ROWS(ROWS),
      .DATA_WIDTH(DATA_WIDTH),
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_IOS(SPARE_IOS)
  ) u_bira (
      .clk(clk),
      .rst_n(rst_n && started),
      .bira(bira_bus.bira),
      .mem(mem_bus.bira)
  );

endmodule
