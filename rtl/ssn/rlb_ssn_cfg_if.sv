// Shadow configuration from the register file

interface rlb_ssn_cfg_if #(
    parameter int NUM_HOSTS = 1
);
  import rlb_ssn_pkg::*;

  // Shadow fields, loaded at the end of a shadow_load cycle
  session_cfg_t session;
  host_cfg_t host[NUM_HOSTS];
  logic shadow_load;

  modport regfile(output session, output host, input shadow_load);

  modport ctrl(input session, input host, output shadow_load);

  modport host_side(input session, input host);

endinterface
