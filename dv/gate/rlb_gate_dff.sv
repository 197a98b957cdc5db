// Flop model for Verilator gate-level runs

// The platform's flop models are built on a sequential UDP, which Verilator
// 5.052 evaluates out of order: in the small SRAM BIST netlist a plain
// three-flop shift register lost a stage. This model has the cell's function
// and ports and replaces the platform's sequential cells in every Verilator
// gate-level run. Icarus keeps the platform's own models for the runs from X.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(posedge CLK) Q <= D;
endmodule
