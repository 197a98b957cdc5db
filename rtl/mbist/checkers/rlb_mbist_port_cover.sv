// Memory port cover points

module rlb_mbist_port_cover
  import rlb_mbist_pkg::*;
#(
    parameter int READ_LATENCY = 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  compare,
    input logic                  in_flight,
    input logic                  flush,
    input logic                  take,
    input logic                  issue,
    input logic                  retest_fail,
    input logic [MAX_SPARES-1:0] mark_row,
    input logic [MAX_SPARES-1:0] mark_io
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Reads compared at each read latency
  c_read_latency_1 :
  cover property (compare && READ_LATENCY == 1);

  c_read_latency_2 :
  cover property (compare && READ_LATENCY == 2);

  // A memory idle at the steps beyond its own words
  c_idle_beyond_own_words :
  cover property (take && !issue);

  // Reads discarded by an abort
  c_flush_with_read_in_flight :
  cover property (flush && in_flight);

  // Retest fails and the spares they mark
  c_retest_marks_row :
  cover property (mark_row != '0);

  c_retest_marks_io :
  cover property (mark_io != '0);

  c_retest_marks_nothing :
  cover property (retest_fail && mark_row == '0 && mark_io == '0);

endmodule

bind rlb_mbist_port rlb_mbist_port_cover #(
    .READ_LATENCY(READ_LATENCY)
) u_port_cover (
    .clk(clk),
    .rst_n(rst_n),
    .compare(read_q[COMPARE_STAGE]),
    .in_flight(read_q != '0),
    .flush(ctl.flush),
    .take(take),
    .issue(issue),
    .retest_fail(mem.fail.valid && mem.fail.tag.retest),
    .mark_row(mem.mark_row),
    .mark_io(mem.mark_io)
);
