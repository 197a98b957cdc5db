// Results and capture strobe of one host

interface rlb_ssn_result_if;
  import rlb_ssn_pkg::*;

  host_result_t result;
  logic capture;

  modport host_side(output result, output capture);

  modport sink(input result, input capture);

endinterface
