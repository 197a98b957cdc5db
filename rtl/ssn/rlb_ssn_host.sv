// Streaming-scan host

module rlb_ssn_host
  import rlb_ssn_pkg::*;
#(
    parameter int HOST_INDEX = 0,
    parameter int NUM_HOSTS = 2,
    parameter int BUS_WIDTH = 16,
    parameter int MAX_PACKET_BITS = 256,
    parameter int IN_LANES = 4,
    parameter int OUT_LANES = 4,
    parameter int IN_WIDTH = 4,
    parameter int OUT_WIDTH = 4
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
           rlb_ssn_cfg_if.host_side                    cfg,
           rlb_ssn_ctl_if.host_side                    ctl,
           rlb_ssn_bus_if.sink                         bus_in,
           rlb_ssn_bus_if.source                       bus_out,
           rlb_ssn_result_if.host_side                 result,
    output logic                       [ IN_WIDTH-1:0] chan_in,
    output logic                                       scan_en,
    output logic                                       shift_en,
    output logic                                       capture_en,
    input  logic                       [OUT_WIDTH-1:0] chan_out
);

  // Build checks
  if (HOST_INDEX < 0 || HOST_INDEX >= NUM_HOSTS) begin : g_bad_index
    $error("HOST_INDEX out of range");
  end
  if (IN_LANES > IN_WIDTH || OUT_LANES > OUT_WIDTH) begin : g_bad_width
    $error("IN_WIDTH or OUT_WIDTH below the host's lanes");
  end

  rlb_ssn_scan_if scan_bus ();

  // Bus side
  rlb_ssn_node #(
      .HOST_INDEX(HOST_INDEX),
      .BUS_WIDTH(BUS_WIDTH),
      .MAX_PACKET_BITS(MAX_PACKET_BITS),
      .IN_LANES(IN_LANES),
      .OUT_LANES(OUT_LANES)
  ) u_node (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .ctl(ctl),
      .bus_in(bus_in),
      .bus_out(bus_out),
      .scan(scan_bus.node)
  );

  // Core side
  rlb_ssn_scan #(
      .HOST_INDEX(HOST_INDEX),
      .IN_LANES  (IN_LANES),
      .OUT_LANES (OUT_LANES),
      .IN_WIDTH  (IN_WIDTH),
      .OUT_WIDTH (OUT_WIDTH)
  ) u_scan (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .ctl(ctl),
      .scan(scan_bus.scan),
      .result(result),
      .chan_in(chan_in),
      .scan_en(scan_en),
      .shift_en(shift_en),
      .capture_en(capture_en),
      .chan_out(chan_out)
  );

endmodule
