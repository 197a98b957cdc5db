// Repair analyzer cover points

module rlb_mbist_bira_cover
  import rlb_mbist_pkg::*;
#(
    parameter int DATA_WIDTH = 32,
    parameter int SPARE_ROWS = 1,
    parameter int SPARE_IOS  = 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  clear,
    input logic                  analyze,
    input logic                  event_valid,
    input logic [DATA_WIDTH-1:0] event_mask,
    input logic [           1:0] row_limit,
    input logic [           1:0] io_limit,
    input logic                  all_live,
    input logic                  none_live
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Words with several failing bits
  c_multibit_word :
  cover property (event_valid && $countones(event_mask) > 1);

  c_word_needs_row :
  cover property (event_valid && SPARE_ROWS > 0 && $countones(event_mask) > SPARE_IOS);

  // Analysis with spares marked bad by a retest
  c_analysis_with_bad_spare :
  cover property (clear && (32'(row_limit) < SPARE_ROWS || 32'(io_limit) < SPARE_IOS));

  c_analysis_with_no_good_spare :
  cover property (clear && SPARE_ROWS + SPARE_IOS > 0 && row_limit == '0 && io_limit == '0);

  // Analyzers that fail
  c_some_analyzers_failed :
  cover property (analyze && !all_live && !none_live);

  c_every_analyzer_failed :
  cover property (analyze && none_live && SPARE_ROWS + SPARE_IOS > 0);

endmodule

bind rlb_mbist_bira rlb_mbist_bira_cover #(
    .DATA_WIDTH(DATA_WIDTH),
    .SPARE_ROWS(SPARE_ROWS),
    .SPARE_IOS (SPARE_IOS)
) u_bira_cover (
    .clk(clk),
    .rst_n(rst_n),
    .clear(bira.clear[MEM_INDEX]),
    .analyze(bira.analyze[MEM_INDEX]),
    .event_valid(event_valid),
    .event_mask(event_mask[DATA_WIDTH-1:0]),
    .row_limit(row_limit),
    .io_limit(io_limit),
    .all_live(&live),
    .none_live(live == '0)
);
