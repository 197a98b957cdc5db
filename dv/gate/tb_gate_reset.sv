// Gate-level reset from X

`timescale 1ns / 10ps

module tb_gate_reset;
`ifdef RLB_GATE_LARGE_256
  localparam int NUM_CHAINS = 256;
  localparam int MAX_CHAIN_LENGTH = 256;
  localparam int NUM_CHANNELS = 16;
  localparam int PRPG_WIDTH = 64;
  localparam int MISR_WIDTH = 64;
  localparam int NUM_GROUPS = 32;
`else
  localparam int NUM_CHAINS = 64;
  localparam int MAX_CHAIN_LENGTH = 512;
  localparam int NUM_CHANNELS = 4;
  localparam int PRPG_WIDTH = 32;
  localparam int MISR_WIDTH = 32;
  localparam int NUM_GROUPS = 8;
`endif
  localparam int NUM_DOMAINS = 8;

  // The reset takes effect at the end of its first low cycle, so one cycle is enough
  parameter int RESET_CYCLES = 1;
  parameter int CHECK_CYCLES = 64;

  reg                        rst_n;
  reg                        sm_start;
  reg                        sm_abort;
  reg     [NUM_CHANNELS-1:0] chan_in;
  wire    [NUM_CHANNELS-1:0] chan_out;
  wire    [  NUM_CHAINS-1:0] chain_si;
  reg     [  NUM_CHAINS-1:0] chain_so;
  wire    [ NUM_DOMAINS-1:0] scan_en;
  wire    [ NUM_DOMAINS-1:0] cut_clk_en;
  wire                       bist_active;
  wire                       done;
  wire                       pass;
  wire                       fail;
  wire                       irq;

  integer                    errors;
  integer                    cycle;

  // APB signals and shared tasks
  `include "rlb_gate_apb_tasks.svh"
  `include "rlb_gate_check_tasks.svh"

  rlb_top #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_CHAIN_LENGTH(MAX_CHAIN_LENGTH),
      .LONGEST_CHAIN(MAX_CHAIN_LENGTH),
      .NUM_CHANNELS(NUM_CHANNELS),
      .PRPG_WIDTH(PRPG_WIDTH),
      .MISR_WIDTH(MISR_WIDTH),
      .NUM_GROUPS(NUM_GROUPS)
  ) u_dut (
      .*
  );

  task check_outputs;
    begin
      check_known("scan_en", 256'(scan_en), NUM_DOMAINS);
      check_known("cut_clk_en", 256'(cut_clk_en), NUM_DOMAINS);
      check_known("bist_active", {255'd0, bist_active}, 1);
      check_common_known;
      check_known("chan_out", 256'(chan_out), NUM_CHANNELS);
    end
  endtask

  // Read one register through APB and compare the completion with its reset value
  task apb_read(input [15:0] address, input [31:0] expected);
    begin
      apb_setup(1'b0, address, 32'h0);
      next_cycle;
      penable = 1'b1;
      next_cycle;
      #4;
      check_outputs;
      check_completion(1'b0, address, expected, 1'b0);
      next_cycle;
      apb_idle;
    end
  endtask

  always #5 clk = ~clk;

  initial begin
    errors = 0;
    cycle = 0;
    clk = 1'b0;

    // Leave the idle APB fields, the channels and the chains undriven
    rst_n = (RESET_CYCLES == 0);
    apb_idle;
    sm_start = 1'b0;
    sm_abort = 1'b0;
    chan_in  = 'x;
    chain_so = 'x;
    $display("[0] netlist from X, rst_n low for %0d cycle(s)", RESET_CYCLES);

    // Require unknown outputs before the first edge, or the run would not start from X
    #4;
    check_outputs;
    require_unknown_start("gate_reset_x");

    // Hold reset, then release it in the low phase
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      cycle = cycle + 1;
    end
    if (RESET_CYCLES > 0) @(negedge clk);
    rst_n = 1'b1;
    $display("[%0d] rst_n high, checking %0d cycles", cycle, CHECK_CYCLES);

    // Check each cycle late in its low phase
    repeat (CHECK_CYCLES) begin
      #4;
      check_outputs;
      next_cycle;
    end

    if (errors == 0) begin
      $display("[%0d] every control output known, prdata %h, chain_si %h", cycle, prdata, chain_si);
    end

    // Read the ID and STATUS registers after the idle cycles
    apb_read(16'h000, 32'h524C_4231);
    apb_read(16'h024, 32'h0000_0000);
    #4;
    check_outputs;

    if (errors == 0) begin
      $display("[%0d] ID and STATUS read their reset values", cycle);
      $display("TEST PASSED gate_reset_x");
    end else begin
      $display("TEST FAILED gate_reset_x: %0d errors", errors);
    end
    $finish;
  end
endmodule
