// Rancocas-LBIST shared definitions

package rlb_pkg;

  // Parameter limits
  localparam int MAX_CHAINS = 2048;
  localparam int MAX_SHIFT_LENGTH = 4096;
  localparam int MAX_CHANNELS = 32;
  localparam int MAX_WIDTH = 64;
  localparam int MAX_DOMAINS = 8;
  localparam int MAX_GROUPS = 32;
  localparam int MAX_SEED_ENTRIES = 16;
  localparam int MAX_MASK_ENTRIES = 64;
  localparam int MAX_PATTERNS = 1 << 24;

  // Signature history
  localparam int HIST_ENTRIES = 64;
  localparam int HIST_INDEX_WIDTH = $clog2(HIST_ENTRIES);
  localparam int HIST_COUNT_WIDTH = HIST_INDEX_WIDTH + 1;

  // Register field widths
  localparam int SHIFT_LENGTH_WIDTH = 13;
  localparam int PATTERN_COUNT_WIDTH = 25;
  localparam int INTERVAL_WIDTH = 24;
  localparam int SEED_COUNT_WIDTH = 5;
  localparam int MASK_COUNT_WIDTH = 7;
  localparam int WARMUP_WIDTH = 7;
  localparam int HISTORY_SHIFT_WIDTH = 5;
  localparam int SETTLE_WIDTH = 8;
  localparam int SHIFT_DIV_WIDTH = 3;
  localparam int PULSES_WIDTH = 2;
  localparam int GAP_WIDTH = 4;
  localparam int POLY_SELECT_WIDTH = 2;
  localparam int WEIGHT_CODE_WIDTH = 2;

  // Deterministic-mode timing widths
  // C reaches 137, W·N 1,016 and the warm-up lead SETTLE + C + N - W·N 400.
  localparam int CAPTURE_LENGTH_WIDTH = 8;
  localparam int WARMUP_SPAN_WIDTH = 10;
  localparam int WARMUP_LEAD_WIDTH = 9;

  // Register map
  localparam int APB_ADDR_WIDTH = 16;
  localparam int APB_DATA_WIDTH = 32;
  localparam logic [31:0] BLOCK_ID = 32'h524C_4231;
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_BUILD0 = 16'h0004;
  localparam logic [15:0] ADDR_BUILD1 = 16'h0008;
  localparam logic [15:0] ADDR_BUILD2 = 16'h000C;
  localparam logic [15:0] ADDR_BUILD3 = 16'h0010;
  localparam logic [15:0] ADDR_CTRL = 16'h0020;
  localparam logic [15:0] ADDR_STATUS = 16'h0024;
  localparam logic [15:0] ADDR_CFG_ERROR = 16'h0028;
  localparam logic [15:0] ADDR_IRQ_STATUS = 16'h0030;
  localparam logic [15:0] ADDR_IRQ_ENABLE = 16'h0034;
  localparam logic [15:0] ADDR_SESSION_CFG = 16'h0040;
  localparam logic [15:0] ADDR_CAPTURE_CFG = 16'h0044;
  localparam logic [15:0] ADDR_SHIFT_LENGTH = 16'h0048;
  localparam logic [15:0] ADDR_PATTERN_COUNT = 16'h004C;
  localparam logic [15:0] ADDR_RESEED_INTERVAL = 16'h0050;
  localparam logic [15:0] ADDR_SEED_COUNT = 16'h0054;
  localparam logic [15:0] ADDR_MASK_INTERVAL = 16'h0058;
  localparam logic [15:0] ADDR_MASK_COUNT = 16'h005C;
  localparam logic [15:0] ADDR_WARMUP = 16'h0060;
  localparam logic [15:0] ADDR_HISTORY_CFG = 16'h0064;
  localparam logic [15:0] ADDR_WEIGHT0 = 16'h0070;
  localparam logic [15:0] ADDR_WEIGHT1 = 16'h0074;
  localparam logic [15:0] ADDR_LOW_TOGGLE = 16'h0078;
  localparam logic [15:0] ADDR_GOLDEN_LO = 16'h0080;
  localparam logic [15:0] ADDR_GOLDEN_HI = 16'h0084;
  localparam logic [15:0] ADDR_SIG_LO = 16'h0088;
  localparam logic [15:0] ADDR_SIG_HI = 16'h008C;
  localparam logic [15:0] ADDR_HIST_COUNT = 16'h0090;
  localparam logic [15:0] ADDR_SEED_BASE = 16'h0100;
  localparam logic [15:0] ADDR_HIST_BASE = 16'h1000;
  localparam logic [15:0] ADDR_MASK_BASE = 16'h4000;

  // CTRL fields
  localparam int CTRL_START_BIT = 0;
  localparam int CTRL_ABORT_BIT = 1;
  localparam int CTRL_LOCK_BIT = 8;

  // Session modes
  typedef enum logic {
    MODE_LBIST = 1'b0,
    MODE_DETERMINISTIC = 1'b1
  } mode_e;

  // Weight codes, 3 is reserved
  typedef enum logic [WEIGHT_CODE_WIDTH-1:0] {
    WEIGHT_HALF = 2'd0,
    WEIGHT_QUARTER = 2'd1,
    WEIGHT_THREE_QUARTERS = 2'd2,
    WEIGHT_RESERVED = 2'd3
  } weight_e;

  // Shadowed session configuration, fields at their largest width
  typedef struct packed {
    mode_e mode;
    logic [POLY_SELECT_WIDTH-1:0] prpg_poly;
    logic [POLY_SELECT_WIDTH-1:0] misr_poly;
    logic reseed_en;
    logic mask_en;
    logic [SHIFT_DIV_WIDTH-1:0] shift_div;
    logic [SETTLE_WIDTH-1:0] settle;
    logic [MAX_DOMAINS-1:0] domain_en;
    logic [PULSES_WIDTH-1:0] pulses;
    logic stagger;
    logic [GAP_WIDTH-1:0] gap;
    logic [SHIFT_LENGTH_WIDTH-1:0] shift_length;
    logic [PATTERN_COUNT_WIDTH-1:0] pattern_count;
    logic [INTERVAL_WIDTH-1:0] reseed_interval;
    logic [SEED_COUNT_WIDTH-1:0] seed_count;
    logic [INTERVAL_WIDTH-1:0] mask_interval;
    logic [MASK_COUNT_WIDTH-1:0] mask_count;
    logic [WARMUP_WIDTH-1:0] warmup;
    logic [HISTORY_SHIFT_WIDTH-1:0] history_shift;
    logic hist_en;
    logic [MAX_GROUPS*WEIGHT_CODE_WIDTH-1:0] weight;
    logic [MAX_GROUPS-1:0] low_toggle;
    logic [MAX_WIDTH-1:0] golden;
  } session_cfg_t;

  // CFG_ERROR causes, bit 0 at the bottom
  typedef struct packed {
    logic warmup;
    logic mask_en;
    logic mode;
    logic weight;
    logic zero_seed;
    logic reseed;
    logic domain;
    logic settle;
    logic pattern_count;
    logic shift_length;
  } cfg_error_t;

  // STATUS bits above BUSY, DONE, PASS and FAIL
  typedef struct packed {
    logic hist_full;
    logic zero_guard;
    logic sm_missed;
    logic sig_match;
    logic sm_session;
    logic cfg_err;
    logic aborted;
  } session_flags_t;

  // IRQ_STATUS events, bit 0 at the bottom
  typedef struct packed {
    logic hist_full;
    logic zero_guard;
    logic start_ignored;
    logic cfg_err;
    logic aborted;
    logic fail;
    logic done;
  } irq_events_t;

  localparam int IRQ_EVENTS = $bits(irq_events_t);

  // Hold-select register
  localparam logic [31:0] HOLD_SELECT_INIT = 32'h9E37_79B9;
  localparam logic [31:0] HOLD_SELECT_MASK = 32'h0040_0007;

  // Zero-guard reload value
  localparam logic [MAX_WIDTH-1:0] ZERO_GUARD_STATE = 64'd1;

  // Polynomial table
  localparam int POLY_MIN_DEGREE = 16;
  localparam int POLY_MAX_DEGREE = 64;
  localparam int POLYS_PER_DEGREE = 4;
  `include "rlb_poly_table.svh"

  function automatic logic [MAX_WIDTH-1:0] poly_mask(input int degree,
                                                     input logic [POLY_SELECT_WIDTH-1:0] index);
    return POLY_TABLE[degree][index];
  endfunction

  function automatic logic [MAX_WIDTH-1:0] seed_reset_value(input logic [15:0] entry);
    return 64'h0123_4567_89AB_CDEF ^ {4{entry}};
  endfunction

  // Compactor depth
  function automatic int tree_stages(input int num_chains, input int num_channels);
    int fanin;
    fanin = (num_chains + num_channels - 1) / num_channels;
    return (fanin <= 64) ? 1 : 2;
  endfunction

  function automatic longint unsigned binomial(input int n, input int k);
    longint unsigned result;
    result = 1;
    if (k < 0 || k > n) return 0;
    for (int j = 1; j <= k; j++) result = result * (64'(n) - 64'(k) + 64'(j)) / 64'(j);
    return result;
  endfunction

  // Phase-shifter taps per row
  localparam int PS_TAPS = 7;

  function automatic longint unsigned ps_pattern_index(input int width, input int rows,
                                                       input int row);
    return longint'(row) * binomial(width - 1, PS_TAPS - 1) / longint'(rows);
  endfunction

  // Phase-shifter row: unrank the gap set and place it at the row's offset
  function automatic logic [MAX_WIDTH-1:0] ps_row(input int width, input int rows, input int row);
    int taps;
    int x;
    int top;
    longint unsigned remainder;
    longint unsigned term;
    logic [MAX_WIDTH-1:0] gaps;
    taps = PS_TAPS;
    remainder = ps_pattern_index(width, rows, row);
    gaps = '0;
    gaps[0] = 1'b1;
    x = width - 2;
    top = 0;
    for (int j = taps - 1; j >= 1; j--) begin
      term = binomial(x, j);
      while (term > remainder) begin
        x--;
        term = binomial(x, j);
      end
      remainder -= term;
      if (j == taps - 1) top = x + 1;
      gaps[x+1] = 1'b1;
      x--;
    end
    return gaps << (row % (width - top));
  endfunction

  // Injector stage of a scan channel in the deterministic ring
  function automatic int injector_stage(input int channel, input int num_channels, input int width);
    return ((2 * channel + 1) * width) / (2 * num_channels);
  endfunction

  // Capture window length C of the programmed window
  function automatic logic [CAPTURE_LENGTH_WIDTH-1:0] capture_length(
      input logic [MAX_DOMAINS-1:0] enabled, input logic [PULSES_WIDTH-1:0] pulses,
      input logic stagger, input logic [GAP_WIDTH-1:0] gap);
    logic [CAPTURE_LENGTH_WIDTH-1:0] count;
    logic [CAPTURE_LENGTH_WIDTH-1:0] gaps;
    logic [CAPTURE_LENGTH_WIDTH-1:0] pulses_per_domain;
    count = CAPTURE_LENGTH_WIDTH'($countones(enabled));
    gaps = (count == '0) ? '0 : count - CAPTURE_LENGTH_WIDTH'(1);
    pulses_per_domain = CAPTURE_LENGTH_WIDTH'(pulses) + CAPTURE_LENGTH_WIDTH'(1);
    if (!stagger) return pulses_per_domain;
    return count * pulses_per_domain + gaps * CAPTURE_LENGTH_WIDTH'(gap);
  endfunction

  // Elaboration check: the pattern indices strictly increase, so the rows are distinct
  function automatic bit ps_table_ok(input int width, input int rows);
    return binomial(width - 1, PS_TAPS - 1) >= longint'(rows);
  endfunction

endpackage
