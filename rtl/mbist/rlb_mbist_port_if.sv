// Pass membership and repair selection of every memory port

interface rlb_mbist_port_if #(
    parameter int NUM_MEMS = 1
);
  import rlb_mbist_pkg::*;

  // Controller to port m; test_en in cycle t is mem_test_en in t + 1
  logic [NUM_MEMS-1:0] test_en;
  logic [NUM_MEMS-1:0] active;
  logic [NUM_MEMS-1:0] load_repair;
  repair_mode_e repair_mode[NUM_MEMS];
  logic flush;

  // Retest attribution, with the fail event
  logic [MAX_SPARES-1:0] mark_row[NUM_MEMS];
  logic [MAX_SPARES-1:0] mark_io[NUM_MEMS];

  modport ctrl(
      output test_en,
      output active,
      output load_repair,
      output repair_mode,
      output flush,
      input mark_row,
      input mark_io
  );

  modport port(input test_en, input active, input load_repair, input repair_mode, input flush);

endinterface
