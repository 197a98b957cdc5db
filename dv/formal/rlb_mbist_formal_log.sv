// SRAM BIST fail log proof harness

module rlb_mbist_formal_log
  import rlb_mbist_pkg::*;
#(
    parameter int NUM_MEMS = 2
) (
    input logic        clk,
    input logic        rst_n,
    input fail_event_t fail [NUM_MEMS],
    input logic        pop,
    input logic        clear,
    input logic        track
);

  typedef logic [LOG_COUNT_WIDTH-1:0] count_t;
  typedef logic [FAIL_COUNT_WIDTH-1:0] total_t;
  typedef logic [$clog2(LOG_ENTRIES)-1:0] pointer_t;

  rlb_mbist_fail_if #(.NUM_MEMS(NUM_MEMS)) fail_bus ();

  rlb_mbist_log_if log_bus ();

  rlb_mbist_fail_log #(
      .NUM_MEMS(NUM_MEMS)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .fails(fail_bus.sink),
      .log  (log_bus.log)
  );

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_fail
    assign fail_bus.fail[m] = fail[m];
  end

  assign log_bus.pop   = pop;
  assign log_bus.clear = clear;

  // Reset in the first cycle only
  logic initialized = 1'b0;

  always_ff @(posedge clk) initialized <= 1'b1;

  always_comb assume (rst_n == initialized);

  // Pick the event of the lowest-numbered memory
  logic       offered_any;
  total_t     offered;
  log_entry_t incoming;

  always_comb begin
    offered_any = 1'b0;
    offered = '0;
    incoming = '0;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (fail[m].valid) begin
        if (!offered_any) begin
          incoming.mem = MEM_INDEX_WIDTH'(m);
          incoming.tag = fail[m].tag;
          incoming.row = fail[m].row;
          incoming.column = fail[m].column;
          incoming.mask = fail[m].mask;
        end
        offered_any = 1'b1;
        offered = offered + total_t'(1);
      end
    end
  end

  // Count the entries the log must hold
  count_t model_count;
  total_t model_dropped;
  logic   take;
  logic   popping;
  total_t dropping;

  assign take = offered_any && model_count < count_t'(LOG_ENTRIES);
  assign popping = pop && model_count != '0;
  assign dropping = offered - total_t'(take);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      model_count   <= '0;
      model_dropped <= '0;
    end else begin
      model_count   <= model_count + count_t'(take) - count_t'(popping);
      model_dropped <= model_dropped + dropping;
    end
  end

  // Follow one event chosen by the solver from its arrival to its pop
  // ahead counts the entries that must leave before it, so it reaches the head exactly
  // when every earlier entry has gone and never after a later one.
  logic       tracking;
  log_entry_t tracked;
  count_t     ahead;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tracking <= 1'b0;
      ahead <= '0;
    end else if (tracking) begin
      if (popping) begin
        tracking <= ahead != '0;
        ahead <= ahead - count_t'(ahead != '0);
      end
    end else if (take && track) begin
      tracking <= 1'b1;
      tracked <= incoming;
      ahead <= model_count - count_t'(popping);
    end
  end

  always_comb begin
    if (initialized && rst_n) begin
      // Count, drops and the drop event
      log_count : assert (log_bus.count == model_count);
      log_dropped : assert (log_bus.dropped == model_dropped);
      log_drop_event : assert (log_bus.drop == (!clear && dropping != '0));

      // Head of an empty log
      empty_head_zero : assert (log_bus.count != '0 || log_bus.head == '0);

      // Order, loss and duplication
      tracked_held : assert (!tracking || ahead < model_count);
      tracked_at_head : assert (!(tracking && ahead == '0) || log_bus.head == tracked);

      // Tie the pointers and the stored entries to the model for the induction step
      pointer_span : assert (dut.write_pointer - dut.read_pointer == pointer_t'(model_count));
      head_stored : assert (model_count == '0 || dut.head_q == dut.entries[dut.read_pointer]);
      tracked_stored :
      assert (!tracking || dut.entries[dut.read_pointer+pointer_t'(ahead)] == tracked);
    end
  end

endmodule
