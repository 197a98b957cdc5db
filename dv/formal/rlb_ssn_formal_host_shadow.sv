// One host's shadow configuration for the host proofs

module rlb_ssn_formal_host_shadow
  import rlb_ssn_pkg::*;
#(
    parameter bit ZERO_AFTER_RESET = 1'b1
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         clear,
    input  session_cfg_t session,
    input  host_cfg_t    host,
    output logic         previous_valid,
    output logic         previous_reset,
    output logic         previous_clear
);

  // Keep the previous cycle
  logic         started = 1'b0;
  session_cfg_t previous_session;
  host_cfg_t    previous_host;

  assign previous_valid = started;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    previous_reset <= !rst_n;
    previous_clear <= clear;
    previous_session <= session;
    previous_host <= host;
  end

  // Hold the shadow except at its load by ctl.clear and at reset
  always_comb begin
    if (started && !previous_reset && !previous_clear) begin
      shadow_session_stable : assume (session == previous_session);
      shadow_host_stable : assume (host == previous_host);
    end
  end

  // Hold the reset value in the cycle after a reset
  if (ZERO_AFTER_RESET) begin : g_zero
    always_comb begin
      if (started && previous_reset) begin
        shadow_session_reset : assume (session == '0);
        shadow_host_reset : assume (host == '0);
      end
    end
  end

endmodule
