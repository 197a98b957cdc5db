// Scan unit under proof, driven from free inputs

module rlb_ssn_formal_scan_unit
  import rlb_ssn_pkg::*;
#(
    parameter int IN_LANES  = 2,
    parameter int OUT_LANES = 2
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  session_cfg_t                      session,
    input  host_cfg_t                         host,
    input  logic                              clear,
    input  logic                              start,
    input  logic                              abort,
    input  logic                              slice_valid,
    input  kind_e                             kind,
    input  logic                              last_shift,
    input  logic         [MAX_SLICE_BITS-1:0] slice,
    input  logic         [     OUT_LANES-1:0] chan_out,
    output logic         [      IN_LANES-1:0] chan_in,
    output logic                              scan_en,
    output logic                              shift_en,
    output logic                              capture_en,
    output host_result_t                      result
);

  rlb_ssn_cfg_if #(.NUM_HOSTS(1)) cfg_bus ();

  rlb_ssn_ctl_if #(.NUM_HOSTS(1)) ctl_bus ();

  rlb_ssn_scan_if scan_bus ();

  rlb_ssn_result_if result_bus ();

  rlb_ssn_scan #(
      .HOST_INDEX(0),
      .IN_LANES  (IN_LANES),
      .OUT_LANES (OUT_LANES),
      .IN_WIDTH  (IN_LANES),
      .OUT_WIDTH (OUT_LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_bus.host_side),
      .ctl(ctl_bus.host_side),
      .scan(scan_bus.scan),
      .result(result_bus.host_side),
      .chan_in(chan_in),
      .scan_en(scan_en),
      .shift_en(shift_en),
      .capture_en(capture_en),
      .chan_out(chan_out)
  );

  // Drive the interfaces from the free inputs
  assign cfg_bus.session = session;
  assign cfg_bus.host[0] = host;
  assign cfg_bus.shadow_load = clear;

  assign ctl_bus.clear = clear;
  assign ctl_bus.start = start;
  assign ctl_bus.abort_session = abort;
  assign ctl_bus.marker = 1'b0;
  assign ctl_bus.capture = result_bus.capture;

  assign scan_bus.slice_valid = slice_valid;
  assign scan_bus.kind = kind;
  assign scan_bus.last_shift = last_shift;
  assign scan_bus.slice = slice;

  assign result = result_bus.result;

endmodule
