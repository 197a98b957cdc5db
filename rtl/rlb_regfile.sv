// Rancocas-LBIST register file

module rlb_regfile
  import rlb_pkg::*;
#(
    parameter int NUM_CHAINS = 64,
    parameter int MAX_CHAIN_LENGTH = 512,
    parameter int LONGEST_CHAIN = MAX_CHAIN_LENGTH,
    parameter int NUM_CHANNELS = 4,
    parameter int PRPG_WIDTH = 32,
    parameter int DECOMP_WIDTH = 64,
    parameter int MISR_WIDTH = 32,
    parameter int NUM_DOMAINS = 8,
    parameter int NUM_GROUPS = 8,
    parameter int SEED_ENTRIES = 16,
    parameter int MASK_ENTRIES = 64
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    // APB4 slave
    // Byte lanes of paddr are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [  APB_ADDR_WIDTH-1:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                      psel,
    input  logic                                      penable,
    input  logic                                      pwrite,
    input  logic               [  APB_DATA_WIDTH-1:0] pwdata,
    input  logic               [APB_DATA_WIDTH/8-1:0] pstrb,
    // Protection attributes are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [                 2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               [  APB_DATA_WIDTH-1:0] prdata,
    output logic                                      pready,
    output logic                                      pslverr,
    output logic                                      irq,
    // Unit interfaces
           rlb_cfg_if.regfile                         cfg,
           rlb_stat_if.regfile                        stat,
           rlb_sig_if.regfile                         sig,
           rlb_mask_if.regfile                        mask
);

  // Word layout
  localparam int WORD_WIDTH = APB_DATA_WIDTH;
  localparam int BYTE_WIDTH = 8;
  localparam int STRB_WIDTH = WORD_WIDTH / BYTE_WIDTH;
  localparam int WORD_SHIFT = $clog2(STRB_WIDTH);

  // Seed table addressing, two words per entry
  localparam int SEED_INDEX_WIDTH = (SEED_ENTRIES > 1) ? $clog2(SEED_ENTRIES) : 1;
  localparam int SEED_FIELD_WIDTH = $clog2(MAX_SEED_ENTRIES);
  localparam int SEED_HALF_BIT = WORD_SHIFT;
  localparam int SEED_FIELD_LSB = WORD_SHIFT + 1;
  localparam int SEED_REGION_LSB = SEED_FIELD_LSB + SEED_FIELD_WIDTH;
  localparam logic [APB_ADDR_WIDTH-1:SEED_REGION_LSB] SEED_REGION =
      ADDR_SEED_BASE[APB_ADDR_WIDTH-1:SEED_REGION_LSB];

  // Mask window, one 0x100-byte block per entry
  localparam int MASK_WORDS = (NUM_CHAINS + WORD_WIDTH - 1) / WORD_WIDTH;
  localparam int MASK_ENTRY_INDEX_WIDTH = (MASK_ENTRIES > 1) ? $clog2(MASK_ENTRIES) : 1;
  localparam int MASK_WORD_INDEX_WIDTH = (MASK_WORDS > 1) ? $clog2(MASK_WORDS) : 1;
  localparam int MASK_WORD_FIELD_WIDTH = $clog2(MAX_CHAINS / WORD_WIDTH);
  localparam int MASK_ENTRY_FIELD_WIDTH = $clog2(MAX_MASK_ENTRIES);
  localparam int MASK_ENTRY_LSB = WORD_SHIFT + MASK_WORD_FIELD_WIDTH;
  localparam int MASK_REGION_LSB = MASK_ENTRY_LSB + MASK_ENTRY_FIELD_WIDTH;
  localparam logic [APB_ADDR_WIDTH-1:MASK_REGION_LSB] MASK_REGION =
      ADDR_MASK_BASE[APB_ADDR_WIDTH-1:MASK_REGION_LSB];

  // History window, two words per entry
  localparam int HIST_HALF_BIT = WORD_SHIFT;
  localparam int HIST_INDEX_LSB = WORD_SHIFT + 1;
  localparam int HIST_REGION_LSB = HIST_INDEX_LSB + HIST_INDEX_WIDTH;
  localparam logic [APB_ADDR_WIDTH-1:HIST_REGION_LSB] HIST_REGION =
      ADDR_HIST_BASE[APB_ADDR_WIDTH-1:HIST_REGION_LSB];

  // Build registers
  localparam int BUILD_REGS = 4;
  localparam int TREE_STAGES = tree_stages(NUM_CHAINS, NUM_CHANNELS);
  localparam logic [BUILD_REGS-1:0][WORD_WIDTH-1:0] BUILD_VALUE = '{
      {12'd0, 4'(TREE_STAGES), 16'(LONGEST_CHAIN)},
      {1'b0, 7'(MASK_ENTRIES), 3'd0, 5'(SEED_ENTRIES), 2'd0, 6'(NUM_GROUPS), 4'd0, 4'(NUM_DOMAINS)},
      {1'b0, 7'(DECOMP_WIDTH), 1'b0, 7'(MISR_WIDTH), 1'b0, 7'(PRPG_WIDTH), 2'd0, 6'(NUM_CHANNELS)},
      {16'(MAX_CHAIN_LENGTH), 16'(NUM_CHAINS)}
  };

  // Shadowed registers in address order
  localparam int SETTING_SESSION = 0;
  localparam int SETTING_CAPTURE = 1;
  localparam int SETTING_SHIFT_LENGTH = 2;
  localparam int SETTING_PATTERN_COUNT = 3;
  localparam int SETTING_RESEED_INTERVAL = 4;
  localparam int SETTING_SEED_COUNT = 5;
  localparam int SETTING_MASK_INTERVAL = 6;
  localparam int SETTING_MASK_COUNT = 7;
  localparam int SETTING_WARMUP = 8;
  localparam int SETTING_HISTORY = 9;
  localparam int SETTING_WEIGHT0 = 10;
  localparam int SETTING_WEIGHT1 = 11;
  localparam int SETTING_LOW_TOGGLE = 12;
  localparam int SETTING_GOLDEN_LO = 13;
  localparam int SETTING_GOLDEN_HI = 14;
  localparam int SETTING_REGS = 15;

  // SESSION_CFG fields
  localparam int MODE_LSB = 0;
  localparam int PRPG_POLY_LSB = 4;
  localparam int MISR_POLY_LSB = 6;
  localparam int RESEED_EN_LSB = 8;
  localparam int MASK_EN_LSB = 9;
  localparam int SHIFT_DIV_LSB = 16;

  // HISTORY_CFG fields
  localparam int HISTORY_SHIFT_LSB = 0;
  localparam int HIST_EN_LSB = 8;

  // CAPTURE_CFG fields
  localparam int SETTLE_LSB = 0;
  localparam int DOMAIN_EN_LSB = 8;
  localparam int PULSES_LSB = 16;
  localparam int STAGGER_LSB = 20;
  localparam int GAP_LSB = 24;

  // Implemented domain and group bits
  localparam int WEIGHT_WIDTH = MAX_GROUPS * WEIGHT_CODE_WIDTH;
  localparam logic [MAX_DOMAINS-1:0] DOMAIN_MASK = MAX_DOMAINS'((64'd1 << NUM_DOMAINS) - 64'd1);
  localparam logic [MAX_GROUPS-1:0] GROUP_MASK = MAX_GROUPS'((64'd1 << NUM_GROUPS) - 64'd1);
  localparam logic [WEIGHT_WIDTH-1:0] WEIGHT_MASK =
      WEIGHT_WIDTH'((65'd1 << (WEIGHT_CODE_WIDTH * NUM_GROUPS)) - 65'd1);

  // Register view of the staged settings
  function automatic logic [WORD_WIDTH-1:0] setting_word(input session_cfg_t s, input int r);
    logic [WORD_WIDTH-1:0] w;
    w = '0;
    case (r)
      SETTING_SESSION: begin
        w[MODE_LSB] = s.mode;
        w[PRPG_POLY_LSB+:POLY_SELECT_WIDTH] = s.prpg_poly;
        w[MISR_POLY_LSB+:POLY_SELECT_WIDTH] = s.misr_poly;
        w[RESEED_EN_LSB] = s.reseed_en;
        w[MASK_EN_LSB] = s.mask_en;
        w[SHIFT_DIV_LSB+:SHIFT_DIV_WIDTH] = s.shift_div;
      end
      SETTING_CAPTURE: begin
        w[SETTLE_LSB+:SETTLE_WIDTH] = s.settle;
        w[DOMAIN_EN_LSB+:MAX_DOMAINS] = s.domain_en;
        w[PULSES_LSB+:PULSES_WIDTH] = s.pulses;
        w[STAGGER_LSB] = s.stagger;
        w[GAP_LSB+:GAP_WIDTH] = s.gap;
      end
      SETTING_SHIFT_LENGTH: w[SHIFT_LENGTH_WIDTH-1:0] = s.shift_length;
      SETTING_PATTERN_COUNT: w[PATTERN_COUNT_WIDTH-1:0] = s.pattern_count;
      SETTING_RESEED_INTERVAL: w[INTERVAL_WIDTH-1:0] = s.reseed_interval;
      SETTING_SEED_COUNT: w[SEED_COUNT_WIDTH-1:0] = s.seed_count;
      SETTING_MASK_INTERVAL: w[INTERVAL_WIDTH-1:0] = s.mask_interval;
      SETTING_MASK_COUNT: w[MASK_COUNT_WIDTH-1:0] = s.mask_count;
      SETTING_WARMUP: w[WARMUP_WIDTH-1:0] = s.warmup;
      SETTING_HISTORY: begin
        w[HISTORY_SHIFT_LSB+:HISTORY_SHIFT_WIDTH] = s.history_shift;
        w[HIST_EN_LSB] = s.hist_en;
      end
      SETTING_WEIGHT0: w = s.weight[0+:WORD_WIDTH];
      SETTING_WEIGHT1: w = s.weight[WORD_WIDTH+:WORD_WIDTH];
      SETTING_LOW_TOGGLE: w = s.low_toggle;
      SETTING_GOLDEN_LO: w = s.golden[0+:WORD_WIDTH];
      SETTING_GOLDEN_HI: w = s.golden[WORD_WIDTH+:WORD_WIDTH];
      default: w = '0;
    endcase
    return w;
  endfunction

  // Store a register word into the staged settings
  function automatic session_cfg_t setting_update(input session_cfg_t s, input int r,
                                                  input logic [WORD_WIDTH-1:0] w);
    session_cfg_t u;
    u = s;
    case (r)
      SETTING_SESSION: begin
        u.mode = mode_e'(w[MODE_LSB]);
        u.prpg_poly = w[PRPG_POLY_LSB+:POLY_SELECT_WIDTH];
        u.misr_poly = w[MISR_POLY_LSB+:POLY_SELECT_WIDTH];
        u.reseed_en = w[RESEED_EN_LSB];
        u.mask_en = w[MASK_EN_LSB];
        u.shift_div = w[SHIFT_DIV_LSB+:SHIFT_DIV_WIDTH];
      end
      SETTING_CAPTURE: begin
        u.settle = w[SETTLE_LSB+:SETTLE_WIDTH];
        u.domain_en = w[DOMAIN_EN_LSB+:MAX_DOMAINS] & DOMAIN_MASK;
        u.pulses = w[PULSES_LSB+:PULSES_WIDTH];
        u.stagger = w[STAGGER_LSB];
        u.gap = w[GAP_LSB+:GAP_WIDTH];
      end
      SETTING_SHIFT_LENGTH: u.shift_length = w[SHIFT_LENGTH_WIDTH-1:0];
      SETTING_PATTERN_COUNT: u.pattern_count = w[PATTERN_COUNT_WIDTH-1:0];
      SETTING_RESEED_INTERVAL: u.reseed_interval = w[INTERVAL_WIDTH-1:0];
      SETTING_SEED_COUNT: u.seed_count = w[SEED_COUNT_WIDTH-1:0];
      SETTING_MASK_INTERVAL: u.mask_interval = w[INTERVAL_WIDTH-1:0];
      SETTING_MASK_COUNT: u.mask_count = w[MASK_COUNT_WIDTH-1:0];
      SETTING_WARMUP: u.warmup = w[WARMUP_WIDTH-1:0];
      SETTING_HISTORY: begin
        u.history_shift = w[HISTORY_SHIFT_LSB+:HISTORY_SHIFT_WIDTH];
        u.hist_en = w[HIST_EN_LSB];
      end
      SETTING_WEIGHT0: u.weight[0+:WORD_WIDTH] = w & WEIGHT_MASK[0+:WORD_WIDTH];
      SETTING_WEIGHT1: u.weight[WORD_WIDTH+:WORD_WIDTH] = w & WEIGHT_MASK[WORD_WIDTH+:WORD_WIDTH];
      SETTING_LOW_TOGGLE: u.low_toggle = w & GROUP_MASK;
      SETTING_GOLDEN_LO: u.golden[0+:WORD_WIDTH] = w;
      SETTING_GOLDEN_HI: u.golden[WORD_WIDTH+:WORD_WIDTH] = w;
      default: u = s;
    endcase
    return u;
  endfunction

  // One select per register word
  typedef struct packed {
    logic id;
    logic [BUILD_REGS-1:0] build;
    logic ctrl;
    logic status;
    logic cfg_error;
    logic irq_status;
    logic irq_enable;
    logic [SETTING_REGS-1:0] setting;
    logic sig_lo;
    logic sig_hi;
    logic hist_count;
    logic [SEED_ENTRIES-1:0] seed_lo;
    logic [SEED_ENTRIES-1:0] seed_hi;
    logic hist_lo;
    logic hist_hi;
    logic mask;
  } reg_hit_t;

  logic                                       setup;
  logic                                       decision;
  logic                                       write_q;
  logic         [APB_ADDR_WIDTH-1:WORD_SHIFT] addr_q;
  logic         [             WORD_WIDTH-1:0] wdata_q;
  logic         [             STRB_WIDTH-1:0] strb_q;

  logic         [         APB_ADDR_WIDTH-1:0] word_address;
  reg_hit_t                                   hit;
  logic                                       mapped;
  logic                                       seed_hit;
  logic                                       refused;
  logic                                       write_ok;
  logic                                       read_go;
  logic                                       mask_field_ok;
  logic                                       mask_access;
  logic                                       mask_pending;
  logic         [             WORD_WIDTH-1:0] byte_mask;
  logic         [             WORD_WIDTH-1:0] write_bits;

  logic                                       lock;
  logic         [             IRQ_EVENTS-1:0] irq_status;
  logic         [             IRQ_EVENTS-1:0] irq_enable;
  logic         [             IRQ_EVENTS-1:0] irq_clear;
  logic                                       irq_q;

  session_cfg_t                               staging;
  session_cfg_t                               staging_next;

  logic         [           DECOMP_WIDTH-1:0] seed_table     [SEED_ENTRIES];
  logic         [              MAX_WIDTH-1:0] seed_view      [SEED_ENTRIES];
  logic         [           DECOMP_WIDTH-1:0] seed_pick;

  logic         [              MAX_WIDTH-1:0] signature_view;
  logic         [             MISR_WIDTH-1:0] hist_entry;
  logic         [              MAX_WIDTH-1:0] hist_view;
  logic                                       hist_region;
  logic         [             WORD_WIDTH-1:0] hist_data;
  (* keep *)
  logic         [       HIST_INDEX_WIDTH-1:0] hist_index_q;
  logic         [             WORD_WIDTH-1:0] sig_hi_q;

  logic         [             WORD_WIDTH-1:0] status_word;
  logic         [             WORD_WIDTH-1:0] read_data;
  logic                                       ready_q;
  logic                                       error_q;
  logic         [             WORD_WIDTH-1:0] rdata_q;

  // Take a setup cycle only while no access is open
  // A setup cycle in the decision cycle of an access or while a mask-table access waits
  // breaks the APB protocol. It is ignored, so the open access completes as addressed and
  // the mask port keeps its request until the answer.
  assign setup = psel && !penable && !decision && !mask_pending;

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
  // The history index has its own flops, so the table's read mux does not load the decode.
  always_ff @(posedge clk) begin
    if (setup) begin
      addr_q <= paddr[APB_ADDR_WIDTH-1:WORD_SHIFT];
      wdata_q <= pwdata;
      strb_q <= pstrb;
      hist_index_q <= paddr[HIST_INDEX_LSB+:HIST_INDEX_WIDTH];
    end
  end

  // Decode the registered address
  assign word_address = {addr_q, WORD_SHIFT'(0)};

  always_comb begin
    hit = '0;
    case (word_address)
      ADDR_ID: hit.id = 1'b1;
      ADDR_BUILD0: hit.build[0] = 1'b1;
      ADDR_BUILD1: hit.build[1] = 1'b1;
      ADDR_BUILD2: hit.build[2] = 1'b1;
      ADDR_BUILD3: hit.build[3] = 1'b1;
      ADDR_CTRL: hit.ctrl = 1'b1;
      ADDR_STATUS: hit.status = 1'b1;
      ADDR_CFG_ERROR: hit.cfg_error = 1'b1;
      ADDR_IRQ_STATUS: hit.irq_status = 1'b1;
      ADDR_IRQ_ENABLE: hit.irq_enable = 1'b1;
      ADDR_SESSION_CFG: hit.setting[SETTING_SESSION] = 1'b1;
      ADDR_CAPTURE_CFG: hit.setting[SETTING_CAPTURE] = 1'b1;
      ADDR_SHIFT_LENGTH: hit.setting[SETTING_SHIFT_LENGTH] = 1'b1;
      ADDR_PATTERN_COUNT: hit.setting[SETTING_PATTERN_COUNT] = 1'b1;
      ADDR_RESEED_INTERVAL: hit.setting[SETTING_RESEED_INTERVAL] = 1'b1;
      ADDR_SEED_COUNT: hit.setting[SETTING_SEED_COUNT] = 1'b1;
      ADDR_MASK_INTERVAL: hit.setting[SETTING_MASK_INTERVAL] = 1'b1;
      ADDR_MASK_COUNT: hit.setting[SETTING_MASK_COUNT] = 1'b1;
      ADDR_WARMUP: hit.setting[SETTING_WARMUP] = 1'b1;
      ADDR_HISTORY_CFG: hit.setting[SETTING_HISTORY] = 1'b1;
      ADDR_WEIGHT0: hit.setting[SETTING_WEIGHT0] = 1'b1;
      ADDR_WEIGHT1: hit.setting[SETTING_WEIGHT1] = 1'b1;
      ADDR_LOW_TOGGLE: hit.setting[SETTING_LOW_TOGGLE] = 1'b1;
      ADDR_GOLDEN_LO: hit.setting[SETTING_GOLDEN_LO] = 1'b1;
      ADDR_GOLDEN_HI: hit.setting[SETTING_GOLDEN_HI] = 1'b1;
      ADDR_SIG_LO: hit.sig_lo = 1'b1;
      ADDR_SIG_HI: hit.sig_hi = 1'b1;
      ADDR_HIST_COUNT: hit.hist_count = 1'b1;
      default: ;
    endcase
    for (int e = 0; e < SEED_ENTRIES; e++) begin
      if (addr_q[APB_ADDR_WIDTH-1:SEED_REGION_LSB] == SEED_REGION &&
          addr_q[SEED_FIELD_LSB+:SEED_FIELD_WIDTH] == SEED_FIELD_WIDTH'(e)) begin
        hit.seed_lo[e] = ~addr_q[SEED_HALF_BIT];
        hit.seed_hi[e] = addr_q[SEED_HALF_BIT];
      end
    end
    hit.hist_lo = hist_region && !addr_q[HIST_HALF_BIT];
    hit.hist_hi = hist_region && addr_q[HIST_HALF_BIT];
    hit.mask = addr_q[APB_ADDR_WIDTH-1:MASK_REGION_LSB] == MASK_REGION && mask_field_ok;
  end

  // Map every history entry, whatever the build
  assign hist_region = addr_q[APB_ADDR_WIDTH-1:HIST_REGION_LSB] == HIST_REGION;

  // Accept implemented mask entries and words only
  assign mask_field_ok =
      int'(addr_q[MASK_ENTRY_LSB+:MASK_ENTRY_FIELD_WIDTH]) < MASK_ENTRIES &&
      int'(addr_q[WORD_SHIFT+:MASK_WORD_FIELD_WIDTH]) < MASK_WORDS;

  // Refuse locked and busy targets
  assign mapped = |hit;
  assign seed_hit = |{hit.seed_lo, hit.seed_hi};
  assign refused  = (lock && (hit.ctrl || |hit.setting || seed_hit || hit.mask)) ||
                    (stat.busy && (seed_hit || hit.mask));
  assign write_ok = decision && write_q && !refused;
  assign read_go = decision && !write_q;

  // Expand the byte strobes
  always_comb begin
    for (int b = 0; b < STRB_WIDTH; b++) begin
      byte_mask[b*BYTE_WIDTH+:BYTE_WIDTH] = {BYTE_WIDTH{strb_q[b]}};
    end
  end

  assign write_bits = wdata_q & byte_mask;

  // Forward commands and set the lock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.apb_start <= 1'b0;
      stat.apb_abort <= 1'b0;
      lock <= 1'b0;
    end else begin
      stat.apb_start <= write_ok && hit.ctrl && write_bits[CTRL_START_BIT];
      stat.apb_abort <= write_ok && hit.ctrl && write_bits[CTRL_ABORT_BIT];
      if (write_ok && hit.ctrl && write_bits[CTRL_LOCK_BIT]) lock <= 1'b1;
    end
  end

  // Merge written bytes into the staged settings
  always_comb begin
    staging_next = staging;
    for (int r = 0; r < SETTING_REGS; r++) begin
      if (write_ok && hit.setting[r]) begin
        staging_next =
            setting_update(staging_next, r, (setting_word(staging, r) & ~byte_mask) | write_bits);
      end
    end
  end

  // Load the shadow at an accepted start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staging <= '0;
      cfg.cfg <= '0;
    end else begin
      staging <= staging_next;
      if (cfg.shadow_load) cfg.cfg <= staging;
    end
  end

  // Collect interrupt events
  assign irq_clear = (write_ok && hit.irq_status) ? write_bits[IRQ_EVENTS-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | stat.events;
      if (write_ok && hit.irq_enable) begin
        irq_enable <= (irq_enable & ~byte_mask[IRQ_EVENTS-1:0]) | write_bits[IRQ_EVENTS-1:0];
      end
      irq_q <= |(irq_status & irq_enable);
    end
  end

  // Widen entries to the register view
  always_comb begin
    for (int e = 0; e < SEED_ENTRIES; e++) begin
      seed_view[e] = MAX_WIDTH'(seed_table[e]);
    end
  end

  // Write seed words
  always_ff @(posedge clk) begin
    for (int e = 0; e < SEED_ENTRIES; e++) begin
      if (!rst_n) begin
        seed_table[e] <= DECOMP_WIDTH'(seed_reset_value(e));
      end else if (write_ok && hit.seed_lo[e]) begin
        seed_table[e] <= DECOMP_WIDTH'({
          seed_view[e][WORD_WIDTH+:WORD_WIDTH],
          (seed_view[e][0+:WORD_WIDTH] & ~byte_mask) | write_bits
        });
      end else if (write_ok && hit.seed_hi[e]) begin
        seed_table[e] <= DECOMP_WIDTH'({
          (seed_view[e][WORD_WIDTH+:WORD_WIDTH] & ~byte_mask) | write_bits,
          seed_view[e][0+:WORD_WIDTH]
        });
      end
    end
  end

  // Flag entries usable as seeds, by the LBIST width and by the full width
  always_comb begin
    for (int e = 0; e < SEED_ENTRIES; e++) begin
      cfg.seed_nonzero[e] = |seed_table[e][PRPG_WIDTH-1:0];
      cfg.seed_nonzero_full[e] = |seed_table[e];
    end
  end

  // Hand mask accesses to the compactor and hold them until it answers
  assign mask_access = decision && hit.mask && !(write_q && refused);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_pending <= 1'b0;
    end else if (mask_access) begin
      mask_pending <= 1'b1;
    end else if (mask.ack) begin
      mask_pending <= 1'b0;
    end
  end

  assign mask.req   = mask_pending;
  assign mask.write = write_q;
  assign mask.entry = addr_q[MASK_ENTRY_LSB+:MASK_ENTRY_INDEX_WIDTH];
  assign mask.word  = addr_q[WORD_SHIFT+:MASK_WORD_INDEX_WIDTH];
  assign mask.wdata = wdata_q;
  assign mask.strb  = strb_q;

  // Read the entry for the pattern generator
  always_comb begin
    seed_pick = '0;
    for (int e = 0; e < SEED_ENTRIES; e++) begin
      if (cfg.seed_index == SEED_INDEX_WIDTH'(e)) seed_pick = seed_pick | seed_table[e];
    end
  end

  always_ff @(posedge clk) begin
    cfg.seed_data <= seed_pick;
  end

  // Capture the high signature word on a SIG_LO read
  assign signature_view = MAX_WIDTH'(sig.signature);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sig_hi_q <= '0;
    end else if (read_go && hit.sig_lo) begin
      sig_hi_q <= signature_view[WORD_WIDTH+:WORD_WIDTH];
    end
  end

  // Write snapshots and read entries
  // The table is read in the decision cycle, before a snapshot in that cycle is written, so a
  // read that meets the write of its own entry returns the old contents.
  rlb_ram_1r1w #(
      .DEPTH(HIST_ENTRIES),
      .WIDTH(MISR_WIDTH)
  ) u_history (
      .clk(clk),
      .write(stat.snapshot),
      .write_address(stat.hist_count[HIST_INDEX_WIDTH-1:0]),
      .write_data(sig.signature),
      .read_address(hist_index_q),
      .read_data(hist_entry)
  );

  assign hist_view = MAX_WIDTH'(hist_entry);

  // Select the history word apart from the register mux
  assign hist_data = ({WORD_WIDTH{hit.hist_lo}} & hist_view[0+:WORD_WIDTH]) |
      ({WORD_WIDTH{hit.hist_hi}} & hist_view[WORD_WIDTH+:WORD_WIDTH]);

  // Select read data
  assign status_word = WORD_WIDTH'({stat.flags, stat.fail, stat.pass, stat.done, stat.busy});

  always_comb begin
    read_data = '0;
    read_data |= {WORD_WIDTH{hit.id}} & BLOCK_ID;
    for (int b = 0; b < BUILD_REGS; b++) begin
      read_data |= {WORD_WIDTH{hit.build[b]}} & BUILD_VALUE[b];
    end
    read_data |= {WORD_WIDTH{hit.ctrl}} & (WORD_WIDTH'(lock) << CTRL_LOCK_BIT);
    read_data |= {WORD_WIDTH{hit.status}} & status_word;
    read_data |= {WORD_WIDTH{hit.cfg_error}} & WORD_WIDTH'(stat.cfg_error);
    read_data |= {WORD_WIDTH{hit.irq_status}} & WORD_WIDTH'(irq_status);
    read_data |= {WORD_WIDTH{hit.irq_enable}} & WORD_WIDTH'(irq_enable);
    for (int r = 0; r < SETTING_REGS; r++) begin
      read_data |= {WORD_WIDTH{hit.setting[r]}} & setting_word(staging, r);
    end
    read_data |= {WORD_WIDTH{hit.sig_lo}} & signature_view[0+:WORD_WIDTH];
    read_data |= {WORD_WIDTH{hit.sig_hi}} & sig_hi_q;
    read_data |= {WORD_WIDTH{hit.hist_count}} & WORD_WIDTH'(stat.hist_count);
    for (int e = 0; e < SEED_ENTRIES; e++) begin
      read_data |= {WORD_WIDTH{hit.seed_lo[e]}} & seed_view[e][0+:WORD_WIDTH];
      read_data |= {WORD_WIDTH{hit.seed_hi[e]}} & seed_view[e][WORD_WIDTH+:WORD_WIDTH];
    end
  end

  // Register the response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      ready_q <= (decision && !mask_access) || mask.ack;
      error_q <= decision && (!mapped || (write_q && refused));
      if (read_go && !hit.mask) begin
        rdata_q <= read_data | hist_data;
      end else if (mask.ack && !write_q) begin
        rdata_q <= mask.rdata;
      end else begin
        rdata_q <= '0;
      end
    end
  end

  assign pready  = ready_q;
  assign pslverr = error_q;
  assign prdata  = rdata_q;
  assign irq     = irq_q;

endmodule
