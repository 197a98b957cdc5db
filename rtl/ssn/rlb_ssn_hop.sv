// Scan bus repeater stages

module rlb_ssn_hop #(
    parameter int BUS_WIDTH = 16,
    parameter int STAGES = 1
) (
    // A hop without stages is a plain connection and uses neither
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                 clk,
    input logic                 rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
          rlb_ssn_bus_if.sink   bus_in,
          rlb_ssn_bus_if.source bus_out
);

  // Build checks
  if (STAGES < 0 || STAGES > rlb_ssn_pkg::MAX_HOP_STAGES) begin : g_bad_stages
    $error("STAGES out of range");
  end

  if (STAGES == 0) begin : g_wire
    assign bus_out.data   = bus_in.data;
    assign bus_out.valid  = bus_in.valid;
    assign bus_out.marker = bus_in.marker;
  end else begin : g_stages
    logic [BUS_WIDTH-1:0] data_q  [STAGES];
    logic [   STAGES-1:0] valid_q;
    logic [   STAGES-1:0] marker_q;

    // Shift the word along the stages
    always_ff @(posedge clk) begin
      data_q[0] <= bus_in.data;
      for (int stage = 1; stage < STAGES; stage++) data_q[stage] <= data_q[stage-1];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q  <= '0;
        marker_q <= '0;
      end else begin
        valid_q[0]  <= bus_in.valid;
        marker_q[0] <= bus_in.marker;
        for (int stage = 1; stage < STAGES; stage++) begin
          valid_q[stage]  <= valid_q[stage-1];
          marker_q[stage] <= marker_q[stage-1];
        end
      end
    end

    assign bus_out.data   = data_q[STAGES-1];
    assign bus_out.valid  = valid_q[STAGES-1];
    assign bus_out.marker = marker_q[STAGES-1];
  end

endmodule
