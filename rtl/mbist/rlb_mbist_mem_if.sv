// Fail events and repair results of one memory

interface rlb_mbist_mem_if;
  import rlb_mbist_pkg::*;

  // Port to its analyzer and, through the top, to the shared buses
  fail_event_t fail;
  logic [MAX_SPARES-1:0] mark_row;
  logic [MAX_SPARES-1:0] mark_io;

  // Registered results of the analyzer
  logic fail_seen;
  logic found;
  repair_t solution;

  modport port(output fail, output mark_row, output mark_io, input solution);

  modport bira(input fail, output fail_seen, output found, output solution);

endinterface
