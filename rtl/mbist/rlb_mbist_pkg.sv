// Rancocas SRAM BIST shared definitions

package rlb_mbist_pkg;

  // Build limits
  localparam int MAX_MEMS = 8;
  localparam int LANE_WIDTH = 16;
  localparam int MAX_ROWS = 4096;
  localparam int MIN_DATA_WIDTH = 4;
  localparam int MAX_DATA_WIDTH = 64;
  localparam int MAX_SPARES = 2;
  localparam int MAX_READ_LATENCY = 2;

  // Widths at the build limits
  localparam int MAX_ROW_WIDTH = 12;
  localparam int MAX_COL_WIDTH = 3;
  localparam int MAX_IO_WIDTH = 6;
  localparam int WORD_COUNT_WIDTH = 16;
  localparam int MEM_INDEX_WIDTH = 3;

  // Algorithm table and operation stream
  localparam int ALGO_ENTRIES = 16;
  localparam int ALGO_LENGTH_WIDTH = 5;
  localparam int ELEMENT_WIDTH = 4;
  localparam int MAX_OPS = 8;
  localparam int OP_INDEX_WIDTH = 3;
  localparam int PAUSE_WIDTH = 32;

  // Backgrounds: solid, checkerboard, row stripe, column stripe, then bit index k
  localparam int NUM_FIXED_BG = 4;
  localparam int MAX_BIT_BG = 6;
  localparam int NUM_BACKGROUNDS = NUM_FIXED_BG + MAX_BIT_BG;
  localparam int BG_WIDTH = 4;
  localparam int BG_SOLID = 0;
  localparam int BG_CHECKER = 1;
  localparam int BG_ROW_STRIPE = 2;
  localparam int BG_COL_STRIPE = 3;
  localparam int BG_BIT_INDEX = 4;

  // Rounds, log and counters
  localparam int ROUND_WIDTH = 3;
  localparam int LOG_ENTRIES = 16;
  localparam int LOG_COUNT_WIDTH = 5;
  localparam int FAIL_COUNT_WIDTH = 32;
  localparam int SPARE_COUNT_WIDTH = 2;

  // Session timing, cycles from a start's request cycle R to its cycle B
  localparam int START_TO_BEGIN = 4;

  // Per-memory parameter vectors, one 16-bit lane per memory
  typedef logic [MAX_MEMS*LANE_WIDTH-1:0] mem_params_t;

  // Read lane m of a parameter vector
  function automatic int lane(input mem_params_t params, input int m);
    return int'(params[m*LANE_WIDTH+:LANE_WIDTH]);
  endfunction

  // Bits to address v values, at least one
  function automatic int index_bits(input int v);
    return (v > 2) ? $clog2(v) : 1;
  endfunction

  // Largest lane among the first num memories
  function automatic int max_lane(input mem_params_t params, input int num);
    int result = 0;
    for (int m = 0; m < num; m++) begin
      if (lane(params, m) > result) result = lane(params, m);
    end
    return result;
  endfunction

  // Row address bits of a memory
  function automatic int row_bits(input int rows);
    return index_bits(rows);
  endfunction

  // Column address bits of a memory
  function automatic int col_bits(input int col_mux);
    return (col_mux > 1) ? $clog2(col_mux) : 0;
  endfunction

  // Widest row address of the build
  function automatic int build_row_width(input mem_params_t rows, input int num);
    int result = 1;
    for (int m = 0; m < num; m++) begin
      if (row_bits(lane(rows, m)) > result) result = row_bits(lane(rows, m));
    end
    return result;
  endfunction

  // Widest word address of the build
  function automatic int build_addr_width(input mem_params_t rows, input mem_params_t col_mux,
                                          input int num);
    int result = 1;
    for (int m = 0; m < num; m++) begin
      if (row_bits(lane(rows, m)) + col_bits(lane(col_mux, m)) > result) begin
        result = row_bits(lane(rows, m)) + col_bits(lane(col_mux, m));
      end
    end
    return result;
  endfunction

  // Bit-index backgrounds of a word width
  function automatic int bit_backgrounds(input int data_width);
    return $clog2(data_width);
  endfunction

  // Analyzers of a spare configuration, C(rows + ios, rows)
  function automatic int num_analyzers(input int spare_rows, input int spare_ios);
    int result = 1;
    for (int k = 1; k <= spare_ios; k++) begin
      result = result * (spare_rows + k) / k;
    end
    return result;
  endfunction

  // Algorithm element
  typedef struct packed {
    logic [MAX_OPS-1:0] invert;
    logic [MAX_OPS-1:0] write;
    logic [OP_INDEX_WIDTH-1:0] nops;
    logic down;
    logic pause;
  } element_t;

  // March C-: up(w0); up(r0,w1); up(r1,w0); down(r0,w1); down(r1,w0); up(r0)
  localparam logic [31:0] MARCH_C_MINUS[6] = '{
      32'h0001_0000,
      32'h000C_0004,
      32'h0006_0004,
      32'h000C_0006,
      32'h0006_0006,
      32'h0000_0000
  };
  localparam int MARCH_C_MINUS_LENGTH = 6;

  // Register word of an element and back
  function automatic element_t element_from_word(input logic [31:0] word);
    element_t element;
    element.pause = word[0];
    element.down  = word[1];
    element.nops  = word[4:2];
    for (int k = 0; k < MAX_OPS; k++) begin
      element.write[k]  = word[16+2*k];
      element.invert[k] = word[17+2*k];
    end
    return element;
  endfunction

  function automatic logic [31:0] element_to_word(input element_t element);
    logic [31:0] word = '0;
    word[0]   = element.pause;
    word[1]   = element.down;
    word[4:2] = element.nops;
    for (int k = 0; k < MAX_OPS; k++) begin
      word[16+2*k] = element.write[k];
      word[17+2*k] = element.invert[k];
    end
    return word;
  endfunction

  // Shadowed session configuration
  typedef struct packed {
    logic [MAX_MEMS-1:0] mem_select;
    logic analysis_en;
    logic serial;
    logic fast_row;
    logic [ALGO_LENGTH_WIDTH-1:0] algo_length;
    logic [NUM_BACKGROUNDS-1:0] background;
    logic [PAUSE_WIDTH-1:0] pause_cycles;
  } session_cfg_t;

  // Repair setting of one memory, spare slots at the build limits
  typedef struct packed {
    logic [MAX_SPARES-1:0] row_en;
    logic [MAX_SPARES-1:0][MAX_ROW_WIDTH-1:0] row_addr;
    logic [MAX_SPARES-1:0] io_en;
    logic [MAX_SPARES-1:0][MAX_IO_WIDTH-1:0] io_index;
  } repair_t;

  // Source of a memory's repair outputs
  typedef enum logic [1:0] {
    REPAIR_REGISTERS = 2'd0,
    REPAIR_OFF = 2'd1,
    REPAIR_SOLUTION = 2'd2
  } repair_mode_e;

  // Final state of a memory
  typedef enum logic [2:0] {
    STATE_NOT_TESTED = 3'd0,
    STATE_CLEAN = 3'd1,
    STATE_REPAIRED = 3'd2,
    STATE_UNREPAIRABLE = 3'd3,
    STATE_RETEST_FAILED = 3'd4,
    STATE_FAILED = 3'd5
  } mem_state_e;

  // Outcome of one memory as MEM_STATUS shows it
  typedef struct packed {
    logic [MAX_SPARES-1:0] bad_ios;
    logic [MAX_SPARES-1:0] bad_rows;
    logic [SPARE_COUNT_WIDTH-1:0] ios_used;
    logic [SPARE_COUNT_WIDTH-1:0] rows_used;
    mem_state_e state;
  } mem_result_t;

  // Tags that travel with an operation to its fail event
  typedef struct packed {
    logic retest;
    logic [ROUND_WIDTH-1:0] round;
    logic [BG_WIDTH-1:0] background;
    logic [ELEMENT_WIDTH-1:0] element;
    logic [OP_INDEX_WIDTH-1:0] operation;
  } tag_t;

  // Fail event of one memory
  typedef struct packed {
    logic valid;
    tag_t tag;
    logic [MAX_ROW_WIDTH-1:0] row;
    logic [MAX_COL_WIDTH-1:0] column;
    logic [MAX_DATA_WIDTH-1:0] mask;
  } fail_event_t;

  // Fail log entry
  typedef struct packed {
    logic [MEM_INDEX_WIDTH-1:0] mem;
    tag_t tag;
    logic [MAX_ROW_WIDTH-1:0] row;
    logic [MAX_COL_WIDTH-1:0] column;
    logic [MAX_DATA_WIDTH-1:0] mask;
  } log_entry_t;

  // Status flags
  typedef struct packed {
    logic sm_missed;
    logic sm_session;
    logic cfg_err;
    logic aborted;
    logic fail;
    logic pass;
    logic done;
    logic busy;
  } status_t;

  // Start check causes
  localparam int CFG_ERROR_WIDTH = 5;
  localparam int CFG_ERR_MEM_SELECT = 0;
  localparam int CFG_ERR_ALGO_LENGTH = 1;
  localparam int CFG_ERR_BACKGROUND = 2;
  localparam int CFG_ERR_PAUSE = 3;
  localparam int CFG_ERR_NO_READ = 4;

  // Interrupt events
  localparam int IRQ_WIDTH = 6;
  localparam int IRQ_DONE = 0;
  localparam int IRQ_FAIL = 1;
  localparam int IRQ_ABORT = 2;
  localparam int IRQ_CFG_ERR = 3;
  localparam int IRQ_START_IGNORED = 4;
  localparam int IRQ_LOG_DROP = 5;

  // Register map
  localparam int APB_ADDR_WIDTH = 16;
  localparam int APB_DATA_WIDTH = 32;
  localparam logic [31:0] BLOCK_ID = 32'h524C_4D42;
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_BUILD = 16'h0004;
  localparam logic [15:0] ADDR_CTRL = 16'h0020;
  localparam logic [15:0] ADDR_STATUS = 16'h0024;
  localparam logic [15:0] ADDR_CFG_ERROR = 16'h0028;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h0030;
  localparam logic [15:0] ADDR_IRQ_ENABLE = 16'h0034;
  localparam logic [15:0] ADDR_SESSION_CFG = 16'h0040;
  localparam logic [15:0] ADDR_BACKGROUND = 16'h0044;
  localparam logic [15:0] ADDR_PAUSE_CYCLES = 16'h0048;
  localparam logic [15:0] ADDR_LOG_HEAD0 = 16'h0050;
  localparam logic [15:0] ADDR_LOG_HEAD1 = 16'h0054;
  localparam logic [15:0] ADDR_LOG_MASK_LO = 16'h0058;
  localparam logic [15:0] ADDR_LOG_MASK_HI = 16'h005C;
  localparam logic [15:0] ADDR_LOG_COUNT = 16'h0060;
  localparam logic [15:0] ADDR_LOG_DROPPED = 16'h0064;
  localparam logic [15:0] ADDR_LOG_POP = 16'h0068;
  localparam logic [15:0] ADDR_ALGO = 16'h0080;
  localparam logic [15:0] ADDR_MEM_STATUS = 16'h0100;
  localparam logic [15:0] ADDR_MEM_FAILS = 16'h0104;
  localparam logic [15:0] ADDR_MEM_GEOM0 = 16'h0108;
  localparam logic [15:0] ADDR_MEM_GEOM1 = 16'h010C;
  localparam logic [15:0] ADDR_REPAIR_ROW = 16'h0200;
  localparam logic [15:0] ADDR_REPAIR_IO = 16'h0208;
  localparam int MEM_STRIDE = 16;

  // Register fields
  localparam int CTRL_START_BIT = 0;
  localparam int CTRL_ABORT_BIT = 1;
  localparam int CTRL_LOCK_BIT = 8;
  localparam int SESSION_ANALYSIS_BIT = 8;
  localparam int SESSION_SERIAL_BIT = 9;
  localparam int SESSION_FAST_ROW_BIT = 10;
  localparam int SESSION_ALGO_LENGTH_LSB = 16;
  localparam int BACKGROUND_BIT_INDEX_LSB = 8;
  localparam int REPAIR_ROW_EN_BIT = 31;
  localparam int REPAIR_IO_STRIDE = 8;
  localparam int REPAIR_IO_EN_BIT = 7;

endpackage
