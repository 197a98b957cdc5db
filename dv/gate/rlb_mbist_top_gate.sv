// Gate-level stand-in for rlb_mbist_top

// The testbench instantiates rlb_mbist_top with the build's parameters. The
// netlist has none, so this wrapper takes them, checks them against the
// synthesized build and connects the ports by name. RLB_GATE_MBIST_SOC selects
// the SoC build, and the small build is the default. The port widths are given
// here because Icarus cannot read the block's package.
module rlb_mbist_top #(
`ifdef RLB_GATE_MBIST_SOC
    parameter int NUM_MEMS = 4,
    parameter logic [127:0] MEM_ROWS = 128'h0040_0100_0080_0100,
    parameter logic [127:0] MEM_COL_MUX = 128'h0001_0008_0004_0004,
    parameter logic [127:0] MEM_DATA_WIDTH = 128'h0010_0027_0040_0020,
    parameter logic [127:0] MEM_SPARE_ROWS = 128'h0001_0002_0002_0002,
    parameter logic [127:0] MEM_SPARE_IOS = 128'h0000_0001_0002_0002,
    parameter logic [127:0] MEM_READ_LATENCY = 128'h0001_0001_0002_0001,
    parameter int ROW_WIDTH = 8,
    parameter int ADDR_WIDTH = 11,
    parameter int DATA_WIDTH = 64,
    parameter int IO_WIDTH = 6
`else
    parameter int NUM_MEMS = 1,
    parameter logic [127:0] MEM_ROWS = 128'd64,
    parameter logic [127:0] MEM_COL_MUX = 128'd4,
    parameter logic [127:0] MEM_DATA_WIDTH = 128'd32,
    parameter logic [127:0] MEM_SPARE_ROWS = 128'd1,
    parameter logic [127:0] MEM_SPARE_IOS = 128'd1,
    parameter logic [127:0] MEM_READ_LATENCY = 128'd1,
    parameter int ROW_WIDTH = 6,
    parameter int ADDR_WIDTH = 8,
    parameter int DATA_WIDTH = 32,
    parameter int IO_WIDTH = 5
`endif
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            repair_rst_n,
    input  logic [                    15:0] paddr,
    input  logic                            psel,
    input  logic                            penable,
    input  logic                            pwrite,
    input  logic [                    31:0] pwdata,
    input  logic [                     3:0] pstrb,
    input  logic [                     2:0] pprot,
    output logic [                    31:0] prdata,
    output logic                            pready,
    output logic                            pslverr,
    input  logic                            sm_start,
    input  logic                            sm_abort,
    output logic [            NUM_MEMS-1:0] mem_test_en,
    output logic [            NUM_MEMS-1:0] mem_ce,
    output logic [            NUM_MEMS-1:0] mem_we,
    output logic [ NUM_MEMS*ADDR_WIDTH-1:0] mem_addr,
    output logic [ NUM_MEMS*DATA_WIDTH-1:0] mem_wdata,
    input  logic [ NUM_MEMS*DATA_WIDTH-1:0] mem_rdata,
    output logic [          NUM_MEMS*2-1:0] repair_row_en,
    output logic [NUM_MEMS*2*ROW_WIDTH-1:0] repair_row_addr,
    output logic [          NUM_MEMS*2-1:0] repair_io_en,
    output logic [ NUM_MEMS*2*IO_WIDTH-1:0] repair_io_index,
    output logic                            bist_active,
    output logic                            done,
    output logic                            pass,
    output logic                            fail,
    output logic                            irq
);

  // Refuse any build but the synthesized one
`ifdef RLB_GATE_MBIST_SOC
  if (NUM_MEMS != 4 || MEM_ROWS != 128'h0040_0100_0080_0100 ||
      MEM_COL_MUX != 128'h0001_0008_0004_0004 || MEM_DATA_WIDTH != 128'h0010_0027_0040_0020 ||
      MEM_SPARE_ROWS != 128'h0001_0002_0002_0002 || MEM_SPARE_IOS != 128'h0000_0001_0002_0002 ||
      MEM_READ_LATENCY != 128'h0001_0001_0002_0001) begin : g_bad_build
    $error("the gate-level netlist is the SoC SRAM BIST build");
  end
`else
  if (NUM_MEMS != 1 || MEM_ROWS != 128'd64 || MEM_COL_MUX != 128'd4 ||
      MEM_DATA_WIDTH != 128'd32 || MEM_SPARE_ROWS != 128'd1 || MEM_SPARE_IOS != 128'd1 ||
      MEM_READ_LATENCY != 128'd1) begin : g_bad_build
    $error("the gate-level netlist is the small SRAM BIST build");
  end
`endif

  rlb_mbist_gate_netlist u_netlist (
      .clk(clk),
      .rst_n(rst_n),
      .repair_rst_n(repair_rst_n),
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
      .sm_start(sm_start),
      .sm_abort(sm_abort),
      .mem_test_en(mem_test_en),
      .mem_ce(mem_ce),
      .mem_we(mem_we),
      .mem_addr(mem_addr),
      .mem_wdata(mem_wdata),
      .mem_rdata(mem_rdata),
      .repair_row_en(repair_row_en),
      .repair_row_addr(repair_row_addr),
      .repair_io_en(repair_io_en),
      .repair_io_index(repair_io_index),
      .bist_active(bist_active),
      .done(done),
      .pass(pass),
      .fail(fail),
      .irq(irq)
  );
endmodule
