// Slice hand-over from a host's node to its scan unit, and the out bits back

interface rlb_ssn_scan_if;
  import rlb_ssn_pkg::*;

  // Completed slice, registered by the node
  logic slice_valid;
  kind_e kind;
  logic last_shift;
  logic [MAX_SLICE_BITS-1:0] slice;

  // Out bits of the latest shift and of the shift before it, zero for first-load samples
  logic [MAX_LANES-1:0] out_bits;
  logic [MAX_LANES-1:0] out_bits_prev;

  modport node(
      output slice_valid,
      output kind,
      output last_shift,
      output slice,
      input out_bits,
      input out_bits_prev
  );

  modport scan(
      input slice_valid,
      input kind,
      input last_shift,
      input slice,
      output out_bits,
      output out_bits_prev
  );

endinterface
