// Scan bus repeater assertions

module rlb_ssn_hop_checker #(
    parameter int BUS_WIDTH = 16,
    parameter int STAGES = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [BUS_WIDTH-1:0] in_data,
    input logic                 in_valid,
    input logic                 in_marker,
    input logic [BUS_WIDTH-1:0] out_data,
    input logic                 out_valid,
    input logic                 out_marker
);

  if (STAGES == 0) begin : g_wire
    // Check the straight connection
    property p_connection;
      @(posedge clk) disable iff (!rst_n) 1'b1 |-> out_valid == in_valid &&
          out_marker == in_marker && (!in_valid || out_data == in_data);
    endproperty
    a_connection :
    assert property (p_connection)
    else $error("hop without stages changed the bus");
  end else begin : g_stages
    // Check valid and marker STAGES cycles later
    property p_latency;
      @(posedge clk) disable iff (!rst_n) 1'b1 |-> ##STAGES out_valid == $past(
          in_valid, STAGES
      ) && out_marker == $past(
          in_marker, STAGES
      );
    endproperty
    a_latency :
    assert property (p_latency)
    else $error("valid or marker not delayed by exactly STAGES cycles");

    // Check that a valid word arrives unchanged
    property p_data;
      @(posedge clk) disable iff (!rst_n) in_valid |-> ##STAGES out_data == $past(
          in_data, STAGES
      );
    endproperty
    a_data :
    assert property (p_data)
    else $error("word changed in the repeater stages");
  end

endmodule

bind rlb_ssn_hop rlb_ssn_hop_checker #(
    .BUS_WIDTH(BUS_WIDTH),
    .STAGES(STAGES)
) u_hop_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_data(bus_in.data),
    .in_valid(bus_in.valid),
    .in_marker(bus_in.marker),
    .out_data(bus_out.data),
    .out_valid(bus_out.valid),
    .out_marker(bus_out.marker)
);
