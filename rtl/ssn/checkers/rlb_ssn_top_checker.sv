// Streaming-scan network latency assertions

module rlb_ssn_top_checker #(
    parameter int                        BUS_WIDTH  = 16,
    parameter int                        NUM_HOSTS  = 2,
    parameter rlb_ssn_pkg::host_params_t HOP_STAGES = '0
) (
    input logic          clk,
    input logic          rst_n,
    input logic          in_valid,
    input logic          in_marker,
    input logic          out_valid,
          rlb_ssn_bus_if links    [2*NUM_HOSTS+1]
);

  // Arrival delays from the hop stages of the top
  // Host h sees the bus 1 + sum over g < h of (4 + HOP(g)) cycles after the input.
  function automatic int arrival(input int h);
    int result = 1;
    for (int g = 0; g < h; g++) result += 4 + int'(HOP_STAGES[8*g+:8]);
    return result;
  endfunction

  function automatic int hop(input int h);
    return int'(HOP_STAGES[8*h+:8]);
  endfunction

  localparam int NETWORK_LATENCY = arrival(NUM_HOSTS);

  typedef logic [BUS_WIDTH-1:0] word_t;

  // Delay the input valid and the controller's marker
  // Every bus stage clears its valid and marker at reset, so the line does too.
  logic [NETWORK_LATENCY-1:0] valid_line_q;
  logic [NETWORK_LATENCY-1:0] marker_line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_line_q  <= '0;
      marker_line_q <= '0;
    end else begin
      valid_line_q  <= NETWORK_LATENCY'({valid_line_q, in_valid});
      marker_line_q <= NETWORK_LATENCY'({marker_line_q, in_marker});
    end
  end

  // Check the network latency at the ports
  property p_network_latency;
    @(posedge clk) disable iff (!rst_n) out_valid == valid_line_q[NETWORK_LATENCY-1];
  endproperty
  a_network_latency :
  assert property (p_network_latency)
  else $error("ssn_out_valid is not ssn_in_valid of NETWORK_LATENCY cycles before");

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    localparam int SEEN = arrival(h);
    localparam int STAGES = hop(h);

    logic  host_valid;
    logic  host_marker;
    word_t left_data;
    logic  next_valid;
    word_t next_data;

    assign host_valid  = links[2*h].valid;
    assign host_marker = links[2*h].marker;
    assign left_data   = links[2*h+1].data;
    assign next_valid  = links[2*h+2].valid;
    assign next_data   = links[2*h+2].data;

    // Check that host h sees every word D(h) cycles after the input
    property p_host_arrival;
      @(posedge clk) disable iff (!rst_n)
          host_valid == valid_line_q[SEEN-1] && host_marker == marker_line_q[SEEN-1];
    endproperty
    a_host_arrival :
    assert property (p_host_arrival)
    else $error("host %0d sees valid or marker other than D(h) cycles after the input", h);

    // Check that a valid word crosses hop h unchanged in the top's stage count
    if (STAGES == 0) begin : g_direct
      property p_hop_data;
        @(posedge clk) disable iff (!rst_n)
            next_valid == links[2*h+1].valid && (!next_valid || next_data == left_data);
      endproperty
      a_hop_data :
      assert property (p_hop_data)
      else $error("word changed across hop %0d of no stages", h);
    end else begin : g_staged
      word_t data_line_q[STAGES];

      always_ff @(posedge clk) begin
        data_line_q[0] <= left_data;
        for (int stage = 1; stage < STAGES; stage++) data_line_q[stage] <= data_line_q[stage-1];
      end

      property p_hop_data;
        @(posedge clk) disable iff (!rst_n) next_valid |-> next_data == data_line_q[STAGES-1];
      endproperty
      a_hop_data :
      assert property (p_hop_data)
      else $error("word changed across hop %0d or delayed by other than its stages", h);
    end
  end

endmodule

bind rlb_ssn_top rlb_ssn_top_checker #(
    .BUS_WIDTH (BUS_WIDTH),
    .NUM_HOSTS (NUM_HOSTS),
    .HOP_STAGES(HOP_STAGES)
) u_top_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(ssn_in_valid),
    .in_marker(ctl_bus.marker),
    .out_valid(ssn_out_valid),
    .links(link)
);
