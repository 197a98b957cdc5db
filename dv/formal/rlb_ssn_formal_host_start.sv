// One host's start configuration for the host proofs

module rlb_ssn_formal_host_start
  import rlb_ssn_pkg::*;
#(
    parameter int IN_LANES  = 2,
    parameter int OUT_LANES = 2
) (
    input logic         start,
    input session_cfg_t session,
    input host_cfg_t    host
);

  logic active;

  assign active = host.mode == MODE_UNLOAD || host.mode == MODE_COMPARE;

  // Start only a configuration that the check accepts
  always_comb begin
    if (start) begin
      mode_known : assume (host.mode != MODE_RESERVED);
      in_lanes_legal : assume (!active || (host.in_bits != '0 && int'(host.in_bits) <= IN_LANES));
      out_lanes_legal :
      assume (!active || (host.out_bits != '0 && int'(host.out_bits) <= OUT_LANES));
      shift_length_legal :
      assume (session.shift_length != '0 && int'(session.shift_length) <= MAX_SHIFT_LENGTH);
      settle_legal : assume (session.settle != '0);
      pulses_legal : assume (session.pulses != '0 && int'(session.pulses) <= MAX_PULSES);
    end
  end

endmodule
