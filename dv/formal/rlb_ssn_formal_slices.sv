// Slice hand-over to the scan unit for the host proofs

module rlb_ssn_formal_slices
  import rlb_ssn_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  start,
    input logic  running,
    input logic  slice_valid,
    input kind_e kind,
    input logic  last_shift
);

  // Note the trailer of the session
  logic trailer_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n || start) trailer_seen_q <= 1'b0;
    else if (slice_valid && kind == KIND_TRAILER) trailer_seen_q <= 1'b1;
  end

  // Hand over slices of a running session only, up to its trailer
  always_comb begin
    slice_in_session : assume (!slice_valid || (running && !trailer_seen_q));
    slice_kind_known : assume (!slice_valid || kind != kind_e'(2'd3));
    last_shift_of_shift : assume (!(slice_valid && last_shift) || kind == KIND_SHIFT);
  end

endmodule
