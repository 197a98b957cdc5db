// Operation stream from the sequencer to every memory port

interface rlb_mbist_op_if;
  import rlb_mbist_pkg::*;

  // One slot per cycle; the slot in cycle t reaches the memory pins in t + 1
  logic slot;
  logic access;
  logic element_first;
  logic step;
  logic down;
  logic write;
  logic invert;
  tag_t tag;

  modport seq(
      output slot,
      output access,
      output element_first,
      output step,
      output down,
      output write,
      output invert,
      output tag
  );

  modport port(
      input slot,
      input access,
      input element_first,
      input step,
      input down,
      input write,
      input invert,
      input tag
  );

endinterface
