// SRAM BIST memory port

module rlb_mbist_port
  import rlb_mbist_pkg::*;
#(
    parameter int MEM_INDEX = 0,
    parameter int NUM_MEMS = 1,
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
    input  logic                                            clk,
    input  logic                                            rst_n,
           rlb_mbist_cfg_if.port                            cfg,
           rlb_mbist_op_if.port                             op,
           rlb_mbist_port_if.port                           ctl,
           rlb_mbist_mem_if.port                            mem,
    output logic                                            mem_test_en,
    output logic                                            mem_ce,
    output logic                                            mem_we,
    output logic                  [          ADDR_LANE-1:0] mem_addr,
    output logic                  [          DATA_LANE-1:0] mem_wdata,
    // Lane bits above the memory's own width are never compared
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  [          DATA_LANE-1:0] mem_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  [         MAX_SPARES-1:0] repair_row_en,
    output logic                  [MAX_SPARES*ROW_LANE-1:0] repair_row_addr,
    output logic                  [         MAX_SPARES-1:0] repair_io_en,
    output logic                  [ MAX_SPARES*IO_LANE-1:0] repair_io_index
);

  // Own geometry
  localparam int ROW_WIDTH = row_bits(ROWS);
  localparam int COL_WIDTH = col_bits(COL_MUX);
  localparam int COL_FLOPS = (COL_WIDTH > 0) ? COL_WIDTH : 1;
  localparam int ADDR_WIDTH = ROW_WIDTH + COL_WIDTH;
  localparam int IO_WIDTH = index_bits(DATA_WIDTH);
  localparam int BG_CODES = 2 ** BG_WIDTH;

  // Read pipeline from the pins to the compare, one stage per cycle
  localparam int STAGES = READ_LATENCY + 2;
  localparam int COMPARE_STAGE = READ_LATENCY + 1;

  // Build checks
  if (MEM_INDEX < 0 || MEM_INDEX >= NUM_MEMS) begin : g_bad_index
    $error("MEM_INDEX outside the interfaces");
  end
  if (ADDR_WIDTH > ADDR_LANE || DATA_WIDTH > DATA_LANE) begin : g_bad_lane
    $error("memory wider than its address or data lane");
  end
  if (ROW_WIDTH > ROW_LANE || IO_WIDTH > IO_LANE) begin : g_bad_repair_lane
    $error("memory wider than its repair lanes");
  end
  if (READ_LATENCY < 1 || READ_LATENCY > MAX_READ_LATENCY) begin : g_bad_latency
    $error("READ_LATENCY out of range");
  end

  typedef logic [ROW_WIDTH-1:0] row_t;
  typedef logic [COL_FLOPS-1:0] column_t;
  typedef logic [DATA_WIDTH-1:0] word_t;

  // Address counters with their limit flags
  typedef struct packed {
    row_t    row;
    column_t column;
    logic    row_min;
    logic    row_max;
    logic    column_min;
    logic    column_max;
  } position_t;

  // Operation details that travel with a read
  typedef struct packed {
    tag_t    tag;
    row_t    row;
    column_t column;
    logic    flip;
  } read_info_t;

  localparam row_t ROW_LAST = row_t'(ROWS - 1);
  localparam row_t ROW_BEFORE_LAST = row_t'(ROWS - 2);
  localparam column_t COLUMN_LAST = column_t'(COL_MUX - 1);
  localparam column_t COLUMN_BEFORE_LAST = column_t'((COL_MUX > 1) ? COL_MUX - 2 : 0);

  // Build a counter state with its flags
  function automatic position_t position(input int row, input int column);
    position_t result;
    result.row = row_t'(row);
    result.column = column_t'(column);
    result.row_min = row == 0;
    result.row_max = row == ROWS - 1;
    result.column_min = column == 0;
    result.column_max = column == COL_MUX - 1;
    return result;
  endfunction

  // Fixed part of every background word
  function automatic logic [BG_CODES-1:0][DATA_WIDTH-1:0] background_table();
    logic [BG_CODES-1:0][DATA_WIDTH-1:0] result = '0;
    for (int index = 0; index < BG_CODES; index++) begin
      for (int bit_index = 0; bit_index < DATA_WIDTH; bit_index++) begin
        if (index == BG_CHECKER || index == BG_COL_STRIPE) begin
          result[index][bit_index] = bit_index[0];
        end else if (index >= BG_BIT_INDEX && index < BG_BIT_INDEX + MAX_BIT_BG) begin
          result[index][bit_index] = bit_index[index-BG_BIT_INDEX];
        end
      end
    end
    return result;
  endfunction

  localparam logic [BG_CODES-1:0][DATA_WIDTH-1:0] BACKGROUND_BASE = background_table();

  // First and second address of each order
  localparam position_t START_UP = position(0, 0);
  localparam position_t START_DOWN = position(ROWS - 1, COL_MUX - 1);
  localparam position_t SECOND_UP_ROW = position(1, 0);
  localparam position_t SECOND_DOWN_ROW = position(ROWS - 2, COL_MUX - 1);
  localparam position_t SECOND_UP_COLUMN = (COL_MUX > 1) ? position(0, 1) : position(1, 0);
  localparam position_t SECOND_DOWN_COLUMN = (COL_MUX > 1) ? position(
      ROWS - 1, COL_MUX - 2
  ) : position(
      ROWS - 2, 0
  );

  // Step the row counter, wrapping at the ends
  function automatic position_t row_next(input position_t current, input logic down);
    position_t result = current;
    if (down) begin
      result.row = current.row_min ? ROW_LAST : current.row - row_t'(1);
      result.row_max = current.row_min;
      result.row_min = !current.row_min && current.row == row_t'(1);
    end else begin
      result.row = current.row_max ? '0 : current.row + row_t'(1);
      result.row_min = current.row_max;
      result.row_max = !current.row_max && current.row == ROW_BEFORE_LAST;
    end
    return result;
  endfunction

  // Step the column counter, wrapping at the ends
  function automatic position_t column_next(input position_t current, input logic down);
    position_t result = current;
    if (COL_MUX > 1) begin
      if (down) begin
        result.column = current.column_min ? COLUMN_LAST : current.column - column_t'(1);
        result.column_max = current.column_min;
        result.column_min = !current.column_min && current.column == column_t'(1);
      end else begin
        result.column = current.column_max ? '0 : current.column + column_t'(1);
        result.column_min = current.column_max;
        result.column_max = !current.column_max && current.column == COLUMN_BEFORE_LAST;
      end
    end
    return result;
  endfunction

  // Pattern bit that flips the whole word for a background
  function automatic logic background_flip(input logic [BG_WIDTH-1:0] background, input logic row0,
                                           input logic column0);
    case (background)
      BG_WIDTH'(BG_CHECKER): return row0 ^ column0;
      BG_WIDTH'(BG_ROW_STRIPE): return row0;
      BG_WIDTH'(BG_COL_STRIPE): return column0;
      default: return 1'b0;
    endcase
  endfunction

  // Keep the memory's own slots and bits of a repair setting
  function automatic repair_t own_repair(input repair_t value);
    repair_t result = '0;
    for (int slot = 0; slot < MAX_SPARES; slot++) begin
      if (slot < SPARE_ROWS) begin
        result.row_en[slot] = value.row_en[slot];
        result.row_addr[slot][ROW_WIDTH-1:0] = value.row_addr[slot][ROW_WIDTH-1:0];
      end
      if (slot < SPARE_IOS) begin
        result.io_en[slot] = value.io_en[slot];
        result.io_index[slot][IO_WIDTH-1:0] = value.io_index[slot][IO_WIDTH-1:0];
      end
    end
    return result;
  endfunction

  logic                        take;
  logic                        issue;
  logic                        visiting_q;
  position_t                   position_q;
  position_t                   start_position;
  position_t                   second_position;
  row_t                        current_row;
  column_t                     current_column;
  position_t                   advanced;
  logic                        at_last;
  logic                        flip;
  word_t                       word;
  logic       [ADDR_WIDTH-1:0] address;

  // Output flops
  logic                        test_en_q;
  logic                        ce_q;
  logic                        we_q;
  logic       [ADDR_WIDTH-1:0] address_q;
  word_t                       wdata_q;

  // Read pipeline and compare
  logic       [    STAGES-1:0] read_q;
  read_info_t                  info_q          [STAGES];
  read_info_t                  compare_info;
  word_t                       rdata_q;
  word_t                       expected;
  word_t                       difference;
  logic                        failing;

  // Retest attribution
  word_t      [MAX_SPARES-1:0] io_bits;
  logic       [MAX_SPARES-1:0] io_live;
  logic       [MAX_SPARES-1:0] io_hit;
  logic       [MAX_SPARES-1:0] row_hit;
  word_t                       io_cover;
  logic                        uncovered;

  // Fail event and marks
  logic                        fail_q;
  tag_t                        fail_tag_q;
  row_t                        fail_row_q;
  column_t                     fail_column_q;
  word_t                       fail_mask_q;
  logic       [MAX_SPARES-1:0] mark_row_q;
  logic       [MAX_SPARES-1:0] mark_io_q;

  // Repair outputs
  repair_t                     pass_repair;
  repair_t                     repair_q;

  // Take the slots of the pass until the element's own words are visited
  assign take = op.slot && op.access && ctl.active[MEM_INDEX] && !ctl.flush;
  assign issue = take && (op.element_first || visiting_q);

  assign start_position = op.down ? START_DOWN : START_UP;

  always_comb begin
    unique case ({
      op.down, cfg.cfg.fast_row
    })
      2'b00:   second_position = SECOND_UP_COLUMN;
      2'b01:   second_position = SECOND_UP_ROW;
      2'b10:   second_position = SECOND_DOWN_COLUMN;
      default: second_position = SECOND_DOWN_ROW;
    endcase
  end

  assign current_row = op.element_first ? start_position.row : position_q.row;
  assign current_column = op.element_first ? start_position.column : position_q.column;

  // Advance the inner counter, and the outer one at the inner wrap
  always_comb begin
    if (cfg.cfg.fast_row) begin
      advanced = row_next(position_q, op.down);
      if (op.down ? position_q.row_min : position_q.row_max) begin
        advanced = column_next(advanced, op.down);
      end
    end else begin
      advanced = column_next(position_q, op.down);
      if (op.down ? position_q.column_min : position_q.column_max) begin
        advanced = row_next(advanced, op.down);
      end
    end
  end

  assign at_last = op.down ? position_q.row_min && position_q.column_min
                           : position_q.row_max && position_q.column_max;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      visiting_q <= 1'b0;
      position_q <= START_UP;
    end else if (ctl.flush || !ctl.active[MEM_INDEX]) begin
      visiting_q <= 1'b0;
    end else if (take && op.element_first) begin
      visiting_q <= 1'b1;
      position_q <= op.step ? second_position : start_position;
    end else if (issue && op.step) begin
      visiting_q <= !at_last;
      position_q <= advanced;
    end
  end

  // Form the word address and the background word
  if (COL_WIDTH > 0) begin : g_column
    assign address = {current_row, current_column};
  end else begin : g_no_column
    assign address = current_row;
  end

  assign flip = op.invert ^ background_flip(op.tag.background, current_row[0], current_column[0]);
  assign word = BACKGROUND_BASE[op.tag.background] ^ {DATA_WIDTH{flip}};

  // Register the memory pins
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test_en_q <= 1'b0;
      ce_q      <= 1'b0;
      we_q      <= 1'b0;
      address_q <= '0;
      wdata_q   <= '0;
    end else begin
      test_en_q <= ctl.test_en[MEM_INDEX];
      ce_q      <= issue;
      we_q      <= issue && op.write;
      if (issue) address_q <= address;
      if (issue && op.write) wdata_q <= word;
    end
  end

  assign mem_test_en = test_en_q;
  assign mem_ce      = ce_q;
  assign mem_we      = we_q;
  assign mem_addr    = ADDR_LANE'(address_q);
  assign mem_wdata   = DATA_LANE'(wdata_q);

  // Carry each read to its compare
  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) begin
      read_q <= '0;
    end else begin
      read_q <= {read_q[STAGES-2:0], issue && !op.write};
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      info_q[0].tag    <= op.tag;
      info_q[0].row    <= current_row;
      info_q[0].column <= current_column;
      info_q[0].flip   <= flip;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      info_q[stage] <= info_q[stage-1];
    end
  end

  // Register the returned word
  always_ff @(posedge clk) begin
    if (read_q[READ_LATENCY]) rdata_q <= mem_rdata[DATA_WIDTH-1:0];
  end

  // Compare against the background
  assign compare_info = info_q[COMPARE_STAGE];
  assign expected = BACKGROUND_BASE[compare_info.tag.background] ^ {DATA_WIDTH{compare_info.flip}};
  assign difference = rdata_q ^ expected;
  assign failing = read_q[COMPARE_STAGE] && (difference != '0);

  // Find the spares that serve the failing bits
  always_comb begin
    io_cover = '0;
    for (int slot = 0; slot < MAX_SPARES; slot++) begin
      io_bits[slot] = word_t'(1) << repair_q.io_index[slot][IO_WIDTH-1:0];
      io_live[slot] = repair_q.io_en[slot];
      for (int lower = 0; lower < slot; lower++) begin
        if (repair_q.io_en[lower] && repair_q.io_index[lower] == repair_q.io_index[slot]) begin
          io_live[slot] = 1'b0;
        end
      end
      io_hit[slot] = io_live[slot] && (difference & io_bits[slot]) != '0;
      if (io_live[slot]) io_cover = io_cover | io_bits[slot];
    end
    uncovered = (difference & ~io_cover) != '0;

    row_hit   = '0;
    for (int slot = MAX_SPARES - 1; slot >= 0; slot--) begin
      if (repair_q.row_en[slot] && repair_q.row_addr[slot][ROW_WIDTH-1:0] == compare_info.row) begin
        row_hit = '0;
        row_hit[slot] = 1'b1;
      end
    end
  end

  // Register the fail event and the marks
  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) begin
      fail_q     <= 1'b0;
      mark_row_q <= '0;
      mark_io_q  <= '0;
    end else begin
      fail_q     <= failing;
      mark_io_q  <= (failing && compare_info.tag.retest) ? io_hit : '0;
      mark_row_q <= (failing && compare_info.tag.retest && uncovered) ? row_hit : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (failing) begin
      fail_tag_q    <= compare_info.tag;
      fail_row_q    <= compare_info.row;
      fail_column_q <= compare_info.column;
      fail_mask_q   <= difference;
    end
  end

  assign mem.fail = '{
          valid: fail_q,
          tag: fail_tag_q,
          row: MAX_ROW_WIDTH'(fail_row_q),
          column: MAX_COL_WIDTH'(fail_column_q),
          mask: MAX_DATA_WIDTH'(fail_mask_q)
      };
  assign mem.mark_row = mark_row_q;
  assign mem.mark_io = mark_io_q;

  // Select the repair setting of the pass
  always_comb begin
    case (ctl.repair_mode[MEM_INDEX])
      REPAIR_OFF: pass_repair = '0;
      REPAIR_SOLUTION: pass_repair = mem.solution;
      default: pass_repair = cfg.repair_regs[MEM_INDEX];
    endcase
  end

  // Follow the registers outside test mode and hold the pass value in it
  // A load wins over test_en low, because the controller loads the committed
  // value in the last cycle of a repair session as test mode ends.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repair_q <= own_repair(cfg.repair_regs[MEM_INDEX]);
    end else if (ctl.load_repair[MEM_INDEX]) begin
      repair_q <= own_repair(pass_repair);
    end else if (!ctl.test_en[MEM_INDEX]) begin
      repair_q <= own_repair(cfg.repair_regs[MEM_INDEX]);
    end
  end

  // Place the repair setting in the flat lanes
  always_comb begin
    repair_row_en   = repair_q.row_en;
    repair_io_en    = repair_q.io_en;
    repair_row_addr = '0;
    repair_io_index = '0;
    for (int slot = 0; slot < MAX_SPARES; slot++) begin
      repair_row_addr[slot*ROW_LANE+:ROW_LANE] = ROW_LANE'(repair_q.row_addr[slot][ROW_WIDTH-1:0]);
      repair_io_index[slot*IO_LANE+:IO_LANE]   = IO_LANE'(repair_q.io_index[slot][IO_WIDTH-1:0]);
    end
  end

endmodule
