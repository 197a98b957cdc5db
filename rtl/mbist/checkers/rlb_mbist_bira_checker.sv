// Repair analysis assertions

module rlb_mbist_bira_checker
  import rlb_mbist_pkg::*;
#(
    parameter int ROWS = 64,
    parameter int DATA_WIDTH = 32,
    parameter int SPARE_ROWS = 1,
    parameter int SPARE_IOS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic analyze,
    input logic [MAX_SPARES-1:0] good_rows,
    input logic [MAX_SPARES-1:0] good_ios,
    // Only the row and the mask of an event are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input fail_event_t fail,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic fail_seen,
    input logic found,
    input repair_t solution
);

  localparam logic [MAX_SPARES-1:0] ROW_SLOTS = MAX_SPARES'((1 << SPARE_ROWS) - 1);
  localparam logic [MAX_SPARES-1:0] IO_SLOTS = MAX_SPARES'((1 << SPARE_IOS) - 1);
  localparam logic [MAX_DATA_WIDTH-1:0] DATA_MASK = MAX_DATA_WIDTH'((65'd1 << DATA_WIDTH) - 65'd1);

  typedef logic [MAX_ROW_WIDTH-1:0] row_t;
  typedef logic [MAX_DATA_WIDTH-1:0] mask_t;

  logic event_in;
  logic [MAX_SPARES-1:0] good_rows_q;
  logic [MAX_SPARES-1:0] good_ios_q;

  assign event_in = fail.valid && analyze;

  // Keep the good spares of the current analysis
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      good_rows_q <= ROW_SLOTS;
      good_ios_q  <= IO_SLOTS;
    end else if (clear) begin
      good_rows_q <= good_rows & ROW_SLOTS;
      good_ios_q  <= good_ios & IO_SLOTS;
    end
  end

  // Check whether a solution repairs one fail event
  function automatic logic covers(input repair_t repair, input row_t row, input mask_t mask);
    mask_t left;
    logic  row_repaired;
    left = mask & DATA_MASK;
    row_repaired = 1'b0;
    for (int s = 0; s < MAX_SPARES; s++) begin
      if (repair.row_en[s] && repair.row_addr[s] == row) begin
        row_repaired = 1'b1;
      end
      if (repair.io_en[s]) left[repair.io_index[s]] = 1'b0;
    end
    return row_repaired || left == '0;
  endfunction

  // Delay each event by the analyzer's two stages
  row_t row_delayed[2];
  mask_t mask_delayed[2];
  logic event_covered;

  always_ff @(posedge clk) begin
    row_delayed[0]  <= fail.row;
    mask_delayed[0] <= fail.mask;
    row_delayed[1]  <= row_delayed[0];
    mask_delayed[1] <= mask_delayed[0];
  end

  // Evaluate the function outside the property, where Verilator handles its side effects
  always_comb event_covered = covers(solution, row_delayed[1], mask_delayed[1]);

  // Check that every solution repairs each fail event seen two cycles before
  // Write the consequent without a top-level || because Verilator 5.052 let a failing
  // (!found || covers(...)) pass in this property.
  property p_event_covered;
    @(posedge clk) disable iff (!rst_n) (event_in && !clear) ##1 !clear |=> !(found && !event_covered);
  endproperty
  a_event_covered :
  assert property (p_event_covered)
  else $error("solution does not repair a fail event");

  // Check that an event shows in fail_seen two cycles later
  property p_seen;
    @(posedge clk) disable iff (!rst_n) (event_in && !clear) ##1 !clear |=> fail_seen;
  endproperty
  a_seen :
  assert property (p_seen)
  else $error("fail_seen low two cycles after a fail event");

  // Check that fail_seen and found change only after fail events
  property p_seen_rises;
    @(posedge clk) disable iff (!rst_n) !fail_seen ##1 fail_seen |-> $past(
        event_in, 2
    );
  endproperty
  a_seen_rises :
  assert property (p_seen_rises)
  else $error("fail_seen rose without a fail event");

  property p_found_falls;
    @(posedge clk) disable iff (!rst_n) found ##1 !found |-> $past(
        event_in, 2
    );
  endproperty
  a_found_falls :
  assert property (p_found_falls)
  else $error("found fell without a fail event");

  // Check that a clear empties the analyzers
  property p_clear;
    @(posedge clk) disable iff (!rst_n) clear |=> ##1 (!fail_seen && found && solution == '0);
  endproperty
  a_clear :
  assert property (p_clear)
  else $error("analysis not empty after clear");

  // Check that no fail event means no spare
  property p_no_fail_no_spare;
    @(posedge clk) disable iff (!rst_n) !fail_seen |-> (found && solution == '0);
  endproperty
  a_no_fail_no_spare :
  assert property (p_no_fail_no_spare)
  else $error("spares allocated without a fail event");

  // Check that a solution uses only good slots and leaves the rest zero
  property p_good_slots;
    @(posedge clk) disable iff (!rst_n)
    (solution.row_en & ~good_rows_q) == '0 && (solution.io_en & ~good_ios_q) == '0;
  endproperty
  a_good_slots :
  assert property (p_good_slots)
  else $error("solution uses a spare that is not good");

  property p_unused_zero;
    @(posedge clk) disable iff (!rst_n) !found |-> solution == '0;
  endproperty
  a_unused_zero :
  assert property (p_unused_zero)
  else $error("solution not zero without a repair");

  // Write the slot property as one expression, because two implications joined by
  // 'and' fired in the first cycle of a reset in Verilator 5.052.
  for (genvar s = 0; s < MAX_SPARES; s++) begin : g_slot
    property p_slot_zero;
      @(posedge clk) disable iff (!rst_n)
      (solution.row_en[s] || solution.row_addr[s] == '0) &&
      (solution.io_en[s] || solution.io_index[s] == '0);
    endproperty
    a_slot_zero :
    assert property (p_slot_zero)
    else $error("unused repair slot not zero");

    property p_slot_range;
      @(posedge clk) disable iff (!rst_n)
      int'(solution.row_addr[s]) < ROWS && int'(solution.io_index[s]) < DATA_WIDTH;
    endproperty
    a_slot_range :
    assert property (p_slot_range)
    else $error("repair address or index outside the memory");
  end

  // Check that two slots never repair the same row or IO
  property p_distinct;
    @(posedge clk) disable iff (!rst_n)
    !(solution.row_en[0] && solution.row_en[1] && solution.row_addr[0] == solution.row_addr[1]) &&
    !(solution.io_en[0] && solution.io_en[1] && solution.io_index[0] == solution.io_index[1]);
  endproperty
  a_distinct :
  assert property (p_distinct)
  else $error("two repair slots hold the same row or IO");

endmodule

bind rlb_mbist_bira rlb_mbist_bira_checker #(
    .ROWS(ROWS),
    .DATA_WIDTH(DATA_WIDTH),
    .SPARE_ROWS(SPARE_ROWS),
    .SPARE_IOS(SPARE_IOS)
) u_bira_checker (
    .clk(clk),
    .rst_n(rst_n),
    .clear(bira.clear[MEM_INDEX]),
    .analyze(bira.analyze[MEM_INDEX]),
    .good_rows(bira.good_rows[MEM_INDEX]),
    .good_ios(bira.good_ios[MEM_INDEX]),
    .fail(mem.fail),
    .fail_seen(mem.fail_seen),
    .found(mem.found),
    .solution(mem.solution)
);
