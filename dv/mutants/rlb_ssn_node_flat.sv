// Streaming-scan node with flat ports for equivalence proofs

module rlb_ssn_node_flat
  import rlb_ssn_pkg::*;
#(
    parameter int BUS_WIDTH = 8,
    parameter int MAX_PACKET_BITS = 64,
    parameter int IN_LANES = 2,
    parameter int OUT_LANES = 2
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // Shadow configuration
    input  session_cfg_t              session,
    input  host_cfg_t                 host,
    // Session control
    input  logic                      clear,
    input  logic                      start,
    input  logic                      abort_session,
    // Scan bus
    input  logic      [BUS_WIDTH-1:0] in_data,
    input  logic                      in_valid,
    input  logic                      in_marker,
    output logic      [BUS_WIDTH-1:0] out_data,
    output logic                      out_valid,
    output logic                      out_marker,
    // Scan unit side
    output logic                      slice_valid,
    output kind_e                     kind,
    output logic                      last_shift,
    output logic [MAX_SLICE_BITS-1:0] slice,
    input  logic      [MAX_LANES-1:0] out_bits,
    input  logic      [MAX_LANES-1:0] out_bits_prev
);

  // Force a reset in the first cycle
  // The initial value exists for the proof only. Outputs are compared from the
  // second cycle on, once every control flop of the unit has been reset.
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  rlb_ssn_cfg_if #(.NUM_HOSTS(1)) cfg_bus ();
  rlb_ssn_ctl_if #(.NUM_HOSTS(1)) ctl_bus ();
  rlb_ssn_bus_if #(.BUS_WIDTH(BUS_WIDTH)) link_in ();
  rlb_ssn_bus_if #(.BUS_WIDTH(BUS_WIDTH)) link_out ();
  rlb_ssn_scan_if scan_bus ();

  // Drive the unit inputs
  assign cfg_bus.session = session;
  assign cfg_bus.host[0] = host;
  assign cfg_bus.shadow_load = 1'b0;
  assign ctl_bus.clear = clear;
  assign ctl_bus.start = start;
  assign ctl_bus.abort_session = abort_session;
  assign ctl_bus.marker = 1'b0;
  assign ctl_bus.capture = '0;
  assign link_in.data = in_data;
  assign link_in.valid = in_valid;
  assign link_in.marker = in_marker;
  assign scan_bus.out_bits = out_bits;
  assign scan_bus.out_bits_prev = out_bits_prev;

  rlb_ssn_node #(
      .HOST_INDEX(0),
      .BUS_WIDTH(BUS_WIDTH),
      .MAX_PACKET_BITS(MAX_PACKET_BITS),
      .IN_LANES(IN_LANES),
      .OUT_LANES(OUT_LANES)
  ) u_unit (
      .clk    (clk),
      .rst_n  (rst_n && started),
      .cfg    (cfg_bus.host_side),
      .ctl    (ctl_bus.host_side),
      .bus_in (link_in.sink),
      .bus_out(link_out.source),
      .scan   (scan_bus.node)
  );

  // Show every unit output from the second cycle on
  assign out_data = started ? link_out.data : '0;
  assign out_valid = started && link_out.valid;
  assign out_marker = started && link_out.marker;
  assign slice_valid = started && scan_bus.slice_valid;
  assign kind = started ? scan_bus.kind : KIND_SHIFT;
  assign last_shift = started && scan_bus.last_shift;
  assign slice = started ? scan_bus.slice : '0;

endmodule
