// Session requests, status and results between the register file and the controller

interface rlb_mbist_stat_if #(
    parameter int NUM_MEMS = 1
);
  import rlb_mbist_pkg::*;

  // Requests in the decision cycle of an accepted CTRL write
  logic apb_start;
  logic apb_abort;

  // Status as the registers show it
  status_t status;
  logic [CFG_ERROR_WIDTH-1:0] cfg_error;
  mem_result_t mem_result[NUM_MEMS];

  // Interrupt events, high in the cycle whose end sets the bit
  logic [IRQ_WIDTH-1:0] events;

  // Arbitration cycle of a winning start: clear counts and results
  logic session_clear;

  // Repair commit in the cycle before done rises
  logic commit;
  logic [NUM_MEMS-1:0] commit_mask;
  repair_t commit_value[NUM_MEMS];

  modport regfile(
      output apb_start,
      output apb_abort,
      input status,
      input cfg_error,
      input mem_result,
      input events,
      input session_clear,
      input commit,
      input commit_mask,
      input commit_value
  );

  modport ctrl(
      input apb_start,
      input apb_abort,
      output status,
      output cfg_error,
      output mem_result,
      output events,
      output session_clear,
      output commit,
      output commit_mask,
      output commit_value
  );

endinterface
