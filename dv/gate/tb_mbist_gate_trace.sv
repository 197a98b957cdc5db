// SRAM BIST gate-level output trace

`timescale 1ns / 10ps

module tb_mbist_gate_trace;
  parameter int RESET_CYCLES = 4;
  parameter int SESSION_LIMIT = 30000;

  // Register offsets
  `include "rlb_gate_mbist_regs.svh"

  // Faults of the memory model: a bit stuck at 1 and a bit stuck at 0
  localparam logic [7:0] STUCK_ONE_WORD = 8'h25;
  localparam logic [31:0] STUCK_ONE_MASK = 32'h0000_0020;
  localparam logic [7:0] STUCK_ZERO_WORD = 8'hC3;
  localparam logic [31:0] STUCK_ZERO_MASK = 32'h0002_0000;

  reg                 rst_n;
  reg                 repair_rst_n;
  reg                 sm_start;
  reg                 sm_abort;
  wire    [      0:0] mem_test_en;
  wire    [      0:0] mem_ce;
  wire    [      0:0] mem_we;
  wire    [      7:0] mem_addr;
  wire    [     31:0] mem_wdata;
  reg     [     31:0] mem_rdata;
  wire    [      1:0] repair_row_en;
  wire    [     11:0] repair_row_addr;
  wire    [      1:0] repair_io_en;
  wire    [      9:0] repair_io_index;
  wire                bist_active;
  wire                done;
  wire                pass;
  wire                fail;
  wire                irq;

  reg     [     31:0] memory          [256];
  reg     [     31:0] spare_row       [  4];
  reg                 spare_io        [256];
  reg     [     31:0] read_value;
  integer             cycle;
  integer             trace;
  reg     [8*256-1:0] trace_name;

  // APB signals and tasks
  `include "rlb_gate_apb_tasks.svh"

  rlb_mbist_top u_dut (.*);

  // Spare row 0 replaces a whole row of four words, and spare IO 0 one bit of every word
  wire       row_spared = repair_row_en[0] && repair_row_addr[5:0] == mem_addr[7:2];
  wire [4:0] io_spared = repair_io_index[4:0];

  // Read one word with the faults forced and the repair applied
  function automatic [31:0] read_word(input [7:0] address);
    reg [31:0] word;
    begin
      word = memory[address];
      if (address == STUCK_ONE_WORD) word = word | STUCK_ONE_MASK;
      if (address == STUCK_ZERO_WORD) word = word & ~STUCK_ZERO_MASK;
      if (row_spared) word = spare_row[address[1:0]];
      if (repair_io_en[0]) word[io_spared] = spare_io[address];
      read_word = word;
    end
  endfunction

  // Store and read one word per cycle with read latency 1
  always @(posedge clk) begin
    if (mem_ce[0] && mem_we[0]) begin
      if (row_spared) spare_row[mem_addr[1:0]] <= mem_wdata;
      else memory[mem_addr] <= mem_wdata;
      if (repair_io_en[0]) spare_io[mem_addr] <= mem_wdata[io_spared];
    end
    if (mem_ce[0] && !mem_we[0]) mem_rdata <= read_word(mem_addr);
  end

  // Write every output late in each cycle, X and Z included
  always @(negedge clk) begin
    #4;
    $fdisplay(trace, "%0d %b %b %b %b %b %b %b %b %b %b %b %b %b %b %b %b %b %b %b", cycle, prdata,
              pready, pslverr, mem_test_en, mem_ce, mem_we, mem_addr, mem_wdata, repair_row_en,
              repair_row_addr, repair_io_en, repair_io_index, bist_active, done, pass, fail, irq,
              rst_n, repair_rst_n);
  end

  // Run one APB access and wait for its completion
  task apb_access(input write, input [15:0] address, input [31:0] data);
    begin
      apb_setup(write, address, data);
      next_cycle;
      penable = 1'b1;
      #4;
      while (pready !== 1'b1 && cycle < SESSION_LIMIT * 4) begin
        next_cycle;
        #4;
      end
      read_value = prdata;
      next_cycle;
      apb_idle;
    end
  endtask

  // Read one register and print it
  task apb_show(input [8*12-1:0] name, input [15:0] address);
    begin
      apb_access(1'b0, address, 0);
      $display("[%0d] %0s %h", cycle, name, read_value);
    end
  endtask

  // Wait for a session to start and end, or for the cycle limit
  task wait_session;
    integer start;
    begin
      start = cycle;
      while (bist_active !== 1'b1 && cycle - start < 16) next_cycle;
      while (bist_active !== 1'b0 && cycle - start < SESSION_LIMIT) next_cycle;
      repeat (4) next_cycle;
      $display("[%0d] session of %0d cycles: done %b pass %b fail %b", cycle, cycle - start, done,
               pass, fail);
    end
  endtask

  // Read the status, memory, repair and log registers
  task show_results;
    begin
      apb_show("STATUS", STATUS);
      apb_show("CFG_ERROR", CFG_ERROR);
      apb_show("IRQ_STATUS", IRQ_STATUS);
      apb_show("MEM_STATUS0", MEM_STATUS0);
      apb_show("MEM_FAILS0", MEM_FAILS0);
      apb_show("REPAIR_ROW00", REPAIR_ROW00);
      apb_show("REPAIR_ROW01", REPAIR_ROW01);
      apb_show("REPAIR_IO0", REPAIR_IO0);
      apb_show("LOG_COUNT", LOG_COUNT);
      apb_show("LOG_DROPPED", LOG_DROPPED);
      apb_show("LOG_HEAD0", LOG_HEAD0);
      apb_show("LOG_HEAD1", LOG_HEAD1);
      apb_show("LOG_MASK_LO", LOG_MASK_LO);
    end
  endtask

  always #5 clk = ~clk;

  initial begin
    if (!$value$plusargs("trace=%s", trace_name)) trace_name = "trace.txt";
    trace = $fopen(trace_name, "w");
    cycle = 0;
    clk = 1'b0;
    rst_n = 1'b0;
    repair_rst_n = 1'b0;
    apb_idle;
    sm_start  = 1'b0;
    sm_abort  = 1'b0;
    mem_rdata = 'x;
    $display("[0] netlist from X, both resets low for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) next_cycle;
    rst_n = 1'b1;
    repair_rst_n = 1'b1;

    // Run March C- with analysis, repair and retest on the solid background
    $display("[%0d] analysis session, solid background", cycle);
    apb_access(1'b1, IRQ_ENABLE, 32'hFFFF_FFFF);
    apb_access(1'b1, SESSION_CFG, 32'h0006_0101);
    apb_access(1'b1, BACKGROUND, 32'h0000_0001);
    apb_access(1'b1, CTRL, 32'h0000_0001);
    wait_session;
    show_results;

    // Pop the head of the log and clear the interrupts
    apb_access(1'b1, LOG_POP, 32'h1);
    apb_access(1'b1, IRQ_STATUS, 32'hFFFF_FFFF);
    apb_show("LOG_COUNT", LOG_COUNT);

    // Run a go/no-go session with the repair applied, started by the safety manager
    $display("[%0d] go/no-go session, checkerboard and bit-index 0", cycle);
    apb_access(1'b1, SESSION_CFG, 32'h0006_0001);
    apb_access(1'b1, BACKGROUND, 32'h0000_0102);
    sm_start = 1'b1;
    next_cycle;
    sm_start = 1'b0;
    wait_session;
    show_results;

    // Abort a session in its first pass, then reset the block in the next one
    $display("[%0d] session aborted after 300 cycles", cycle);
    apb_access(1'b1, SESSION_CFG, 32'h0006_0101);
    apb_access(1'b1, CTRL, 32'h0000_0001);
    repeat (300) next_cycle;
    sm_abort = 1'b1;
    next_cycle;
    sm_abort = 1'b0;
    wait_session;
    show_results;
    $display("[%0d] reset after 500 cycles of a session", cycle);
    apb_access(1'b1, CTRL, 32'h0000_0001);
    repeat (500) next_cycle;
    rst_n = 1'b0;
    repeat (2) next_cycle;
    rst_n = 1'b1;
    repeat (20) next_cycle;
    show_results;

    $display("[%0d] trace written to %0s", cycle, trace_name);
    $display("TRACE DONE");
    $fclose(trace);
    $finish;
  end
endmodule
