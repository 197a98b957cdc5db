// Rancocas SRAM BIST register file

module rlb_mbist_regfile
  import rlb_mbist_pkg::*;
#(
    parameter int NUM_MEMS = 1,
    parameter mem_params_t MEM_ROWS = mem_params_t'(64),
    parameter mem_params_t MEM_COL_MUX = mem_params_t'(4),
    parameter mem_params_t MEM_DATA_WIDTH = mem_params_t'(32),
    parameter mem_params_t MEM_SPARE_ROWS = mem_params_t'(1),
    parameter mem_params_t MEM_SPARE_IOS = mem_params_t'(1),
    parameter mem_params_t MEM_READ_LATENCY = mem_params_t'(1)
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            repair_rst_n,
    // APB4 slave
    // Byte lanes of paddr are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     [  APB_ADDR_WIDTH-1:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                            psel,
    input  logic                                            penable,
    input  logic                                            pwrite,
    input  logic                     [  APB_DATA_WIDTH-1:0] pwdata,
    input  logic                     [APB_DATA_WIDTH/8-1:0] pstrb,
    // Protection attributes are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     [                 2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     [  APB_DATA_WIDTH-1:0] prdata,
    output logic                                            pready,
    output logic                                            pslverr,
    output logic                                            irq,
    // Unit interfaces
           rlb_mbist_cfg_if.regfile                         cfg,
           rlb_mbist_stat_if.regfile                        stat,
           rlb_mbist_log_if.regfile                         log,
           rlb_mbist_fail_if.sink                           fails
);

  // Word layout
  localparam int WORD_WIDTH = APB_DATA_WIDTH;
  localparam int BYTE_WIDTH = 8;
  localparam int STRB_WIDTH = WORD_WIDTH / BYTE_WIDTH;
  localparam int WORD_SHIFT = $clog2(STRB_WIDTH);

  // Algorithm table window, one word per entry
  localparam int ALGO_INDEX_WIDTH = $clog2(ALGO_ENTRIES);
  localparam int ALGO_REGION_LSB = WORD_SHIFT + ALGO_INDEX_WIDTH;
  localparam logic [APB_ADDR_WIDTH-1:ALGO_REGION_LSB] ALGO_REGION =
      ADDR_ALGO[APB_ADDR_WIDTH-1:ALGO_REGION_LSB];

  // Per-memory windows, four words per memory
  localparam int MEM_WORD_WIDTH = $clog2(MEM_STRIDE) - WORD_SHIFT;
  localparam int MEM_FIELD_LSB = WORD_SHIFT + MEM_WORD_WIDTH;
  localparam int MEM_REGION_LSB = MEM_FIELD_LSB + MEM_INDEX_WIDTH;
  localparam logic [APB_ADDR_WIDTH-1:MEM_REGION_LSB] RESULT_REGION =
      ADDR_MEM_STATUS[APB_ADDR_WIDTH-1:MEM_REGION_LSB];
  localparam logic [APB_ADDR_WIDTH-1:MEM_REGION_LSB] REPAIR_REGION =
      ADDR_REPAIR_ROW[APB_ADDR_WIDTH-1:MEM_REGION_LSB];
  localparam logic [MEM_WORD_WIDTH-1:0] WORD_MEM_STATUS =
      ADDR_MEM_STATUS[WORD_SHIFT+:MEM_WORD_WIDTH];
  localparam logic [MEM_WORD_WIDTH-1:0] WORD_MEM_FAILS = ADDR_MEM_FAILS[WORD_SHIFT+:MEM_WORD_WIDTH];
  localparam logic [MEM_WORD_WIDTH-1:0] WORD_MEM_GEOM0 = ADDR_MEM_GEOM0[WORD_SHIFT+:MEM_WORD_WIDTH];
  localparam logic [MEM_WORD_WIDTH-1:0] WORD_MEM_GEOM1 = ADDR_MEM_GEOM1[WORD_SHIFT+:MEM_WORD_WIDTH];
  localparam logic [MEM_WORD_WIDTH-1:0] WORD_REPAIR_IO = ADDR_REPAIR_IO[WORD_SHIFT+:MEM_WORD_WIDTH];
  localparam logic [MEM_WORD_WIDTH-1:0] WORD_REPAIR_RESERVED = WORD_REPAIR_IO + 1'b1;

  // Build constants
  localparam int MAX_RL = max_lane(MEM_READ_LATENCY, NUM_MEMS);
  localparam int DATA_WIDTH = max_lane(MEM_DATA_WIDTH, NUM_MEMS);
  localparam int NUM_BIT_BG = bit_backgrounds(DATA_WIDTH);
  localparam logic [WORD_WIDTH-1:0] BUILD_VALUE = {
    3'd0,
    5'(LOG_ENTRIES),
    3'd0,
    5'(ALGO_ENTRIES),
    1'b0,
    3'(NUM_BIT_BG),
    2'd0,
    2'(MAX_RL),
    4'd0,
    4'(NUM_MEMS)
  };

  // SESSION_CFG and BACKGROUND fields
  localparam int MEM_SELECT_LSB = 0;
  localparam int FIXED_BG_LSB = 0;
  localparam logic [MAX_MEMS-1:0] MEM_MASK = MAX_MEMS'((16'd1 << NUM_MEMS) - 16'd1);
  localparam logic [MAX_BIT_BG-1:0] BIT_BG_MASK = MAX_BIT_BG'((16'd1 << NUM_BIT_BG) - 16'd1);
  localparam logic [NUM_BACKGROUNDS-1:0] BACKGROUND_MASK = {BIT_BG_MASK, NUM_FIXED_BG'('1)};
  localparam logic [NUM_BACKGROUNDS-1:0] BACKGROUND_RESET = {
    BIT_BG_MASK, NUM_FIXED_BG'(1 << BG_SOLID)
  };

  // LOG_HEAD0 and LOG_HEAD1 fields
  localparam int HEAD_RETEST_BIT = 3;
  localparam int HEAD_ROUND_LSB = 4;
  localparam int HEAD_BACKGROUND_LSB = 8;
  localparam int HEAD_ELEMENT_LSB = 12;
  localparam int HEAD_OPERATION_LSB = 16;
  localparam int HEAD_VALID_BIT = 31;
  localparam int HEAD_COLUMN_LSB = 16;

  // MEM_STATUS fields
  localparam int ROWS_USED_LSB = 4;
  localparam int IOS_USED_LSB = 8;
  localparam int BAD_ROWS_LSB = 12;
  localparam int BAD_IOS_LSB = 16;

  // MEM_GEOM0 and MEM_GEOM1 fields
  localparam int GEOM_ROWS_LSB = 0;
  localparam int GEOM_ROWS_WIDTH = 13;
  localparam int GEOM_COL_MUX_LSB = 16;
  localparam int GEOM_COL_MUX_WIDTH = 4;
  localparam int GEOM_DW_LSB = 24;
  localparam int GEOM_DW_WIDTH = 7;
  localparam int GEOM_SR_LSB = 0;
  localparam int GEOM_SI_LSB = 4;
  localparam int GEOM_SPARE_WIDTH = 2;
  localparam int GEOM_RL_LSB = 8;
  localparam int GEOM_RL_WIDTH = 2;

  // Reset session configuration, an in-field go/no-go run of March C-
  function automatic session_cfg_t session_reset();
    session_cfg_t s;
    s = '0;
    s.mem_select = MEM_MASK;
    s.algo_length = ALGO_LENGTH_WIDTH'(MARCH_C_MINUS_LENGTH);
    s.background = BACKGROUND_RESET;
    return s;
  endfunction

  localparam session_cfg_t SESSION_RESET = session_reset();

  // Register view of a memory's repair setting
  function automatic logic [WORD_WIDTH-1:0] repair_row_word(input logic enable,
                                                            input logic [MAX_ROW_WIDTH-1:0] row);
    logic [WORD_WIDTH-1:0] w;
    w = '0;
    w[0+:MAX_ROW_WIDTH] = row;
    w[REPAIR_ROW_EN_BIT] = enable;
    return w;
  endfunction

  function automatic logic [WORD_WIDTH-1:0] repair_io_word(
      input logic [MAX_SPARES-1:0] enable, input logic [MAX_SPARES-1:0][MAX_IO_WIDTH-1:0] index);
    logic [WORD_WIDTH-1:0] w;
    w = '0;
    for (int s = 0; s < MAX_SPARES; s++) begin
      w[s*REPAIR_IO_STRIDE+:MAX_IO_WIDTH] = index[s];
      w[s*REPAIR_IO_STRIDE+REPAIR_IO_EN_BIT] = enable[s];
    end
    return w;
  endfunction

  // Implemented repair slots and bits of memory m
  function automatic repair_t repair_mask(input int m);
    repair_t mask;
    mask = '0;
    for (int s = 0; s < MAX_SPARES; s++) begin
      if (s < lane(MEM_SPARE_ROWS, m)) begin
        mask.row_en[s]   = 1'b1;
        mask.row_addr[s] = MAX_ROW_WIDTH'((32'd1 << row_bits(lane(MEM_ROWS, m))) - 32'd1);
      end
      if (s < lane(MEM_SPARE_IOS, m)) begin
        mask.io_en[s] = 1'b1;
        mask.io_index[s] = MAX_IO_WIDTH'((32'd1 << index_bits(lane(MEM_DATA_WIDTH, m))) - 32'd1);
      end
    end
    return mask;
  endfunction

  // Geometry words of memory m
  function automatic logic [WORD_WIDTH-1:0] geom0_word(input int m);
    logic [WORD_WIDTH-1:0] w;
    w = '0;
    w[GEOM_ROWS_LSB+:GEOM_ROWS_WIDTH] = GEOM_ROWS_WIDTH'(lane(MEM_ROWS, m));
    w[GEOM_COL_MUX_LSB+:GEOM_COL_MUX_WIDTH] = GEOM_COL_MUX_WIDTH'(lane(MEM_COL_MUX, m));
    w[GEOM_DW_LSB+:GEOM_DW_WIDTH] = GEOM_DW_WIDTH'(lane(MEM_DATA_WIDTH, m));
    return w;
  endfunction

  function automatic logic [WORD_WIDTH-1:0] geom1_word(input int m);
    logic [WORD_WIDTH-1:0] w;
    w = '0;
    w[GEOM_SR_LSB+:GEOM_SPARE_WIDTH] = GEOM_SPARE_WIDTH'(lane(MEM_SPARE_ROWS, m));
    w[GEOM_SI_LSB+:GEOM_SPARE_WIDTH] = GEOM_SPARE_WIDTH'(lane(MEM_SPARE_IOS, m));
    w[GEOM_RL_LSB+:GEOM_RL_WIDTH] = GEOM_RL_WIDTH'(lane(MEM_READ_LATENCY, m));
    return w;
  endfunction

  // One select per register word
  typedef struct packed {
    logic id;
    logic build;
    logic ctrl;
    logic status;
    logic cfg_error;
    logic irq_status;
    logic irq_enable;
    logic session_cfg;
    logic background;
    logic pause_cycles;
    logic log_head0;
    logic log_head1;
    logic log_mask_lo;
    logic log_mask_hi;
    logic log_count;
    logic log_dropped;
    logic log_pop;
    logic [ALGO_ENTRIES-1:0] algo;
    logic [NUM_MEMS-1:0] mem_status;
    logic [NUM_MEMS-1:0] mem_fails;
    logic [NUM_MEMS-1:0] mem_geom0;
    logic [NUM_MEMS-1:0] mem_geom1;
    logic [NUM_MEMS-1:0][MAX_SPARES-1:0] repair_row;
    logic [NUM_MEMS-1:0] repair_io;
    logic [NUM_MEMS-1:0] repair_reserved;
  } reg_hit_t;

  logic                                                             setup;
  logic                                                             decision;
  logic                                                             access;
  logic                                                             write_q;
  logic         [APB_ADDR_WIDTH-1:WORD_SHIFT]                       addr_q;
  logic         [             WORD_WIDTH-1:0]                       wdata_q;
  logic         [             STRB_WIDTH-1:0]                       strb_q;

  logic         [         APB_ADDR_WIDTH-1:0]                       word_address;
  logic         [        MEM_INDEX_WIDTH-1:0]                       mem_field;
  logic         [         MEM_WORD_WIDTH-1:0]                       mem_word;
  logic                                                             result_region;
  logic                                                             repair_region;
  reg_hit_t                                                         hit;
  logic                                                             mapped;
  logic                                                             guarded_hit;
  logic                                                             repair_hit;
  logic                                                             refused;
  logic                                                             write_ok;
  logic                                                             read_ok;
  logic         [             WORD_WIDTH-1:0]                       byte_mask;
  logic         [             WORD_WIDTH-1:0]                       write_bits;

  logic                                                             lock;
  logic         [              IRQ_WIDTH-1:0]                       irq_events;
  logic         [              IRQ_WIDTH-1:0]                       irq_status;
  logic         [              IRQ_WIDTH-1:0]                       irq_enable;
  logic         [              IRQ_WIDTH-1:0]                       irq_clear;
  logic                                                             irq_q;

  session_cfg_t                                                     staging;
  session_cfg_t                                                     staging_next;
  logic         [             WORD_WIDTH-1:0]                       session_view;
  logic         [             WORD_WIDTH-1:0]                       background_view;
  element_t     [           ALGO_ENTRIES-1:0]                       algorithm;

  logic                                                             commit_ok;
  logic         [               NUM_MEMS-1:0]                       fail_valid;
  logic         [             WORD_WIDTH-1:0]                       mem_status_word [NUM_MEMS];
  logic         [               NUM_MEMS-1:0][FAIL_COUNT_WIDTH-1:0] fail_counts;
  repair_t      [               NUM_MEMS-1:0]                       repair_regs;
  logic         [             WORD_WIDTH-1:0]                       mem_geom0_word  [NUM_MEMS];
  logic         [             WORD_WIDTH-1:0]                       mem_geom1_word  [NUM_MEMS];
  logic         [             MAX_SPARES-1:0][      WORD_WIDTH-1:0] repair_row_view [NUM_MEMS];
  logic         [             WORD_WIDTH-1:0]                       repair_io_view  [NUM_MEMS];

  logic                                                             log_valid;
  logic         [             WORD_WIDTH-1:0]                       log_head0_word;
  logic         [             WORD_WIDTH-1:0]                       log_head1_word;
  logic         [             WORD_WIDTH-1:0]                       read_data;
  logic                                                             ready_q;
  logic                                                             error_q;
  logic         [             WORD_WIDTH-1:0]                       rdata_q;

  // Take a setup cycle only while no access is open
  // A setup cycle in the decision cycle of an access breaks the APB protocol. It is ignored,
  // so the open access completes as addressed.
  assign setup = psel && !penable && !decision;

  // Mark the decision cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decision <= 1'b0;
      write_q  <= 1'b0;
    end else begin
      decision <= setup;
      if (setup) write_q <= pwrite;
    end
  end

  // Capture the request at setup
  always_ff @(posedge clk) begin
    if (setup) begin
      addr_q  <= paddr[APB_ADDR_WIDTH-1:WORD_SHIFT];
      wdata_q <= pwdata;
      strb_q  <= pstrb;
    end
  end

  // Ignore a decision cycle in which rst_n is low
  // The decision flop clears only at the end of the first reset cycle, and no transfer may
  // act in that cycle.
  assign access = decision && rst_n;

  // Decode the registered address
  assign word_address = {addr_q, WORD_SHIFT'(0)};
  assign mem_field = addr_q[MEM_FIELD_LSB+:MEM_INDEX_WIDTH];
  assign mem_word = addr_q[WORD_SHIFT+:MEM_WORD_WIDTH];
  assign result_region = addr_q[APB_ADDR_WIDTH-1:MEM_REGION_LSB] == RESULT_REGION;
  assign repair_region = addr_q[APB_ADDR_WIDTH-1:MEM_REGION_LSB] == REPAIR_REGION;

  always_comb begin
    hit = '0;
    case (word_address)
      ADDR_ID: hit.id = 1'b1;
      ADDR_BUILD: hit.build = 1'b1;
      ADDR_CTRL: hit.ctrl = 1'b1;
      ADDR_STATUS: hit.status = 1'b1;
      ADDR_CFG_ERROR: hit.cfg_error = 1'b1;
      ADDR_IRQ_STATUS: hit.irq_status = 1'b1;
      ADDR_IRQ_ENABLE: hit.irq_enable = 1'b1;
      ADDR_SESSION_CFG: hit.session_cfg = 1'b1;
      ADDR_BACKGROUND: hit.background = 1'b1;
      ADDR_PAUSE_CYCLES: hit.pause_cycles = 1'b1;
      ADDR_LOG_HEAD0: hit.log_head0 = 1'b1;
      ADDR_LOG_HEAD1: hit.log_head1 = 1'b1;
      ADDR_LOG_MASK_LO: hit.log_mask_lo = 1'b1;
      ADDR_LOG_MASK_HI: hit.log_mask_hi = 1'b1;
      ADDR_LOG_COUNT: hit.log_count = 1'b1;
      ADDR_LOG_DROPPED: hit.log_dropped = 1'b1;
      ADDR_LOG_POP: hit.log_pop = 1'b1;
      default: ;
    endcase
    for (int e = 0; e < ALGO_ENTRIES; e++) begin
      hit.algo[e] = addr_q[APB_ADDR_WIDTH-1:ALGO_REGION_LSB] == ALGO_REGION &&
          addr_q[WORD_SHIFT+:ALGO_INDEX_WIDTH] == ALGO_INDEX_WIDTH'(e);
    end
    for (int m = 0; m < NUM_MEMS; m++) begin
      if (mem_field == MEM_INDEX_WIDTH'(m)) begin
        hit.mem_status[m] = result_region && mem_word == WORD_MEM_STATUS;
        hit.mem_fails[m]  = result_region && mem_word == WORD_MEM_FAILS;
        hit.mem_geom0[m]  = result_region && mem_word == WORD_MEM_GEOM0;
        hit.mem_geom1[m]  = result_region && mem_word == WORD_MEM_GEOM1;
        for (int s = 0; s < MAX_SPARES; s++) begin
          hit.repair_row[m][s] = repair_region && mem_word == MEM_WORD_WIDTH'(s);
        end
        hit.repair_io[m] = repair_region && mem_word == WORD_REPAIR_IO;
        hit.repair_reserved[m] = repair_region && mem_word == WORD_REPAIR_RESERVED;
      end
    end
  end

  // Refuse unmapped, locked, busy and repair-reset targets
  assign mapped = |hit;
  assign repair_hit = |{hit.repair_row, hit.repair_io};
  assign guarded_hit = hit.session_cfg || hit.background || hit.pause_cycles || |hit.algo ||
      repair_hit;
  assign refused = !mapped || (repair_hit && !repair_rst_n) ||
      (write_q && lock && (hit.ctrl || guarded_hit)) ||
      (write_q && stat.status.busy && guarded_hit);
  assign write_ok = access && write_q && !refused;
  assign read_ok = access && !write_q && !refused;

  // Expand the byte strobes
  always_comb begin
    for (int b = 0; b < STRB_WIDTH; b++) begin
      byte_mask[b*BYTE_WIDTH+:BYTE_WIDTH] = {BYTE_WIDTH{strb_q[b]}};
    end
  end

  assign write_bits = wdata_q & byte_mask;

  // Forward commands in the decision cycle
  assign stat.apb_start = write_ok && hit.ctrl && write_bits[CTRL_START_BIT];
  assign stat.apb_abort = write_ok && hit.ctrl && write_bits[CTRL_ABORT_BIT];
  assign log.pop = write_ok && hit.log_pop && write_bits[0];

  // Set the lock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock <= 1'b0;
    end else if (write_ok && hit.ctrl && write_bits[CTRL_LOCK_BIT]) begin
      lock <= 1'b1;
    end
  end

  // Build the staged session words
  always_comb begin
    session_view = '0;
    session_view[MEM_SELECT_LSB+:MAX_MEMS] = staging.mem_select;
    session_view[SESSION_ANALYSIS_BIT] = staging.analysis_en;
    session_view[SESSION_SERIAL_BIT] = staging.serial;
    session_view[SESSION_FAST_ROW_BIT] = staging.fast_row;
    session_view[SESSION_ALGO_LENGTH_LSB+:ALGO_LENGTH_WIDTH] = staging.algo_length;
    background_view = '0;
    background_view[FIXED_BG_LSB+:NUM_FIXED_BG] = staging.background[0+:NUM_FIXED_BG];
    background_view[BACKGROUND_BIT_INDEX_LSB+:MAX_BIT_BG] =
        staging.background[NUM_FIXED_BG+:MAX_BIT_BG];
  end

  // Merge written bytes into the staged session words
  always_comb begin
    logic [WORD_WIDTH-1:0] word;
    staging_next = staging;
    word = '0;
    if (write_ok && hit.session_cfg) begin
      word = (session_view & ~byte_mask) | write_bits;
      staging_next.mem_select = word[MEM_SELECT_LSB+:MAX_MEMS];
      staging_next.analysis_en = word[SESSION_ANALYSIS_BIT];
      staging_next.serial = word[SESSION_SERIAL_BIT];
      staging_next.fast_row = word[SESSION_FAST_ROW_BIT];
      staging_next.algo_length = word[SESSION_ALGO_LENGTH_LSB+:ALGO_LENGTH_WIDTH];
    end
    if (write_ok && hit.background) begin
      word = (background_view & ~byte_mask) | write_bits;
      staging_next.background = {
        word[BACKGROUND_BIT_INDEX_LSB+:MAX_BIT_BG], word[FIXED_BG_LSB+:NUM_FIXED_BG]
      } & BACKGROUND_MASK;
    end
    if (write_ok && hit.pause_cycles) begin
      staging_next.pause_cycles = (staging.pause_cycles & ~byte_mask) | write_bits;
    end
  end

  // Load the shadow at a winning start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staging <= SESSION_RESET;
      cfg.cfg <= SESSION_RESET;
    end else begin
      staging <= staging_next;
      if (cfg.shadow_load) cfg.cfg <= staging;
    end
  end

  // Write algorithm entries
  always_ff @(posedge clk) begin
    for (int e = 0; e < ALGO_ENTRIES; e++) begin
      if (!rst_n) begin
        algorithm[e] <= element_from_word(e < MARCH_C_MINUS_LENGTH ? MARCH_C_MINUS[e] : '0);
      end else if (write_ok && hit.algo[e]) begin
        algorithm[e] <=
            element_from_word((element_to_word(algorithm[e]) & ~byte_mask) | write_bits);
      end
    end
  end

  always_comb begin
    for (int e = 0; e < ALGO_ENTRIES; e++) cfg.algorithm[e] = algorithm[e];
  end

  // Collect interrupt events
  // LOG_DROP comes from the log, because the controller leaves its event bit undriven.
  assign irq_events = {log.drop, stat.events[IRQ_LOG_DROP-1:0]};
  assign irq_clear  = (write_ok && hit.irq_status) ? write_bits[IRQ_WIDTH-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_events;
      if (write_ok && hit.irq_enable) begin
        irq_enable <= (irq_enable & ~byte_mask[IRQ_WIDTH-1:0]) | write_bits[IRQ_WIDTH-1:0];
      end
      irq_q <= |(irq_status & irq_enable);
    end
  end

  // Commit only outside rst_n
  assign commit_ok = stat.commit && rst_n;

  // Per-memory counters, repair registers and views
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
    localparam repair_t RepairMask = repair_mask(m);
    localparam logic [WORD_WIDTH-1:0] Geom0 = geom0_word(m);
    localparam logic [WORD_WIDTH-1:0] Geom1 = geom1_word(m);

    logic [FAIL_COUNT_WIDTH-1:0] fail_count;
    repair_t repair;
    repair_t repair_next;
    mem_result_t result;

    // Count fail events, cleared by a winning start
    assign fail_valid[m] = fails.fail[m].valid;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fail_count <= '0;
      end else if (stat.session_clear) begin
        fail_count <= '0;
      end else if (fail_valid[m]) begin
        fail_count <= fail_count + 1'b1;
      end
    end

    // Merge written bytes into the repair setting
    always_comb begin
      logic [WORD_WIDTH-1:0] word;
      repair_next = repair;
      word = '0;
      for (int s = 0; s < MAX_SPARES; s++) begin
        if (hit.repair_row[m][s]) begin
          word = (repair_row_word(repair.row_en[s], repair.row_addr[s]) & ~byte_mask) | write_bits;
          repair_next.row_addr[s] = word[0+:MAX_ROW_WIDTH];
          repair_next.row_en[s] = word[REPAIR_ROW_EN_BIT];
        end
      end
      if (hit.repair_io[m]) begin
        word = (repair_io_word(repair.io_en, repair.io_index) & ~byte_mask) | write_bits;
        for (int s = 0; s < MAX_SPARES; s++) begin
          repair_next.io_index[s] = word[s*REPAIR_IO_STRIDE+:MAX_IO_WIDTH];
          repair_next.io_en[s] = word[s*REPAIR_IO_STRIDE+REPAIR_IO_EN_BIT];
        end
      end
    end

    // Hold the repair setting on repair_rst_n alone
    // A commit and a repair reset at the same edge leave the registers zero.
    always_ff @(posedge clk) begin
      if (!repair_rst_n) begin
        repair <= '0;
      end else if (commit_ok && stat.commit_mask[m]) begin
        repair <= stat.commit_value[m] & RepairMask;
      end else if (write_ok && (|hit.repair_row[m] || hit.repair_io[m])) begin
        repair <= repair_next & RepairMask;
      end
    end

    assign repair_regs[m] = repair;
    assign cfg.repair_regs[m] = repair;

    // Build the register views
    assign result = stat.mem_result[m];
    always_comb begin
      mem_status_word[m] = '0;
      mem_status_word[m][0+:$bits(mem_state_e)] = result.state;
      mem_status_word[m][ROWS_USED_LSB+:SPARE_COUNT_WIDTH] = result.rows_used;
      mem_status_word[m][IOS_USED_LSB+:SPARE_COUNT_WIDTH] = result.ios_used;
      mem_status_word[m][BAD_ROWS_LSB+:MAX_SPARES] = result.bad_rows;
      mem_status_word[m][BAD_IOS_LSB+:MAX_SPARES] = result.bad_ios;
    end

    assign fail_counts[m] = fail_count;
    assign mem_geom0_word[m] = Geom0;
    assign mem_geom1_word[m] = Geom1;
    assign repair_io_view[m] = repair_io_word(repair.io_en, repair.io_index);
    for (genvar s = 0; s < MAX_SPARES; s++) begin : g_slot
      assign repair_row_view[m][s] = repair_row_word(repair.row_en[s], repair.row_addr[s]);
    end
  end

  // Show the head entry, zero when the log is empty
  assign log_valid = |log.count;

  always_comb begin
    log_head0_word = '0;
    log_head0_word[0+:MEM_INDEX_WIDTH] = log.head.mem;
    log_head0_word[HEAD_RETEST_BIT] = log.head.tag.retest;
    log_head0_word[HEAD_ROUND_LSB+:ROUND_WIDTH] = log.head.tag.round;
    log_head0_word[HEAD_BACKGROUND_LSB+:BG_WIDTH] = log.head.tag.background;
    log_head0_word[HEAD_ELEMENT_LSB+:ELEMENT_WIDTH] = log.head.tag.element;
    log_head0_word[HEAD_OPERATION_LSB+:OP_INDEX_WIDTH] = log.head.tag.operation;
    log_head0_word[HEAD_VALID_BIT] = 1'b1;
    log_head1_word = '0;
    log_head1_word[0+:MAX_ROW_WIDTH] = log.head.row;
    log_head1_word[HEAD_COLUMN_LSB+:MAX_COL_WIDTH] = log.head.column;
  end

  // Select read data
  always_comb begin
    read_data = '0;
    read_data |= {WORD_WIDTH{hit.id}} & BLOCK_ID;
    read_data |= {WORD_WIDTH{hit.build}} & BUILD_VALUE;
    read_data |= {WORD_WIDTH{hit.ctrl}} & (WORD_WIDTH'(lock) << CTRL_LOCK_BIT);
    read_data |= {WORD_WIDTH{hit.status}} & WORD_WIDTH'(stat.status);
    read_data |= {WORD_WIDTH{hit.cfg_error}} & WORD_WIDTH'(stat.cfg_error);
    read_data |= {WORD_WIDTH{hit.irq_status}} & WORD_WIDTH'(irq_status);
    read_data |= {WORD_WIDTH{hit.irq_enable}} & WORD_WIDTH'(irq_enable);
    read_data |= {WORD_WIDTH{hit.session_cfg}} & session_view;
    read_data |= {WORD_WIDTH{hit.background}} & background_view;
    read_data |= {WORD_WIDTH{hit.pause_cycles}} & staging.pause_cycles;
    read_data |= {WORD_WIDTH{hit.log_head0 && log_valid}} & log_head0_word;
    read_data |= {WORD_WIDTH{hit.log_head1 && log_valid}} & log_head1_word;
    read_data |= {WORD_WIDTH{hit.log_mask_lo && log_valid}} & log.head.mask[0+:WORD_WIDTH];
    read_data |= {WORD_WIDTH{hit.log_mask_hi && log_valid}} & log.head.mask[WORD_WIDTH+:WORD_WIDTH];
    read_data |= {WORD_WIDTH{hit.log_count}} & WORD_WIDTH'(log.count);
    read_data |= {WORD_WIDTH{hit.log_dropped}} & log.dropped;
    for (int e = 0; e < ALGO_ENTRIES; e++) begin
      read_data |= {WORD_WIDTH{hit.algo[e]}} & element_to_word(algorithm[e]);
    end
    for (int m = 0; m < NUM_MEMS; m++) begin
      read_data |= {WORD_WIDTH{hit.mem_status[m]}} & mem_status_word[m];
      read_data |= {WORD_WIDTH{hit.mem_fails[m]}} & fail_counts[m];
      read_data |= {WORD_WIDTH{hit.mem_geom0[m]}} & mem_geom0_word[m];
      read_data |= {WORD_WIDTH{hit.mem_geom1[m]}} & mem_geom1_word[m];
      for (int s = 0; s < MAX_SPARES; s++) begin
        read_data |= {WORD_WIDTH{hit.repair_row[m][s]}} & repair_row_view[m][s];
      end
      read_data |= {WORD_WIDTH{hit.repair_io[m]}} & repair_io_view[m];
    end
  end

  // Register the response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      ready_q <= access;
      error_q <= access && refused;
      rdata_q <= read_ok ? read_data : '0;
    end
  end

  assign pready  = ready_q;
  assign pslverr = error_q;
  assign prdata  = rdata_q;
  assign irq     = irq_q;

endmodule
