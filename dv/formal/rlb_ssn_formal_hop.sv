// Streaming-scan repeater latency proof harness

module rlb_ssn_formal_hop #(
    parameter int BUS_WIDTH = 8,
    parameter int STAGES = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [BUS_WIDTH-1:0] in_data,
    input logic                 in_valid,
    input logic                 in_marker
);

  localparam int DEPTH = STAGES > 0 ? STAGES : 1;
  localparam int FILL_WIDTH = $clog2(DEPTH + 1);

  rlb_ssn_bus_if #(.BUS_WIDTH(BUS_WIDTH)) bus_in ();
  rlb_ssn_bus_if #(.BUS_WIDTH(BUS_WIDTH)) bus_out ();

  assign bus_in.data   = in_data;
  assign bus_in.valid  = in_valid;
  assign bus_in.marker = in_marker;

  rlb_ssn_hop #(
      .BUS_WIDTH(BUS_WIDTH),
      .STAGES(STAGES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .bus_in(bus_in.sink),
      .bus_out(bus_out.source)
  );

  // Delay the input by STAGES cycles on its own
  // Valid and marker of a word on the input in a reset cycle are lost, as the
  // specification's reset rules state, and data is compared for valid words only.
  logic [ BUS_WIDTH-1:0] data_line   [DEPTH];
  logic [     DEPTH-1:0] valid_line;
  logic [     DEPTH-1:0] marker_line;
  logic [FILL_WIDTH-1:0] filled = '0;

  always_ff @(posedge clk) begin
    data_line[0] <= in_data;
    for (int stage = 1; stage < DEPTH; stage++) data_line[stage] <= data_line[stage-1];
    if (!rst_n) begin
      valid_line  <= '0;
      marker_line <= '0;
    end else begin
      valid_line  <= DEPTH'({valid_line, in_valid});
      marker_line <= DEPTH'({marker_line, in_marker});
    end
    if (int'(filled) < DEPTH) filled <= filled + 1'b1;
  end

  // Check the output against the delayed input
  always_comb begin
    if (STAGES == 0) begin
      wire_valid : assert (bus_out.valid == in_valid && bus_out.marker == in_marker);
      wire_data : assert (!in_valid || bus_out.data == in_data);
    end else if (int'(filled) == DEPTH) begin
      stage_valid : assert (bus_out.valid == valid_line[DEPTH-1]);
      stage_marker : assert (bus_out.marker == marker_line[DEPTH-1]);
      stage_data : assert (!valid_line[DEPTH-1] || bus_out.data == data_line[DEPTH-1]);
    end
  end

endmodule
