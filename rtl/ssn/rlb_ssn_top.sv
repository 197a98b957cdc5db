// Rancocas streaming-scan network top level

module rlb_ssn_top
  import rlb_ssn_pkg::*;
#(
    parameter int BUS_WIDTH = 16,
    parameter int NUM_HOSTS = 2,
    parameter host_params_t HOST_IN_LANES = host_params_t'(16'h0404),
    parameter host_params_t HOST_OUT_LANES = host_params_t'(16'h0404),
    parameter host_params_t HOP_STAGES = host_params_t'(0),
    parameter int MAX_PACKET_BITS = 256,
    localparam int IN_WIDTH = max_lane(HOST_IN_LANES, NUM_HOSTS),
    localparam int OUT_WIDTH = max_lane(HOST_OUT_LANES, NUM_HOSTS)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // APB4 slave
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
    // Scan bus
    input  logic [          BUS_WIDTH-1:0] ssn_in_data,
    input  logic                           ssn_in_valid,
    output logic [          BUS_WIDTH-1:0] ssn_out_data,
    output logic                           ssn_out_valid,
    // Core side, one lane group per host
    output logic [ NUM_HOSTS*IN_WIDTH-1:0] chan_in,
    output logic [          NUM_HOSTS-1:0] scan_en,
    output logic [          NUM_HOSTS-1:0] shift_en,
    output logic [          NUM_HOSTS-1:0] capture_en,
    input  logic [NUM_HOSTS*OUT_WIDTH-1:0] chan_out,
    // Result
    output logic                           ssn_active,
    output logic                           done,
    output logic                           pass,
    output logic                           fail,
    output logic                           irq
);

  localparam int NetworkLatency = network_latency(HOP_STAGES, NUM_HOSTS);

  // Build checks
  if (BUS_WIDTH < MIN_BUS_WIDTH || BUS_WIDTH > MAX_BUS_WIDTH) begin : g_bad_bus_width
    $error("BUS_WIDTH out of range");
  end
  if (NUM_HOSTS < 1 || NUM_HOSTS > MAX_HOSTS) begin : g_bad_hosts
    $error("NUM_HOSTS out of range");
  end
  if (MAX_PACKET_BITS < BUS_WIDTH || MAX_PACKET_BITS > PACKET_LIMIT) begin : g_bad_packet
    $error("MAX_PACKET_BITS out of range");
  end
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_check
    if (lane(
            HOST_IN_LANES, h
        ) < 1 || lane(
            HOST_IN_LANES, h
        ) > MAX_LANES || lane(
            HOST_OUT_LANES, h
        ) < 1 || lane(
            HOST_OUT_LANES, h
        ) > MAX_LANES) begin : g_bad_lanes
      $error("HOST_IN_LANES or HOST_OUT_LANES out of range");
    end
    if (lane(HOP_STAGES, h) > MAX_HOP_STAGES) begin : g_bad_hop
      $error("HOP_STAGES out of range");
    end
  end

  // Unit interfaces
  rlb_ssn_cfg_if #(.NUM_HOSTS(NUM_HOSTS)) cfg_bus ();
  rlb_ssn_stat_if #(.NUM_HOSTS(NUM_HOSTS)) stat_bus ();
  rlb_ssn_ctl_if #(.NUM_HOSTS(NUM_HOSTS)) ctl_bus ();

  // Bus links: link 2h enters host h, link 2h + 1 leaves it, link 2 NUM_HOSTS is the output
  rlb_ssn_bus_if #(.BUS_WIDTH(BUS_WIDTH)) net_in ();
  rlb_ssn_bus_if #(.BUS_WIDTH(BUS_WIDTH)) link[2*NUM_HOSTS+1] ();

  // Register file
  rlb_ssn_regfile #(
      .BUS_WIDTH(BUS_WIDTH),
      .NUM_HOSTS(NUM_HOSTS),
      .HOST_IN_LANES(HOST_IN_LANES),
      .HOST_OUT_LANES(HOST_OUT_LANES),
      .HOP_STAGES(HOP_STAGES),
      .MAX_PACKET_BITS(MAX_PACKET_BITS)
  ) u_regfile (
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
      .irq(irq),
      .cfg(cfg_bus.regfile),
      .stat(stat_bus.regfile)
  );

  // Session controller
  rlb_ssn_ctrl #(
      .BUS_WIDTH(BUS_WIDTH),
      .NUM_HOSTS(NUM_HOSTS),
      .HOST_IN_LANES(HOST_IN_LANES),
      .HOST_OUT_LANES(HOST_OUT_LANES),
      .MAX_PACKET_BITS(MAX_PACKET_BITS),
      .NETWORK_LATENCY(NetworkLatency)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .ssn_active(ssn_active),
      .done(done),
      .pass(pass),
      .fail(fail),
      .cfg(cfg_bus.ctrl),
      .stat(stat_bus.ctrl),
      .ctl(ctl_bus.ctrl)
  );

  // Network input stage with the marker
  assign net_in.data   = ssn_in_data;
  assign net_in.valid  = ssn_in_valid;
  assign net_in.marker = ctl_bus.marker;

  rlb_ssn_hop #(
      .BUS_WIDTH(BUS_WIDTH),
      .STAGES(INPUT_LATENCY)
  ) u_input (
      .clk(clk),
      .rst_n(rst_n),
      .bus_in(net_in.sink),
      .bus_out(link[0].source)
  );

  // Hosts and the repeater stages after each
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    rlb_ssn_result_if result_bus ();

    assign stat_bus.host_result[h] = result_bus.result;
    assign ctl_bus.capture[h] = result_bus.capture;

    rlb_ssn_host #(
        .HOST_INDEX(h),
        .NUM_HOSTS(NUM_HOSTS),
        .BUS_WIDTH(BUS_WIDTH),
        .MAX_PACKET_BITS(MAX_PACKET_BITS),
        .IN_LANES(lane(HOST_IN_LANES, h)),
        .OUT_LANES(lane(HOST_OUT_LANES, h)),
        .IN_WIDTH(IN_WIDTH),
        .OUT_WIDTH(OUT_WIDTH)
    ) u_host (
        .clk(clk),
        .rst_n(rst_n),
        .cfg(cfg_bus.host_side),
        .ctl(ctl_bus.host_side),
        .bus_in(link[2*h].sink),
        .bus_out(link[2*h+1].source),
        .result(result_bus.host_side),
        .chan_in(chan_in[h*IN_WIDTH+:IN_WIDTH]),
        .scan_en(scan_en[h]),
        .shift_en(shift_en[h]),
        .capture_en(capture_en[h]),
        .chan_out(chan_out[h*OUT_WIDTH+:OUT_WIDTH])
    );

    rlb_ssn_hop #(
        .BUS_WIDTH(BUS_WIDTH),
        .STAGES(lane(HOP_STAGES, h))
    ) u_hop (
        .clk(clk),
        .rst_n(rst_n),
        .bus_in(link[2*h+1].sink),
        .bus_out(link[2*h+2].source)
    );
  end

  // Network output
  assign ssn_out_data  = link[2*NUM_HOSTS].data;
  assign ssn_out_valid = link[2*NUM_HOSTS].valid;

endmodule
