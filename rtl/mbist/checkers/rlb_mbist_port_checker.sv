// SRAM BIST memory port assertions

module rlb_mbist_port_checker #(
    parameter int ROWS = 64,
    parameter int COL_MUX = 4,
    parameter int DATA_WIDTH = 32,
    parameter int SPARE_ROWS = 1,
    parameter int SPARE_IOS = 1,
    parameter int READ_LATENCY = 1,
    parameter int ADDR_LANE = 8,
    parameter int DATA_LANE = 32,
    parameter int ROW_LANE = 6,
    parameter int IO_LANE = 5
) (
    input logic                                                                clk,
    input logic                                                                rst_n,
    input logic                                                                test_en,
    input logic                                                                selected,
    input logic                                                                load_repair,
    input logic                                                                flush,
    input rlb_mbist_pkg::repair_t                                              repair_regs,
    input logic                                                                mem_test_en,
    input logic                                                                mem_ce,
    input logic                                                                mem_we,
    input logic                       [                         ADDR_LANE-1:0] mem_addr,
    input logic                       [                         DATA_LANE-1:0] mem_wdata,
    input logic                       [         rlb_mbist_pkg::MAX_SPARES-1:0] repair_row_en,
    input logic                       [rlb_mbist_pkg::MAX_SPARES*ROW_LANE-1:0] repair_row_addr,
    input logic                       [         rlb_mbist_pkg::MAX_SPARES-1:0] repair_io_en,
    input logic                       [ rlb_mbist_pkg::MAX_SPARES*IO_LANE-1:0] repair_io_index,
    input rlb_mbist_pkg::fail_event_t                                          fail,
    input logic                       [         rlb_mbist_pkg::MAX_SPARES-1:0] mark_row,
    input logic                       [         rlb_mbist_pkg::MAX_SPARES-1:0] mark_io
);

  localparam int WORDS = ROWS * COL_MUX;
  localparam int ROW_WIDTH = rlb_mbist_pkg::row_bits(ROWS);
  localparam int IO_WIDTH = rlb_mbist_pkg::index_bits(DATA_WIDTH);
  localparam int REPAIR_WIDTH = rlb_mbist_pkg::MAX_SPARES * (2 + ROW_LANE + IO_LANE);

  typedef logic [REPAIR_WIDTH-1:0] repair_pins_t;

  // Ones in the low count bits
  function automatic logic [63:0] low_ones(input int count);
    logic [63:0] result = '0;
    for (int bit_index = 0; bit_index < count; bit_index++) result[bit_index] = 1'b1;
    return result;
  endfunction

  localparam logic [DATA_LANE-1:0] DATA_OWN = DATA_LANE'(low_ones(DATA_WIDTH));
  localparam logic [63:0] MASK_OWN = low_ones(DATA_WIDTH);
  localparam logic [rlb_mbist_pkg::MAX_SPARES-1:0] ROWS_OWN = rlb_mbist_pkg::MAX_SPARES'(low_ones(
      SPARE_ROWS
  ));
  localparam logic [rlb_mbist_pkg::MAX_SPARES-1:0] IOS_OWN = rlb_mbist_pkg::MAX_SPARES'(low_ones(
      SPARE_IOS
  ));

  repair_pins_t                                          repair_pins;
  repair_pins_t                                          register_pins;
  logic         [         rlb_mbist_pkg::MAX_SPARES-1:0] row_en;
  logic         [rlb_mbist_pkg::MAX_SPARES*ROW_LANE-1:0] row_addr;
  logic         [         rlb_mbist_pkg::MAX_SPARES-1:0] io_en;
  logic         [ rlb_mbist_pkg::MAX_SPARES*IO_LANE-1:0] io_index;
  logic         [                        READ_LATENCY:1] read_history_q;
  logic                                                  read_in_flight;
  logic         [                                   1:0] test_en_history_q;

  // Gather the repair pins and the pins that the registers call for
  assign repair_pins = {repair_row_en, repair_row_addr, repair_io_en, repair_io_index};

  always_comb begin
    row_en   = '0;
    row_addr = '0;
    io_en    = '0;
    io_index = '0;
    for (int slot = 0; slot < SPARE_ROWS; slot++) begin
      row_en[slot] = repair_regs.row_en[slot];
      for (int bit_index = 0; bit_index < ROW_WIDTH; bit_index++) begin
        row_addr[slot*ROW_LANE+bit_index] = repair_regs.row_addr[slot][bit_index];
      end
    end
    for (int slot = 0; slot < SPARE_IOS; slot++) begin
      io_en[slot] = repair_regs.io_en[slot];
      for (int bit_index = 0; bit_index < IO_WIDTH; bit_index++) begin
        io_index[slot*IO_LANE+bit_index] = repair_regs.io_index[slot][bit_index];
      end
    end
    register_pins = {row_en, row_addr, io_en, io_index};
  end

  // Track the reads of the last READ_LATENCY cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_history_q <= '0;
    end else begin
      read_history_q <= READ_LATENCY'({read_history_q, mem_ce && !mem_we});
    end
  end

  assign read_in_flight = mem_ce || (read_history_q != '0);

  // Keep the test enables of the last two cycles
  always_ff @(posedge clk) test_en_history_q <= {test_en_history_q[0], mem_test_en};

  // Check that mem_test_en follows test_en by one cycle
  property p_test_en;
    @(posedge clk) disable iff (!rst_n) 1'b1 |=> mem_test_en == $past(
        test_en
    );
  endproperty
  a_test_en :
  assert property (p_test_en)
  else $error("mem_test_en does not follow ctl.test_en");

  // Check that the pins are idle from the cycle after a reset cycle
  property p_reset_idle;
    @(posedge clk) !rst_n |=> !mem_test_en && !mem_ce && !mem_we;
  endproperty
  a_reset_idle :
  assert property (p_reset_idle)
  else $error("memory pins active in the cycle after a reset cycle");

  // Check that a memory outside the session stays out of test mode
  property p_selected_only;
    @(posedge clk) disable iff (!rst_n) mem_test_en |-> selected;
  endproperty
  a_selected_only :
  assert property (p_selected_only)
  else $error("mem_test_en high for a memory that MEM_SELECT leaves out");

  // Check that accesses stay in test mode and in the memory
  property p_access_in_test;
    @(posedge clk) disable iff (!rst_n) mem_ce |-> mem_test_en && 32'(mem_addr) < WORDS;
  endproperty
  a_access_in_test :
  assert property (p_access_in_test)
  else $error("access outside test mode or beyond the memory's words");

  property p_test_en_lead;
    @(posedge clk) disable iff (!rst_n) mem_ce |-> test_en_history_q == 2'b11;
  endproperty
  a_test_en_lead :
  assert property (p_test_en_lead)
  else $error("access less than two cycles after mem_test_en rose");

  property p_write_is_access;
    @(posedge clk) disable iff (!rst_n) mem_we |-> mem_ce;
  endproperty
  a_write_is_access :
  assert property (p_write_is_access)
  else $error("mem_we high without mem_ce");

  // Check that test mode lasts until the read word has been sampled
  property p_read_in_test;
    @(posedge clk) disable iff (!rst_n) mem_ce && !mem_we |-> ##READ_LATENCY mem_test_en;
  endproperty
  a_read_in_test :
  assert property (p_read_in_test)
  else $error("mem_test_en low before a read word returned");

  property p_write_width;
    @(posedge clk) disable iff (!rst_n) mem_ce && mem_we |-> (mem_wdata & ~DATA_OWN) == '0;
  endproperty
  a_write_width :
  assert property (p_write_width)
  else $error("write data above the memory's width");

  // Check that a flush stops accesses and fail events at once
  property p_flush;
    @(posedge clk) disable iff (!rst_n) flush |=> !mem_ce && !fail.valid && mark_row == '0 &&
        mark_io == '0;
  endproperty
  a_flush :
  assert property (p_flush)
  else $error("access or fail event in the cycle after flush");

  // Check that a fail event comes from a read READ_LATENCY + 2 cycles before
  property p_fail_from_read;
    @(posedge clk) disable iff (!rst_n) fail.valid |-> $past(
        mem_ce && !mem_we, READ_LATENCY + 2
    );
  endproperty
  a_fail_from_read :
  assert property (p_fail_from_read)
  else $error("fail event without a read at the pins");

  property p_fail_mask;
    @(posedge clk) disable iff (!rst_n) fail.valid |-> fail.mask != '0 &&
        (fail.mask & ~MASK_OWN) == '0 && 32'(fail.row) < ROWS && 32'(fail.column) < COL_MUX;
  endproperty
  a_fail_mask :
  assert property (p_fail_mask)
  else $error("fail event with an empty or out-of-range mask, row or column");

  // Check that only a retest fail event marks spares
  property p_mark;
    @(posedge clk) disable iff (!rst_n) mark_row != '0 || mark_io != '0 |-> fail.valid &&
        fail.tag.retest && (mark_row & ~ROWS_OWN) == '0 && (mark_io & ~IOS_OWN) == '0;
  endproperty
  a_mark :
  assert property (p_mark)
  else $error("spare marked without a retest fail event, or beyond the memory's spares");

  // Check that the repair pins change only with no access in flight and two cycles before the next
  property p_repair_quiet;
    @(posedge clk) disable iff (!rst_n) $changed(
        repair_pins
    ) |-> !read_in_flight;
  endproperty
  a_repair_quiet :
  assert property (p_repair_quiet)
  else $error("repair outputs changed with a test access in flight");

  property p_repair_gap;
    @(posedge clk) disable iff (!rst_n) $changed(
        repair_pins
    ) |=> !mem_ce;
  endproperty
  a_repair_gap :
  assert property (p_repair_gap)
  else $error("test access in the cycle after a repair output change");

  // Check that the repair pins follow the registers outside test mode
  property p_repair_follow;
    @(posedge clk) disable iff (!rst_n) $past(
        !rst_n || (!test_en && !load_repair)
    ) |-> repair_pins == $past(
        register_pins
    );
  endproperty
  a_repair_follow :
  assert property (p_repair_follow)
  else $error("repair outputs differ from the repair registers outside test mode");

  property p_repair_format;
    @(posedge clk) disable iff (!rst_n) (repair_row_en & ~ROWS_OWN) == '0 &&
        (repair_io_en & ~IOS_OWN) == '0;
  endproperty
  a_repair_format :
  assert property (p_repair_format)
  else $error("repair slot enabled beyond the memory's spares");

endmodule

bind rlb_mbist_port rlb_mbist_port_checker #(
    .ROWS(ROWS),
    .COL_MUX(COL_MUX),
    .DATA_WIDTH(DATA_WIDTH),
    .SPARE_ROWS(SPARE_ROWS),
    .SPARE_IOS(SPARE_IOS),
    .READ_LATENCY(READ_LATENCY),
    .ADDR_LANE(ADDR_LANE),
    .DATA_LANE(DATA_LANE),
    .ROW_LANE(ROW_LANE),
    .IO_LANE(IO_LANE)
) u_port_checker (
    .clk(clk),
    .rst_n(rst_n),
    .test_en(ctl.test_en[MEM_INDEX]),
    .selected(cfg.cfg.mem_select[MEM_INDEX]),
    .load_repair(ctl.load_repair[MEM_INDEX]),
    .flush(ctl.flush),
    .repair_regs(cfg.repair_regs[MEM_INDEX]),
    .mem_test_en(mem_test_en),
    .mem_ce(mem_ce),
    .mem_we(mem_we),
    .mem_addr(mem_addr),
    .mem_wdata(mem_wdata),
    .repair_row_en(repair_row_en),
    .repair_row_addr(repair_row_addr),
    .repair_io_en(repair_io_en),
    .repair_io_index(repair_io_index),
    .fail(mem.fail),
    .mark_row(mem.mark_row),
    .mark_io(mem.mark_io)
);
