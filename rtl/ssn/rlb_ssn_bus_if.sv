// One stage of the scan bus

interface rlb_ssn_bus_if #(
    parameter int BUS_WIDTH = 8
);

  logic [BUS_WIDTH-1:0] data;
  logic valid;
  logic marker;

  modport source(output data, output valid, output marker);

  modport sink(input data, input valid, input marker);

endinterface
