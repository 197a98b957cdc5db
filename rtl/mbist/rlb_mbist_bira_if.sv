// Repair analysis control and solutions of every memory

interface rlb_mbist_bira_if #(
    parameter int NUM_MEMS = 1
);
  import rlb_mbist_pkg::*;

  // Controller to analyzer m
  logic [NUM_MEMS-1:0] clear;
  logic [NUM_MEMS-1:0] analyze;
  logic [MAX_SPARES-1:0] good_rows[NUM_MEMS];
  logic [MAX_SPARES-1:0] good_ios[NUM_MEMS];

  // Registered results, two cycles behind the fail events
  logic [NUM_MEMS-1:0] fail_seen;
  logic [NUM_MEMS-1:0] found;
  repair_t solution[NUM_MEMS];

  modport ctrl(
      output clear,
      output analyze,
      output good_rows,
      output good_ios,
      input fail_seen,
      input found,
      input solution
  );

  modport bira(input clear, input analyze, input good_rows, input good_ios);

endinterface
