// Fail log head, counts and pop

interface rlb_mbist_log_if;
  import rlb_mbist_pkg::*;

  // Register file requests
  logic pop;

  // Arbitration cycle of a winning start
  logic clear;

  // Log state
  logic [LOG_COUNT_WIDTH-1:0] count;
  log_entry_t head;
  logic [FAIL_COUNT_WIDTH-1:0] dropped;
  logic drop;

  modport log(input pop, input clear, output count, output head, output dropped, output drop);

  modport regfile(output pop, input count, input head, input dropped, input drop);

  modport ctrl(output clear);

endinterface
