// SRAM model shell over the reference model

module rlb_mbist_tb_sram
  import rlb_mbist_model_pkg::*;
#(
    parameter int MEM_INDEX = 0,
    parameter int DW = 32
) (
    rlb_mbist_tb_if bus,
    output logic [63:0] rdata
);
  localparam bit [63:0] OWN_BITS = (DW >= 64) ? '1 : ((64'd1 << DW) - 1);

  // Drive the read word of this cycle from the pins of this cycle
  // Bits above the memory's width carry random values, which the block must ignore.
  always @(negedge bus.clk) begin
    automatic bit [63:0] junk;
    automatic bit [63:0] word;
    junk = {$urandom, $urandom};
    if (bus.model_ready) begin
      word = 64'(mbm_dut_cycle(
          MEM_INDEX,
          bus.cycle,
          int'(bus.test_en[MEM_INDEX]),
          int'(bus.ce[MEM_INDEX]),
          int'(bus.we[MEM_INDEX]),
          int'(bus.addr[MEM_INDEX]),
          longint'(bus.wdata[MEM_INDEX]),
          int'(bus.row_en[MEM_INDEX]),
          int'(bus.row_addr[MEM_INDEX][0]),
          int'(bus.row_addr[MEM_INDEX][1]),
          int'(bus.io_en[MEM_INDEX]),
          int'(bus.io_index[MEM_INDEX][0]),
          int'(bus.io_index[MEM_INDEX][1])
      ));
      rdata <= (word & OWN_BITS) | (junk & ~OWN_BITS);
    end else begin
      rdata <= junk;
    end
  end
endmodule
