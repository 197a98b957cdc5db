// Fail log cover points

module rlb_mbist_log_cover
  import rlb_mbist_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       clear,
    input logic                       pop,
    input logic [LOG_COUNT_WIDTH-1:0] count,
    input logic                       offered_any,
    input logic                       several_offered,
    input logic                       take
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || clear);

  // Filling and dropping
  c_log_fills :
  cover property (take && count == LOG_COUNT_WIDTH'(LOG_ENTRIES - 1));

  c_drop_when_full :
  cover property (offered_any && count == LOG_COUNT_WIDTH'(LOG_ENTRIES));

  c_drop_same_cycle :
  cover property (several_offered);

  // Pops that meet events
  c_pop_meets_take :
  cover property (pop && count != '0 && take);

  c_pop_last_meets_take :
  cover property (pop && count == LOG_COUNT_WIDTH'(1) && take);

  c_pop_full_meets_event :
  cover property (pop && count == LOG_COUNT_WIDTH'(LOG_ENTRIES) && offered_any);

  c_pop_empty :
  cover property (pop && count == '0);

endmodule

bind rlb_mbist_fail_log rlb_mbist_log_cover u_log_cover (
    .clk(clk),
    .rst_n(rst_n),
    .clear(log.clear),
    .pop(log.pop),
    .count(count_q),
    .offered_any(offered_any),
    .several_offered(offered > OFFERED_WIDTH'(1)),
    .take(take)
);
