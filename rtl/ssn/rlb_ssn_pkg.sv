// Rancocas streaming-scan network shared definitions

package rlb_ssn_pkg;

  // Build limits
  localparam int MAX_HOSTS = 16;
  localparam int LANE_WIDTH = 8;
  localparam int MIN_BUS_WIDTH = 8;
  localparam int MAX_BUS_WIDTH = 64;
  localparam int MAX_LANES = 32;
  localparam int MAX_HOP_STAGES = 2;
  localparam int MAX_SLICE_BITS = 3 * MAX_LANES;
  localparam int PACKET_LIMIT = 4096;

  // Session limits
  localparam int MAX_SHIFT_LENGTH = 4096;
  localparam int MAX_PATTERNS = 1 << 24;
  localparam int MAX_PULSES = 4;

  // Latencies in cycles
  localparam int INPUT_LATENCY = 1;
  localparam int HOST_LATENCY = 4;

  // Field widths
  localparam int PACKET_BITS_WIDTH = 13;
  localparam int OFFSET_WIDTH = 12;
  localparam int LANE_COUNT_WIDTH = 6;
  localparam int SHIFT_LENGTH_WIDTH = 13;
  localparam int SHIFT_INDEX_WIDTH = 12;
  localparam int CAPTURE_PACKETS_WIDTH = 12;
  localparam int PATTERNS_WIDTH = 25;
  localparam int PATTERN_INDEX_WIDTH = 24;
  localparam int SETTLE_WIDTH = 8;
  localparam int PULSES_WIDTH = 3;
  localparam int FAIL_COUNT_WIDTH = 32;
  localparam int SLICE_COUNT_WIDTH = 8;
  localparam int LATENCY_WIDTH = 8;

  // Per-host parameter vectors, one 8-bit lane per host
  typedef logic [MAX_HOSTS*LANE_WIDTH-1:0] host_params_t;

  // Read lane h of a parameter vector
  function automatic int lane(input host_params_t params, input int h);
    return int'(params[h*LANE_WIDTH+:LANE_WIDTH]);
  endfunction

  // Largest lane among the first num hosts
  function automatic int max_lane(input host_params_t params, input int num);
    int result = 0;
    for (int h = 0; h < num; h++) begin
      if (lane(params, h) > result) result = lane(params, h);
    end
    return result;
  endfunction

  // Cycles from the network input to host h's input stage
  function automatic int host_delay(input host_params_t hop_stages, input int h);
    int result = INPUT_LATENCY;
    for (int g = 0; g < h; g++) begin
      result += HOST_LATENCY + lane(hop_stages, g);
    end
    return result;
  endfunction

  // Cycles from ssn_in to ssn_out
  function automatic int network_latency(input host_params_t hop_stages, input int num);
    return host_delay(hop_stages, num);
  endfunction

  // Host modes
  typedef enum logic [1:0] {
    MODE_OFF      = 2'd0,
    MODE_UNLOAD   = 2'd1,
    MODE_COMPARE  = 2'd2,
    MODE_RESERVED = 2'd3
  } mode_e;

  // Staged and shadow session fields
  typedef struct packed {
    logic [PACKET_BITS_WIDTH-1:0]     packet_bits;
    logic [SHIFT_LENGTH_WIDTH-1:0]    shift_length;
    logic [CAPTURE_PACKETS_WIDTH-1:0] capture_packets;
    logic [PATTERNS_WIDTH-1:0]        patterns;
    logic [SETTLE_WIDTH-1:0]          settle;
    logic [PULSES_WIDTH-1:0]          pulses;
  } session_cfg_t;

  // Staged and shadow fields of one host
  typedef struct packed {
    mode_e                       mode;
    logic [OFFSET_WIDTH-1:0]     offset;
    logic [LANE_COUNT_WIDTH-1:0] in_bits;
    logic [LANE_COUNT_WIDTH-1:0] out_bits;
  } host_cfg_t;

  // Slice length of a host in its mode
  // The offset field of the argument is not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int slice_bits(input host_cfg_t host);
    int in_bits = int'(host.in_bits);
    int out_bits = int'(host.out_bits);
    if (host.mode == MODE_COMPARE) return in_bits + 2 * out_bits;
    return (in_bits > out_bits) ? in_bits : out_bits;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Capture window in cycles, from the last shift of a load to the earliest next shift
  function automatic int capture_window(input int settle, input int pulses);
    return 2 * settle + pulses + 2;
  endfunction

  // Results of one host
  typedef struct packed {
    logic [MAX_LANES-1:0]           first_mask;
    logic [SHIFT_INDEX_WIDTH-1:0]   first_shift;
    logic [PATTERN_INDEX_WIDTH-1:0] first_pattern;
    logic [FAIL_COUNT_WIDTH-1:0]    fail_count;
    logic                           fail;
    logic                           finished;
  } host_result_t;

  // STATUS register, bit 0 first from the right
  typedef struct packed {
    logic active;
    logic start_ignored;
    logic cfg_err;
    logic aborted;
    logic fail;
    logic pass;
    logic done;
    logic busy;
  } status_t;

  // Packet kinds of a completed slice
  typedef enum logic [1:0] {
    KIND_SHIFT   = 2'd0,
    KIND_CAPTURE = 2'd1,
    KIND_TRAILER = 2'd2
  } kind_e;

  // CFG_ERROR bits
  localparam int CFG_ERROR_WIDTH = 11;
  localparam int ERR_NO_HOST = 0;
  localparam int ERR_PACKET_BITS = 1;
  localparam int ERR_SLICE_END = 2;
  localparam int ERR_LANES = 3;
  localparam int ERR_SHIFT_LENGTH = 4;
  localparam int ERR_PATTERNS = 5;
  localparam int ERR_SETTLE = 6;
  localparam int ERR_PULSES = 7;
  localparam int ERR_WINDOW = 8;
  localparam int ERR_OVERLAP = 9;
  localparam int ERR_MODE = 10;

  // IRQ_STATUS bits
  localparam int IRQ_WIDTH = 5;
  localparam int IRQ_DONE = 0;
  localparam int IRQ_FAIL = 1;
  localparam int IRQ_ABORT = 2;
  localparam int IRQ_CFG_ERR = 3;
  localparam int IRQ_START_IGNORED = 4;

  // Register offsets
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_BUILD = 16'h004;
  localparam logic [15:0] REG_LATENCY = 16'h008;
  localparam logic [15:0] REG_CTRL = 16'h020;
  localparam logic [15:0] REG_STATUS = 16'h024;
  localparam logic [15:0] REG_CFG_ERROR = 16'h028;
  localparam logic [15:0] REG_PROGRESS = 16'h02C;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h030;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h034;
  localparam logic [15:0] REG_PACKET_BITS = 16'h040;
  localparam logic [15:0] REG_SHIFT_LENGTH = 16'h044;
  localparam logic [15:0] REG_CAPTURE_PACKETS = 16'h048;
  localparam logic [15:0] REG_PATTERNS = 16'h04C;
  localparam logic [15:0] REG_CAPTURE = 16'h050;
  localparam logic [15:0] REG_HOST_BASE = 16'h100;
  localparam logic [15:0] REG_HOST_STRIDE = 16'h010;
  localparam logic [15:0] REG_HOST_CFG = 16'h000;
  localparam logic [15:0] REG_HOST_OFFSET = 16'h004;
  localparam logic [15:0] REG_HOST_BUILD = 16'h008;
  localparam logic [15:0] REG_RESULT_BASE = 16'h200;
  localparam logic [15:0] REG_RESULT_STRIDE = 16'h020;
  localparam logic [15:0] REG_HOST_STATUS = 16'h000;
  localparam logic [15:0] REG_FAIL_COUNT = 16'h004;
  localparam logic [15:0] REG_FIRST_PATTERN = 16'h008;
  localparam logic [15:0] REG_FIRST_SHIFT = 16'h00C;
  localparam logic [15:0] REG_FIRST_MASK = 16'h010;

  // Register values
  localparam logic [31:0] ID_VALUE = 32'h524C_5353;
  localparam int CTRL_START = 0;
  localparam int CTRL_ABORT = 1;

endpackage
