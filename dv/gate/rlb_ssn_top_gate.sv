// Gate-level stand-in for rlb_ssn_top

// The testbench instantiates rlb_ssn_top with the build's parameters. The
// netlist has none, so this wrapper takes them, checks them against the
// synthesized build and connects the ports by name. RLB_GATE_SSN_SOC selects
// the SoC build, and the small build is the default. The port widths are given
// here because Icarus cannot read the block's package.
module rlb_ssn_top #(
`ifdef RLB_GATE_SSN_SOC
    parameter int BUS_WIDTH = 32,
    parameter int NUM_HOSTS = 4,
    parameter logic [127:0] HOST_IN_LANES = 128'h0408_1010,
    parameter logic [127:0] HOST_OUT_LANES = 128'h0408_1010,
    parameter logic [127:0] HOP_STAGES = 128'h0001_0001,
    parameter int MAX_PACKET_BITS = 1024,
    localparam int IN_WIDTH = 16,
    localparam int OUT_WIDTH = 16
`else
    parameter int BUS_WIDTH = 16,
    parameter int NUM_HOSTS = 2,
    parameter logic [127:0] HOST_IN_LANES = 128'h0404,
    parameter logic [127:0] HOST_OUT_LANES = 128'h0404,
    parameter logic [127:0] HOP_STAGES = 128'h0000,
    parameter int MAX_PACKET_BITS = 256,
    localparam int IN_WIDTH = 4,
    localparam int OUT_WIDTH = 4
`endif
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic [                   15:0] paddr,
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic [                   31:0] pwdata,
    input  logic [                    3:0] pstrb,
    input  logic [                    2:0] pprot,
    output logic [                   31:0] prdata,
    output logic                           pready,
    output logic                           pslverr,
    input  logic [          BUS_WIDTH-1:0] ssn_in_data,
    input  logic                           ssn_in_valid,
    output logic [          BUS_WIDTH-1:0] ssn_out_data,
    output logic                           ssn_out_valid,
    output logic [ NUM_HOSTS*IN_WIDTH-1:0] chan_in,
    output logic [          NUM_HOSTS-1:0] scan_en,
    output logic [          NUM_HOSTS-1:0] shift_en,
    output logic [          NUM_HOSTS-1:0] capture_en,
    input  logic [NUM_HOSTS*OUT_WIDTH-1:0] chan_out,
    output logic                           ssn_active,
    output logic                           done,
    output logic                           pass,
    output logic                           fail,
    output logic                           irq
);

  // Refuse any build but the synthesized one
`ifdef RLB_GATE_SSN_SOC
  if (BUS_WIDTH != 32 || NUM_HOSTS != 4 || HOST_IN_LANES != 128'h0408_1010 ||
      HOST_OUT_LANES != 128'h0408_1010 || HOP_STAGES != 128'h0001_0001 ||
      MAX_PACKET_BITS != 1024) begin : g_bad_build
    $error("the gate-level netlist is the SoC streaming-scan build");
  end
`else
  if (BUS_WIDTH != 16 || NUM_HOSTS != 2 || HOST_IN_LANES != 128'h0404 ||
      HOST_OUT_LANES != 128'h0404 || HOP_STAGES != 128'h0000 ||
      MAX_PACKET_BITS != 256) begin : g_bad_build
    $error("the gate-level netlist is the small streaming-scan build");
  end
`endif

  rlb_ssn_gate_netlist u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .ssn_in_data(ssn_in_data),
      .ssn_in_valid(ssn_in_valid),
      .ssn_out_data(ssn_out_data),
      .ssn_out_valid(ssn_out_valid),
      .chan_in(chan_in),
      .scan_en(scan_en),
      .shift_en(shift_en),
      .capture_en(capture_en),
      .chan_out(chan_out),
      .ssn_active(ssn_active),
      .done(done),
      .pass(pass),
      .fail(fail),
      .irq(irq)
  );
endmodule
