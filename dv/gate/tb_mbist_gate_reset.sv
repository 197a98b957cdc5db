// SRAM BIST gate-level reset from X

`timescale 1ns / 10ps

module tb_mbist_gate_reset;
  parameter int RESET_CYCLES = 4;
  parameter int CHECK_CYCLES = 64;

  // Register offsets
  `include "rlb_gate_mbist_regs.svh"

  // Fixed values and port widths of the synthesized build
  localparam logic [31:0] ID_VALUE = 32'h524C_4D42;
`ifdef RLB_GATE_MBIST_SOC
  localparam logic [31:0] BUILD_VALUE = 32'h1010_6204;
  localparam int NUM_MEMS = 4;
  localparam int ROW_WIDTH = 8;
  localparam int ADDR_WIDTH = 11;
  localparam int DATA_WIDTH = 64;
  localparam int IO_WIDTH = 6;
`else
  localparam logic [31:0] BUILD_VALUE = 32'h1010_5101;
  localparam int NUM_MEMS = 1;
  localparam int ROW_WIDTH = 6;
  localparam int ADDR_WIDTH = 8;
  localparam int DATA_WIDTH = 32;
  localparam int IO_WIDTH = 5;
`endif
  localparam int REPAIR_WIDTH = NUM_MEMS * 2 * (ROW_WIDTH + IO_WIDTH + 2);

  reg rst_n;
  reg repair_rst_n;
  reg sm_start;
  reg sm_abort;
  wire [NUM_MEMS-1:0] mem_test_en;
  wire [NUM_MEMS-1:0] mem_ce;
  wire [NUM_MEMS-1:0] mem_we;
  wire [NUM_MEMS*ADDR_WIDTH-1:0] mem_addr;
  wire [NUM_MEMS*DATA_WIDTH-1:0] mem_wdata;
  reg [NUM_MEMS*DATA_WIDTH-1:0] mem_rdata;
  wire [NUM_MEMS*2-1:0] repair_row_en;
  wire [NUM_MEMS*2*ROW_WIDTH-1:0] repair_row_addr;
  wire [NUM_MEMS*2-1:0] repair_io_en;
  wire [NUM_MEMS*2*IO_WIDTH-1:0] repair_io_index;
  wire bist_active;
  wire done;
  wire pass;
  wire fail;
  wire irq;

  wire [REPAIR_WIDTH-1:0] repair_outputs = {
    repair_row_en, repair_row_addr, repair_io_en, repair_io_index
  };

  integer errors;
  integer cycle;
  integer unknown_bits;
  integer memory;

  // APB signals and shared tasks
  `include "rlb_gate_apb_tasks.svh"
  `include "rlb_gate_check_tasks.svh"

  rlb_mbist_top u_dut (.*);

  task check_controls;
    begin
      check_common_known;
      check_known("bist_active", {255'd0, bist_active}, 1);
      check_known("mem_test_en", 256'(mem_test_en), NUM_MEMS);
      check_known("mem_ce", 256'(mem_ce), NUM_MEMS);
      check_known("mem_we", 256'(mem_we), NUM_MEMS);
    end
  endtask

  task check_repair_outputs;
    begin
      check_known("repair_row_en", 256'(repair_row_en), NUM_MEMS * 2);
      check_known("repair_row_addr", 256'(repair_row_addr), NUM_MEMS * 2 * ROW_WIDTH);
      check_known("repair_io_en", 256'(repair_io_en), NUM_MEMS * 2);
      check_known("repair_io_index", 256'(repair_io_index), NUM_MEMS * 2 * IO_WIDTH);
    end
  endtask

  // Check the outputs of an idle block, and the repair outputs once their registers are zero
  task check_idle(input apb_idle_cycle, input repair_zero);
    begin
      check_controls;
      check_common_idle(apb_idle_cycle);
      check_value("bist_active", bist_active, 0);
      check_value("mem_test_en", mem_test_en, 0);
      check_value("mem_ce", mem_ce, 0);
      check_value("mem_we", mem_we, 0);
      if (repair_zero) begin
        check_repair_outputs;
        check_value("repair outputs", repair_outputs, 0);
      end
    end
  endtask

  // Count unknown bits of the address and write data, which are defined only in access cycles
  task count_data_unknowns;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < NUM_MEMS * ADDR_WIDTH; bit_index = bit_index + 1) begin
        if (mem_addr[bit_index] !== 1'b0 && mem_addr[bit_index] !== 1'b1) begin
          unknown_bits = unknown_bits + 1;
        end
      end
      for (bit_index = 0; bit_index < NUM_MEMS * DATA_WIDTH; bit_index = bit_index + 1) begin
        if (mem_wdata[bit_index] !== 1'b0 && mem_wdata[bit_index] !== 1'b1) begin
          unknown_bits = unknown_bits + 1;
        end
      end
    end
  endtask

  // Run one APB access and compare its completion with the expected response
  task apb_access(input write, input [15:0] address, input [31:0] data, input [31:0] expected);
    begin
      apb_setup(write, address, data);
      next_cycle;
      penable = 1'b1;
      #4;
      check_idle(1'b0, 1'b1);
      check_value("pready", pready, 0);
      next_cycle;
      #4;
      check_idle(1'b0, 1'b1);
      check_known("prdata", 256'(prdata), 32);
      check_completion(write, address, expected, 1'b0);
      next_cycle;
      apb_idle;
    end
  endtask

  always #5 clk = ~clk;

  initial begin
    errors = 0;
    cycle = 0;
    unknown_bits = 0;
    clk = 1'b0;

    // Leave the idle APB fields and the read data undriven
    rst_n = 1'b0;
    repair_rst_n = 1'b0;
    apb_idle;
    sm_start  = 1'b0;
    sm_abort  = 1'b0;
    mem_rdata = 'x;
    $display("[0] netlist from X, rst_n and repair_rst_n low for %0d cycles", RESET_CYCLES);

    // Require unknown outputs before the first edge, or the run would not start from X
    #4;
    check_controls;
    check_repair_outputs;
    require_unknown_start("mbist_gate_reset_x");

    // Check the reset values from the cycle after each reset takes effect
    // The repair outputs follow the registers one cycle late, so they are
    // checked from cycle 2.
    next_cycle;
    while (cycle < RESET_CYCLES) begin
      #4;
      check_idle(1'b1, cycle >= 2);
      check_value("prdata", prdata, 0);
      next_cycle;
    end

    // Release both resets and read the log head in the first cycle after
    rst_n = 1'b1;
    repair_rst_n = 1'b1;
    $display("[%0d] rst_n and repair_rst_n high", cycle);
    apb_access(1'b0, LOG_HEAD0, 0, 0);
    apb_access(1'b0, STATUS, 0, 0);

    // Check each idle cycle late in its low phase
    $display("[%0d] checking %0d idle cycles", cycle, CHECK_CYCLES);
    repeat (CHECK_CYCLES) begin
      #4;
      check_idle(1'b1, 1'b1);
      count_data_unknowns;
      next_cycle;
    end

    // Read the status and the empty log's head
    $display("[%0d] reading the status, the empty log and the repair registers", cycle);
    apb_access(1'b0, ID, 0, ID_VALUE);
    apb_access(1'b0, BUILD, 0, BUILD_VALUE);
    apb_access(1'b0, STATUS, 0, 0);
    apb_access(1'b0, CFG_ERROR, 0, 0);
    apb_access(1'b0, IRQ_STATUS, 0, 0);
    apb_access(1'b0, LOG_HEAD0, 0, 0);
    apb_access(1'b0, LOG_HEAD1, 0, 0);
    apb_access(1'b0, LOG_MASK_LO, 0, 0);
    apb_access(1'b0, LOG_MASK_HI, 0, 0);
    apb_access(1'b0, LOG_COUNT, 0, 0);
    apb_access(1'b0, LOG_DROPPED, 0, 0);
    for (memory = 0; memory < NUM_MEMS; memory = memory + 1) begin
      apb_access(1'b0, MEM_STATUS0 + 16'(16 * memory), 0, 0);
      apb_access(1'b0, MEM_FAILS0 + 16'(16 * memory), 0, 0);
      apb_access(1'b0, REPAIR_ROW00 + 16'(16 * memory), 0, 0);
      apb_access(1'b0, REPAIR_ROW01 + 16'(16 * memory), 0, 0);
      apb_access(1'b0, REPAIR_IO0 + 16'(16 * memory), 0, 0);
    end

    // Pop the empty log, which must leave it empty
    $display("[%0d] popping the empty log", cycle);
    apb_access(1'b1, LOG_POP, 32'h1, 0);
    apb_access(1'b0, LOG_COUNT, 0, 0);
    apb_access(1'b0, LOG_HEAD0, 0, 0);
    apb_access(1'b0, LOG_HEAD1, 0, 0);
    apb_access(1'b0, LOG_MASK_LO, 0, 0);
    #4;
    check_idle(1'b1, 1'b1);

    if (unknown_bits != 0) begin
      $display("[%0d] note: %0d unknown mem_addr and mem_wdata bit-cycles outside access cycles",
               cycle, unknown_bits);
    end
    if (errors == 0) begin
      $display("[%0d] every control output known, the registers and the empty log read as reset",
               cycle);
      $display("TEST PASSED mbist_gate_reset_x");
    end else begin
      $display("TEST FAILED mbist_gate_reset_x: %0d errors", errors);
    end
    $finish;
  end
endmodule
