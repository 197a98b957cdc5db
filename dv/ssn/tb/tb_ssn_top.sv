// Streaming-scan network top-level testbench

module tb_ssn_top
  import rlb_ssn_pkg::*;
#(
    parameter int BUS_WIDTH = 16,
    parameter int NUM_HOSTS = 2,
    parameter host_params_t HOST_IN_LANES = host_params_t'(16'h0404),
    parameter host_params_t HOST_OUT_LANES = host_params_t'(16'h0404),
    parameter host_params_t HOP_STAGES = host_params_t'(0),
    parameter int MAX_PACKET_BITS = 256
);
  localparam int IN_WIDTH = max_lane(HOST_IN_LANES, NUM_HOSTS);
  localparam int OUT_WIDTH = max_lane(HOST_OUT_LANES, NUM_HOSTS);

  rlb_ssn_tb_if bus ();

  logic [NUM_HOSTS*IN_WIDTH-1:0] chan_in;
  logic [NUM_HOSTS*OUT_WIDTH-1:0] chan_out;
  logic [BUS_WIDTH-1:0] out_data;

  // Clock and cycle count, reset low from time zero
  initial begin
    bus.clk = 1'b0;
    bus.cycle = 0;
    bus.rst_n = 1'b0;
    forever #5 bus.clk = ~bus.clk;
  end

  always @(posedge bus.clk) bus.cycle <= bus.cycle + 1;

  // Block under test
  rlb_ssn_top #(
      .BUS_WIDTH(BUS_WIDTH),
      .NUM_HOSTS(NUM_HOSTS),
      .HOST_IN_LANES(HOST_IN_LANES),
      .HOST_OUT_LANES(HOST_OUT_LANES),
      .HOP_STAGES(HOP_STAGES),
      .MAX_PACKET_BITS(MAX_PACKET_BITS)
  ) u_dut (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .paddr(bus.paddr),
      .psel(bus.psel),
      .penable(bus.penable),
      .pwrite(bus.pwrite),
      .pwdata(bus.pwdata),
      .pstrb(bus.pstrb),
      .pprot(bus.pprot),
      .prdata(bus.prdata),
      .pready(bus.pready),
      .pslverr(bus.pslverr),
      .ssn_in_data(bus.in_data[BUS_WIDTH-1:0]),
      .ssn_in_valid(bus.in_valid),
      .ssn_out_data(out_data),
      .ssn_out_valid(bus.out_valid),
      .chan_in(chan_in),
      .scan_en(bus.scan_en[NUM_HOSTS-1:0]),
      .shift_en(bus.shift_en[NUM_HOSTS-1:0]),
      .capture_en(bus.capture_en[NUM_HOSTS-1:0]),
      .chan_out(chan_out),
      .ssn_active(bus.active),
      .done(bus.done),
      .pass(bus.pass),
      .fail(bus.fail),
      .irq(bus.irq)
  );

  // Spread the flat vectors into the bundle, whole groups so that stray high bits show
  always_comb begin
    bus.out_data = '0;
    bus.out_data[BUS_WIDTH-1:0] = out_data;
    bus.chan_in = '0;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      bus.chan_in[h] = 32'(chan_in[h*IN_WIDTH+:IN_WIDTH]);
    end
  end

  // Unused host bits of the bundle stay low
  if (NUM_HOSTS < bus.WIDEST_HOSTS) begin : g_idle_hosts
    assign bus.scan_en[bus.WIDEST_HOSTS-1:NUM_HOSTS] = '0;
    assign bus.shift_en[bus.WIDEST_HOSTS-1:NUM_HOSTS] = '0;
    assign bus.capture_en[bus.WIDEST_HOSTS-1:NUM_HOSTS] = '0;
  end

  // Gather the core outputs that the testbench drives into the bundle
  always_comb begin
    for (int h = 0; h < NUM_HOSTS; h++) begin
      chan_out[h*OUT_WIDTH+:OUT_WIDTH] = OUT_WIDTH'(bus.chan_out[h]);
    end
  end

  // Run the test named by +test=
  initial begin
    rlb_ssn_tb_pkg::rlb_ssn_tb_tests tests;
    rlb_ssn_tb_pkg::build_t build;
    build.bus_width = BUS_WIDTH;
    build.num_hosts = NUM_HOSTS;
    build.max_packet_bits = MAX_PACKET_BITS;
    build.in_width = IN_WIDTH;
    build.out_width = OUT_WIDTH;
    for (int h = 0; h < MAX_HOSTS; h++) begin
      build.in_lanes[h] = (h < NUM_HOSTS) ? lane(HOST_IN_LANES, h) : 0;
      build.out_lanes[h] = (h < NUM_HOSTS) ? lane(HOST_OUT_LANES, h) : 0;
      build.hop[h] = (h < NUM_HOSTS) ? lane(HOP_STAGES, h) : 0;
    end
    tests = new(bus, build);
    tests.main();
  end
endmodule
