// Fail log and drop counter

module rlb_mbist_fail_log
  import rlb_mbist_pkg::*;
#(
    parameter int NUM_MEMS
) (
    input logic clk,
    input logic rst_n,
    rlb_mbist_fail_if.sink fails,
    rlb_mbist_log_if.log log
);

  localparam int POINTER_WIDTH = $clog2(LOG_ENTRIES);
  localparam int OFFERED_WIDTH = $clog2(MAX_MEMS + 1);

  typedef logic [POINTER_WIDTH-1:0] pointer_t;
  typedef logic [LOG_COUNT_WIDTH-1:0] count_t;

  log_entry_t entries[LOG_ENTRIES];
  pointer_t write_pointer;
  pointer_t read_pointer;
  count_t count_q;
  log_entry_t head_q;
  logic [FAIL_COUNT_WIDTH-1:0] dropped_q;

  logic offered_any;
  logic [OFFERED_WIDTH-1:0] offered;
  log_entry_t incoming;
  logic take;
  logic popping;
  logic [OFFERED_WIDTH-1:0] dropping;
  count_t count_next;

  // Pick the lowest-numbered memory and count the events
  always_comb begin
    offered_any = 1'b0;
    offered = '0;
    incoming = '0;
    for (int m = NUM_MEMS - 1; m >= 0; m--) begin
      if (fails.fail[m].valid) begin
        offered_any = 1'b1;
        offered = offered + 1'b1;
        incoming.mem = MEM_INDEX_WIDTH'(m);
        incoming.tag = fails.fail[m].tag;
        incoming.row = fails.fail[m].row;
        incoming.column = fails.fail[m].column;
        incoming.mask = fails.fail[m].mask;
      end
    end
  end

  assign take = offered_any && (count_q < count_t'(LOG_ENTRIES));
  assign popping = log.pop && (count_q != '0);
  assign dropping = offered - OFFERED_WIDTH'(take);
  assign count_next = count_q + count_t'(take) - count_t'(popping);

  // Store the taken event
  always_ff @(posedge clk) begin
    if (take) entries[write_pointer] <= incoming;
  end

  // Step the pointers and the count
  always_ff @(posedge clk) begin
    if (!rst_n || log.clear) begin
      write_pointer <= '0;
      read_pointer <= '0;
      count_q <= '0;
    end else begin
      if (take) write_pointer <= write_pointer + 1'b1;
      if (popping) read_pointer <= read_pointer + 1'b1;
      count_q <= count_next;
    end
  end

  // Load the next head
  // The entry behind the head is read from the array only when it was stored in an
  // earlier cycle. A new head that arrives in this cycle comes straight from the event.
  always_ff @(posedge clk) begin
    if (!rst_n || log.clear) begin
      head_q <= '0;
    end else if (count_next == '0) begin
      head_q <= '0;
    end else if (count_q == '0 || (count_q == count_t'(1) && popping)) begin
      head_q <= incoming;
    end else if (popping) begin
      head_q <= entries[read_pointer+1'b1];
    end
  end

  // Count the events that are not logged
  always_ff @(posedge clk) begin
    if (!rst_n || log.clear) begin
      dropped_q <= '0;
    end else begin
      dropped_q <= dropped_q + FAIL_COUNT_WIDTH'(dropping);
    end
  end

  assign log.count = count_q;
  assign log.head = head_q;
  assign log.dropped = dropped_q;
  assign log.drop = rst_n && !log.clear && (dropping != '0);

endmodule
