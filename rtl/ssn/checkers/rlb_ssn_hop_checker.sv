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

  typedef logic [BUS_WIDTH-1:0] word_t;

  word_t delayed_data;
  logic  delayed_valid;
  logic  delayed_marker;

  // Delay the input by the hop's stages, losing the words of a reset cycle
  if (STAGES == 0) begin : g_direct
    assign delayed_data   = in_data;
    assign delayed_valid  = in_valid;
    assign delayed_marker = in_marker;
  end else begin : g_delay
    word_t              data_line_q   [STAGES];
    logic  [STAGES-1:0] valid_line_q;
    logic  [STAGES-1:0] marker_line_q;

    always_ff @(posedge clk) begin
      data_line_q[0] <= in_data;
      for (int stage = 1; stage < STAGES; stage++) data_line_q[stage] <= data_line_q[stage-1];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_line_q  <= '0;
        marker_line_q <= '0;
      end else begin
        valid_line_q  <= STAGES'({valid_line_q, in_valid});
        marker_line_q <= STAGES'({marker_line_q, in_marker});
      end
    end

    assign delayed_data   = data_line_q[STAGES-1];
    assign delayed_valid  = valid_line_q[STAGES-1];
    assign delayed_marker = marker_line_q[STAGES-1];
  end

  // Check valid and marker after exactly STAGES cycles
  property p_latency;
    @(posedge clk) disable iff (!rst_n) out_valid == delayed_valid && out_marker == delayed_marker;
  endproperty
  a_latency :
  assert property (p_latency)
  else $error("valid or marker not delayed by exactly STAGES cycles");

  // Check that a valid word arrives unchanged
  property p_data;
    @(posedge clk) disable iff (!rst_n) delayed_valid |-> out_data == delayed_data;
  endproperty
  a_data :
  assert property (p_data)
  else $error("word changed in the repeater stages");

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
