// Session control from the controller to the hosts and the input stage

interface rlb_ssn_ctl_if #(
    parameter int NUM_HOSTS = 1
);

  // Arbitration cycle of an accepted start: clear the results
  logic clear;

  // Cycle before B of an accepted session: arm the hosts and raise scan_en
  logic start;

  // Cycle A: the slot sampled at the network input carries the marker
  logic marker;

  // Arbitration cycle of an acting abort
  logic abort_session;

  // First capture pulse of a window, one bit per host
  logic [NUM_HOSTS-1:0] capture;

  modport ctrl(output clear, output start, output marker, output abort_session, input capture);

  modport host_side(input clear, input start, input abort_session);

  modport input_stage(input marker);

endinterface
