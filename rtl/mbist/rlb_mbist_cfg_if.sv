// Configuration and repair registers from the register file

interface rlb_mbist_cfg_if #(
    parameter int NUM_MEMS = 1
);
  import rlb_mbist_pkg::*;

  // Shadow session configuration, loaded at the end of a shadow_load cycle
  session_cfg_t cfg;
  logic shadow_load;

  // Live algorithm table, written only while idle
  element_t algorithm[ALGO_ENTRIES];

  // Live repair registers
  repair_t repair_regs[NUM_MEMS];

  modport regfile(output cfg, output algorithm, output repair_regs, input shadow_load);

  modport ctrl(input cfg, input algorithm, output shadow_load);

  modport seq(input cfg, input algorithm);

  modport port(input cfg, input repair_regs);

endinterface
