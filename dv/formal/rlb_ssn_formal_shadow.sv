// Shadow configuration assumptions for the controller proofs

module rlb_ssn_formal_shadow
  import rlb_ssn_pkg::*;
#(
    parameter int NUM_HOSTS = 2
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         shadow_load,
    input  session_cfg_t session,
    input  host_cfg_t    host       [NUM_HOSTS],
    output logic         initialized
);

  // Start from reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb if (!started) assume (!rst_n);

  assign initialized = started;

  // Load the shadow as the register file does, at the end of shadow_load
  logic         previous_reset;
  logic         previous_load;
  session_cfg_t previous_session;
  host_cfg_t    previous_host    [NUM_HOSTS];

  always_ff @(posedge clk) begin
    previous_reset <= !rst_n;
    previous_load <= shadow_load;
    previous_session <= session;
    previous_host <= host;
  end

  always_comb begin
    if (started && !previous_reset && !previous_load) begin
      shadow_session_stable : assume (session == previous_session);
      shadow_host_stable : assume (host == previous_host);
    end
  end

endmodule
