// Fail events of every memory port

interface rlb_mbist_fail_if #(
    parameter int NUM_MEMS = 1
);
  import rlb_mbist_pkg::*;

  fail_event_t fail[NUM_MEMS];

  modport sink(input fail);

endinterface
