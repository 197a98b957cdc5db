// Session controller under proof, driven from free inputs

module rlb_ssn_formal_ctrl_unit
  import rlb_ssn_pkg::*;
#(
    parameter int BUS_WIDTH = 8,
    parameter int NUM_HOSTS = 2,
    parameter host_params_t HOST_IN_LANES = host_params_t'(16'h0302),
    parameter host_params_t HOST_OUT_LANES = host_params_t'(16'h0103),
    parameter int MAX_PACKET_BITS = 16,
    parameter int NETWORK_LATENCY = 9
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         apb_start,
    input logic                         apb_abort,
    input session_cfg_t                 session,
    input host_cfg_t                    host     [NUM_HOSTS],
    input logic         [NUM_HOSTS-1:0] finished,
    input logic         [NUM_HOSTS-1:0] host_fail,
    input logic         [NUM_HOSTS-1:0] capture
);

  logic ssn_active;
  logic done;
  logic pass;
  logic fail;
  logic initialized;

  rlb_ssn_cfg_if #(.NUM_HOSTS(NUM_HOSTS)) cfg_bus ();

  rlb_ssn_stat_if #(.NUM_HOSTS(NUM_HOSTS)) stat_bus ();

  rlb_ssn_ctl_if #(.NUM_HOSTS(NUM_HOSTS)) ctl_bus ();

  rlb_ssn_ctrl #(
      .BUS_WIDTH(BUS_WIDTH),
      .NUM_HOSTS(NUM_HOSTS),
      .HOST_IN_LANES(HOST_IN_LANES),
      .HOST_OUT_LANES(HOST_OUT_LANES),
      .MAX_PACKET_BITS(MAX_PACKET_BITS),
      .NETWORK_LATENCY(NETWORK_LATENCY)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ssn_active(ssn_active),
      .done(done),
      .pass(pass),
      .fail(fail),
      .cfg(cfg_bus.ctrl),
      .stat(stat_bus.ctrl),
      .ctl(ctl_bus.ctrl)
  );

  // Drive the interfaces from the free inputs
  assign cfg_bus.session = session;
  assign stat_bus.apb_start = apb_start;
  assign stat_bus.apb_abort = apb_abort;
  assign ctl_bus.capture = capture;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    assign cfg_bus.host[h] = host[h];
    always_comb begin
      stat_bus.host_result[h] = '0;
      stat_bus.host_result[h].finished = finished[h];
      stat_bus.host_result[h].fail = host_fail[h];
    end
  end

  // Hold the shadow as the register file does
  rlb_ssn_formal_shadow #(
      .NUM_HOSTS(NUM_HOSTS)
  ) u_shadow (
      .clk(clk),
      .rst_n(rst_n),
      .shadow_load(cfg_bus.shadow_load),
      .session(session),
      .host(host),
      .initialized(initialized)
  );

endmodule
