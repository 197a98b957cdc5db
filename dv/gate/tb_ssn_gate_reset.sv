// Streaming-scan gate-level reset from X

`timescale 1ns / 10ps

module tb_ssn_gate_reset;
  parameter int RESET_CYCLES = 4;
  parameter int CHECK_CYCLES = 64;
  parameter int SEED = 1;

  // Register offsets
  localparam logic [15:0] ID = 16'h000;
  localparam logic [15:0] BUILD = 16'h004;
  localparam logic [15:0] LATENCY = 16'h008;
  localparam logic [15:0] STATUS = 16'h024;
  localparam logic [15:0] CFG_ERROR = 16'h028;
  localparam logic [15:0] PROGRESS = 16'h02C;
  localparam logic [15:0] IRQ_STATUS = 16'h030;
  localparam logic [15:0] IRQ_ENABLE = 16'h034;
  localparam logic [15:0] PACKET_BITS = 16'h040;
  localparam logic [15:0] SHIFT_LENGTH = 16'h044;
  localparam logic [15:0] CAPTURE_PACKETS = 16'h048;
  localparam logic [15:0] PATTERNS = 16'h04C;
  localparam logic [15:0] CAPTURE = 16'h050;
  localparam logic [15:0] HOST_CFG0 = 16'h100;
  localparam logic [15:0] HOST_OFFSET0 = 16'h104;
  localparam logic [15:0] HOST_BUILD0 = 16'h108;
  localparam logic [15:0] HOST_RESERVED0 = 16'h10C;
  localparam logic [15:0] HOST_STATUS0 = 16'h200;
  localparam logic [15:0] FAIL_COUNT0 = 16'h204;
  localparam logic [15:0] FIRST_PATTERN0 = 16'h208;
  localparam logic [15:0] FIRST_SHIFT0 = 16'h20C;
  localparam logic [15:0] FIRST_MASK0 = 16'h210;

  // Fixed values and port widths of the synthesized build
  localparam logic [31:0] ID_VALUE = 32'h524C_5353;
`ifdef RLB_GATE_SSN_SOC
  localparam int BUS_WIDTH = 32;
  localparam int NUM_HOSTS = 4;
  localparam int IN_WIDTH = 16;
  localparam int OUT_WIDTH = 16;
  localparam int NETWORK_LATENCY = 19;
  localparam logic [31:0] BUILD_VALUE = 32'h0400_0420;
  localparam logic [127:0] HOST_BUILD_VALUES = {32'h0000_0404, 32'h0001_0808, 32'h0000_1010,
                                                32'h0001_1010};
`else
  localparam int BUS_WIDTH = 16;
  localparam int NUM_HOSTS = 2;
  localparam int IN_WIDTH = 4;
  localparam int OUT_WIDTH = 4;
  localparam int NETWORK_LATENCY = 9;
  localparam logic [31:0] BUILD_VALUE = 32'h0100_0210;
  localparam logic [127:0] HOST_BUILD_VALUES = {64'd0, 32'h0000_0404, 32'h0000_0404};
`endif
  localparam int WORD_CYCLES = 4 * NETWORK_LATENCY;
  localparam int HISTORY = 1024;

  reg rst_n;
  reg [BUS_WIDTH-1:0] ssn_in_data;
  reg ssn_in_valid;
  wire [BUS_WIDTH-1:0] ssn_out_data;
  wire ssn_out_valid;
  wire [NUM_HOSTS*IN_WIDTH-1:0] chan_in;
  wire [NUM_HOSTS-1:0] scan_en;
  wire [NUM_HOSTS-1:0] shift_en;
  wire [NUM_HOSTS-1:0] capture_en;
  reg [NUM_HOSTS*OUT_WIDTH-1:0] chan_out;
  wire ssn_active;
  wire done;
  wire pass;
  wire fail;
  wire irq;

  reg sent_valid[HISTORY];
  reg [BUS_WIDTH-1:0] sent_data[HISTORY];

  integer errors;
  integer cycle;
  integer unknown_bits;
  integer words_seen;
  integer host;
  integer random_state;

  // APB signals and shared tasks
  `include "rlb_gate_apb_tasks.svh"
  `include "rlb_gate_check_tasks.svh"

  rlb_ssn_top u_dut (.*);

  task check_controls;
    begin
      check_known("ssn_out_valid", {255'd0, ssn_out_valid}, 1);
      check_known("ssn_active", {255'd0, ssn_active}, 1);
      check_common_known;
      check_known("scan_en", 256'(scan_en), NUM_HOSTS);
      check_known("shift_en", 256'(shift_en), NUM_HOSTS);
      check_known("capture_en", 256'(capture_en), NUM_HOSTS);
      check_known("chan_in", 256'(chan_in), NUM_HOSTS * IN_WIDTH);
    end
  endtask

  // Check the outputs of an idle block, the bus valid included unless words are in flight
  task check_idle(input apb_idle_cycle, input bus_idle);
    begin
      check_controls;
      check_common_idle(apb_idle_cycle);
      check_value("ssn_active", ssn_active, 0);
      check_value("scan_en", scan_en, 0);
      check_value("shift_en", shift_en, 0);
      check_value("capture_en", capture_en, 0);
      check_value("chan_in", chan_in, 0);
      if (bus_idle) check_value("ssn_out_valid", ssn_out_valid, 0);
    end
  endtask

  // Count unknown bits of the bus output, which is defined only while valid is high
  task count_data_unknowns;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < BUS_WIDTH; bit_index = bit_index + 1) begin
        if (ssn_out_data[bit_index] !== 1'b0 && ssn_out_data[bit_index] !== 1'b1) begin
          unknown_bits = unknown_bits + 1;
        end
      end
    end
  endtask

  // Run one APB access and compare its completion with the expected response
  task apb_access(input write, input [15:0] address, input [31:0] data, input [31:0] expected,
                  input error);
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
      if (!error) check_known("prdata", 256'(prdata), 32);
      check_completion(write, address, expected, error);
      next_cycle;
      apb_idle;
    end
  endtask

  task read_reset_value(input [15:0] address, input [31:0] expected);
    apb_access(1'b0, address, 0, expected, 1'b0);
  endtask

  always #5 clk = ~clk;

  initial begin
    errors = 0;
    cycle = 0;
    unknown_bits = 0;
    words_seen = 0;
    random_state = SEED;
    clk = 1'b0;

    // Offer a word in every reset cycle, with the data and the core outputs unknown
    rst_n = 1'b0;
    apb_idle;
    ssn_in_valid = 1'b1;
    ssn_in_data = 'x;
    chan_out = 'x;
    $display("[0] netlist from X, rst_n low for %0d cycles, ssn_in_valid high", RESET_CYCLES);

    // Require unknown outputs before the first edge, or the run would not start from X
    #4;
    check_controls;
    require_unknown_start("ssn_gate_reset_x");

    // Check the reset values from the cycle after the reset takes effect
    next_cycle;
    while (cycle < RESET_CYCLES) begin
      #4;
      check_idle(1'b1, 1'b1);
      check_value("prdata", prdata, 0);
      next_cycle;
    end

    // Release the reset and read the status in the first cycle after
    rst_n = 1'b1;
    ssn_in_valid = 1'b0;
    $display("[%0d] rst_n high, ssn_in_valid low", cycle);
    read_reset_value(STATUS, 0);
    read_reset_value(IRQ_ENABLE, 0);

    // Check each idle cycle late in its low phase
    $display("[%0d] checking %0d idle cycles", cycle, CHECK_CYCLES);
    repeat (CHECK_CYCLES) begin
      #4;
      check_idle(1'b1, 1'b1);
      count_data_unknowns;
      next_cycle;
    end

    // Read every register at its reset value
    $display("[%0d] reading the build, status, configuration and result registers", cycle);
    read_reset_value(ID, ID_VALUE);
    read_reset_value(BUILD, BUILD_VALUE);
    read_reset_value(LATENCY, NETWORK_LATENCY);
    read_reset_value(STATUS, 0);
    read_reset_value(CFG_ERROR, 0);
    read_reset_value(PROGRESS, 0);
    read_reset_value(IRQ_STATUS, 0);
    read_reset_value(PACKET_BITS, 0);
    read_reset_value(SHIFT_LENGTH, 0);
    read_reset_value(CAPTURE_PACKETS, 0);
    read_reset_value(PATTERNS, 0);
    read_reset_value(CAPTURE, 0);
    for (host = 0; host < NUM_HOSTS; host = host + 1) begin
      read_reset_value(HOST_CFG0 + 16'(16 * host), 0);
      read_reset_value(HOST_OFFSET0 + 16'(16 * host), 0);
      read_reset_value(HOST_BUILD0 + 16'(16 * host), HOST_BUILD_VALUES[32*host+:32]);
      read_reset_value(HOST_RESERVED0 + 16'(16 * host), 0);
      read_reset_value(HOST_STATUS0 + 16'(32 * host), 0);
      read_reset_value(FAIL_COUNT0 + 16'(32 * host), 0);
      read_reset_value(FIRST_PATTERN0 + 16'(32 * host), 0);
      read_reset_value(FIRST_SHIFT0 + 16'(32 * host), 0);
      read_reset_value(FIRST_MASK0 + 16'(32 * host), 0);
    end

    // Refuse a host register beyond the build, then enable every interrupt
    $display("[%0d] reading a host beyond the build, writing IRQ_ENABLE", cycle);
    apb_access(1'b0, HOST_CFG0 + 16'(16 * NUM_HOSTS), 0, 0, 1'b1);
    apb_access(1'b1, IRQ_ENABLE, 32'h1F, 0, 1'b0);
    read_reset_value(IRQ_ENABLE, 32'h1F);

    // Send random words with gaps, which an idle network must pass unchanged
    $display("[%0d] sending %0d cycles of words through the idle network", cycle, WORD_CYCLES);
    for (integer index = 0; index < HISTORY; index = index + 1) sent_valid[index] = 1'b0;
    for (integer index = 0; index < WORD_CYCLES + NETWORK_LATENCY + 4; index = index + 1) begin
      ssn_in_valid = index < WORD_CYCLES && ($random(random_state) & 3) != 0;
      ssn_in_data = ssn_in_valid ? BUS_WIDTH'($random(random_state)) : 'x;
      sent_valid[cycle%HISTORY] = ssn_in_valid;
      sent_data[cycle%HISTORY] = ssn_in_data;
      #4;
      check_idle(1'b1, 1'b0);
      check_value("ssn_out_valid", ssn_out_valid, sent_valid[(cycle-NETWORK_LATENCY)%HISTORY]);
      if (ssn_out_valid === 1'b1) begin
        check_value("ssn_out_data", ssn_out_data, sent_data[(cycle-NETWORK_LATENCY)%HISTORY]);
        words_seen = words_seen + 1;
      end
      next_cycle;
    end
    #4;
    check_idle(1'b1, 1'b1);

    if (unknown_bits != 0) begin
      $display("[%0d] note: %0d unknown ssn_out_data bit-cycles while ssn_out_valid is low",
               cycle, unknown_bits);
    end
    if (errors == 0) begin
      $display("[%0d] every control output known, the registers read as reset, %0d words passed",
               cycle, words_seen);
      $display("TEST PASSED ssn_gate_reset_x");
    end else begin
      $display("TEST FAILED ssn_gate_reset_x: %0d errors", errors);
    end
    $finish;
  end
endmodule
