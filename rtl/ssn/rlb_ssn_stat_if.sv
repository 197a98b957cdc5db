// Session requests, status and results between the register file and the controller

interface rlb_ssn_stat_if #(
    parameter int NUM_HOSTS = 1
);
  import rlb_ssn_pkg::*;

  // Requests in the decision cycle of a CTRL write
  logic apb_start;
  logic apb_abort;

  // Status as the registers show it
  status_t status;
  logic [CFG_ERROR_WIDTH-1:0] cfg_error;
  logic [PATTERNS_WIDTH-1:0] progress;

  // Interrupt events, high in the cycle whose end sets the bit
  logic [IRQ_WIDTH-1:0] events;

  // Results of every host, copied from the hosts by the top
  host_result_t host_result[NUM_HOSTS];

  modport regfile(
      output apb_start,
      output apb_abort,
      input status,
      input cfg_error,
      input progress,
      input events,
      input host_result
  );

  modport ctrl(
      input apb_start,
      input apb_abort,
      output status,
      output cfg_error,
      output progress,
      output events,
      input host_result
  );

endinterface
