// Fail log assertions

module rlb_mbist_log_checker
  import rlb_mbist_pkg::*;
#(
    parameter int NUM_MEMS = 1
) (
    input logic clk,
    input logic rst_n,
    input fail_event_t fail[NUM_MEMS],
    input logic pop,
    input logic clear,
    input logic [LOG_COUNT_WIDTH-1:0] count,
    input log_entry_t head,
    input logic [FAIL_COUNT_WIDTH-1:0] dropped,
    input logic drop,
    input log_entry_t entries[LOG_ENTRIES],
    input logic [$clog2(LOG_ENTRIES)-1:0] write_pointer,
    input logic [$clog2(LOG_ENTRIES)-1:0] read_pointer
);

  localparam int POINTER_WIDTH = $clog2(LOG_ENTRIES);

  typedef logic [FAIL_COUNT_WIDTH-1:0] total_t;

  log_entry_t queue[LOG_ENTRIES];
  int queue_count;
  total_t offered_total;
  total_t popped_total;

  logic offered_any;
  int offered;
  log_entry_t incoming;
  logic take;
  logic popping;
  int dropping;

  logic stored_match;

  // Pick the event to log and count the rest
  always_comb begin
    offered_any = 1'b0;
    offered = 0;
    incoming = '0;
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (fail[m].valid) begin
        if (!offered_any) begin
          incoming = '{
              mem: MEM_INDEX_WIDTH'(m),
              tag: fail[m].tag,
              row: fail[m].row,
              column: fail[m].column,
              mask: fail[m].mask
          };
        end
        offered_any = 1'b1;
        offered++;
      end
    end
    take = offered_any && queue_count < LOG_ENTRIES;
    popping = pop && queue_count > 0;
    dropping = offered - (take ? 1 : 0);
  end

  // Keep a queue of the entries that the log must hold
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      queue_count   <= 0;
      offered_total <= '0;
      popped_total  <= '0;
    end else begin
      if (popping) begin
        for (int e = 0; e < LOG_ENTRIES - 1; e++) queue[e] <= queue[e+1];
      end
      if (take) queue[queue_count-(popping?1 : 0)] <= incoming;
      queue_count   <= queue_count + (take ? 1 : 0) - (popping ? 1 : 0);
      offered_total <= offered_total + total_t'(offered);
      popped_total  <= popped_total + total_t'(popping);
    end
  end

  // Compare the stored entries, oldest first, with the queue
  always_comb begin
    stored_match = 1'b1;
    for (int e = 0; e < LOG_ENTRIES; e++) begin
      if (e < queue_count && entries[POINTER_WIDTH'(int'(read_pointer)+e)] != queue[e]) begin
        stored_match = 1'b0;
      end
    end
  end

  // Check the log identity: entries held, entries popped and drops add up to the events
  property p_identity;
    @(posedge clk) disable iff (!rst_n) total_t'(count) + popped_total + dropped == offered_total;
  endproperty
  a_identity :
  assert property (p_identity)
  else $error("log entries plus dropped differ from the fail events offered");

  // Check the count and the head against the queue
  property p_count;
    @(posedge clk) disable iff (!rst_n) int'(count) == queue_count;
  endproperty
  a_count :
  assert property (p_count)
  else $error("log count differs from the entries taken and popped");

  property p_head;
    @(posedge clk) disable iff (!rst_n) head == (queue_count > 0 ? queue[0] : '0);
  endproperty
  a_head :
  assert property (p_head)
  else $error("log head is not the oldest entry");

  // Check the drop flag and the drop counter step
  property p_drop;
    @(posedge clk) disable iff (!rst_n) drop == (!clear && dropping > 0);
  endproperty
  a_drop :
  assert property (p_drop)
  else $error("drop does not match the events left out");

  property p_dropped_step;
    total_t step;
    @(posedge clk) disable iff (!rst_n) (!clear,
    step = total_t'(dropping)
    ) |=> dropped == $past(
        dropped
    ) + step;
  endproperty
  a_dropped_step :
  assert property (p_dropped_step)
  else $error("dropped did not count the events left out");

  // Check that clear and reset empty the log
  property p_clear;
    @(posedge clk) !rst_n || clear |=> (count == '0 && head == '0 && dropped == '0);
  endproperty
  a_clear :
  assert property (p_clear)
  else $error("log not empty after clear or reset");

  // Check the pointers and the stored entries against the queue
  property p_pointer_span;
    @(posedge clk) disable iff (!rst_n) write_pointer - read_pointer == POINTER_WIDTH'(queue_count);
  endproperty
  a_pointer_span :
  assert property (p_pointer_span)
  else $error("log pointers do not span the entries held");

  property p_head_stored;
    @(posedge clk) disable iff (!rst_n) queue_count > 0 |-> head == entries[read_pointer];
  endproperty
  a_head_stored :
  assert property (p_head_stored)
  else $error("log head differs from the entry at the read pointer");

  property p_entries_stored;
    @(posedge clk) disable iff (!rst_n) stored_match;
  endproperty
  a_entries_stored :
  assert property (p_entries_stored)
  else $error("stored log entries differ from the entries taken");

  property p_bound;
    @(posedge clk) disable iff (!rst_n) int'(count) <= LOG_ENTRIES;
  endproperty
  a_bound :
  assert property (p_bound)
  else $error("log holds more than its entries");

endmodule

bind rlb_mbist_fail_log rlb_mbist_log_checker #(
    .NUM_MEMS(NUM_MEMS)
) u_log_checker (
    .clk(clk),
    .rst_n(rst_n),
    .fail(fails.fail),
    .pop(log.pop),
    .clear(log.clear),
    .count(log.count),
    .head(log.head),
    .dropped(log.dropped),
    .drop(log.drop),
    .entries(entries),
    .write_pointer(write_pointer),
    .read_pointer(read_pointer)
);
