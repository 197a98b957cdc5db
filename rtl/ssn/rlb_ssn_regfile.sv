// Streaming-scan register file

module rlb_ssn_regfile
  import rlb_ssn_pkg::*;
#(
    parameter int BUS_WIDTH = 16,
    parameter int NUM_HOSTS = 2,
    parameter host_params_t HOST_IN_LANES = host_params_t'(16'h0404),
    parameter host_params_t HOST_OUT_LANES = host_params_t'(16'h0404),
    parameter host_params_t HOP_STAGES = host_params_t'(0),
    parameter int MAX_PACKET_BITS = 256
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // Byte lanes of paddr are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                   [15:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          psel,
    input  logic                          penable,
    input  logic                          pwrite,
    input  logic                   [31:0] pwdata,
    input  logic                   [ 3:0] pstrb,
    // Protection attributes are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                   [ 2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   [31:0] prdata,
    output logic                          pready,
    output logic                          pslverr,
    output logic                          irq,
           rlb_ssn_cfg_if.regfile         cfg,
           rlb_ssn_stat_if.regfile        stat
);

  // Word layout
  localparam int ADDR_WIDTH = 16;
  localparam int WORD_WIDTH = 32;
  localparam int BYTE_WIDTH = 8;
  localparam int STRB_WIDTH = WORD_WIDTH / BYTE_WIDTH;
  localparam int WORD_SHIFT = $clog2(STRB_WIDTH);
  localparam int HOST_INDEX_WIDTH = $clog2(MAX_HOSTS);

  // Per-host configuration windows, four words per host
  localparam int CFG_WORD_WIDTH = $clog2(int'(REG_HOST_STRIDE)) - WORD_SHIFT;
  localparam int CFG_FIELD_LSB = WORD_SHIFT + CFG_WORD_WIDTH;
  localparam int CFG_REGION_LSB = CFG_FIELD_LSB + HOST_INDEX_WIDTH;
  localparam logic [ADDR_WIDTH-1:CFG_REGION_LSB] CFG_REGION =
      REG_HOST_BASE[ADDR_WIDTH-1:CFG_REGION_LSB];
  localparam logic [CFG_WORD_WIDTH-1:0] WORD_HOST_CFG = REG_HOST_CFG[WORD_SHIFT+:CFG_WORD_WIDTH];
  localparam logic [CFG_WORD_WIDTH-1:0] WORD_HOST_OFFSET =
      REG_HOST_OFFSET[WORD_SHIFT+:CFG_WORD_WIDTH];
  localparam logic [CFG_WORD_WIDTH-1:0] WORD_HOST_BUILD =
      REG_HOST_BUILD[WORD_SHIFT+:CFG_WORD_WIDTH];

  // Per-host result windows, eight words per host
  localparam int RESULT_WORD_WIDTH = $clog2(int'(REG_RESULT_STRIDE)) - WORD_SHIFT;
  localparam int RESULT_FIELD_LSB = WORD_SHIFT + RESULT_WORD_WIDTH;
  localparam int RESULT_REGION_LSB = RESULT_FIELD_LSB + HOST_INDEX_WIDTH;
  localparam logic [ADDR_WIDTH-1:RESULT_REGION_LSB] RESULT_REGION =
      REG_RESULT_BASE[ADDR_WIDTH-1:RESULT_REGION_LSB];
  localparam logic [RESULT_WORD_WIDTH-1:0] WORD_HOST_STATUS =
      REG_HOST_STATUS[WORD_SHIFT+:RESULT_WORD_WIDTH];
  localparam logic [RESULT_WORD_WIDTH-1:0] WORD_FAIL_COUNT =
      REG_FAIL_COUNT[WORD_SHIFT+:RESULT_WORD_WIDTH];
  localparam logic [RESULT_WORD_WIDTH-1:0] WORD_FIRST_PATTERN =
      REG_FIRST_PATTERN[WORD_SHIFT+:RESULT_WORD_WIDTH];
  localparam logic [RESULT_WORD_WIDTH-1:0] WORD_FIRST_SHIFT =
      REG_FIRST_SHIFT[WORD_SHIFT+:RESULT_WORD_WIDTH];
  localparam logic [RESULT_WORD_WIDTH-1:0] WORD_FIRST_MASK =
      REG_FIRST_MASK[WORD_SHIFT+:RESULT_WORD_WIDTH];

  // Register fields
  localparam int BUILD_HOSTS_LSB = 8;
  localparam int BUILD_PACKET_LSB = 16;
  localparam int SETTLE_LSB = 0;
  localparam int PULSES_LSB = 8;
  localparam int MODE_LSB = 0;
  localparam int MODE_WIDTH = $bits(mode_e);
  localparam int IN_BITS_LSB = 8;
  localparam int OUT_BITS_LSB = 16;
  localparam int IN_LANES_LSB = 0;
  localparam int OUT_LANES_LSB = 8;
  localparam int HOP_LSB = 16;
  localparam int HOP_WIDTH = 2;

  // Build constants
  localparam logic [WORD_WIDTH-1:0] BUILD_VALUE = WORD_WIDTH'(BUS_WIDTH) |
      (WORD_WIDTH'(NUM_HOSTS) << BUILD_HOSTS_LSB) |
      (WORD_WIDTH'(MAX_PACKET_BITS) << BUILD_PACKET_LSB);
  localparam logic [LATENCY_WIDTH-1:0] NETWORK_LATENCY = LATENCY_WIDTH'(network_latency(
      HOP_STAGES, NUM_HOSTS
  ));
  localparam logic [WORD_WIDTH-1:0] LATENCY_VALUE = WORD_WIDTH'(NETWORK_LATENCY);

  // Keep the bytes of a register word whose strobe is low
  function automatic logic [WORD_WIDTH-1:0] merge_bytes(input logic [WORD_WIDTH-1:0] held,
                                                        input logic [WORD_WIDTH-1:0] written,
                                                        input logic [WORD_WIDTH-1:0] strobes);
    return (held & ~strobes) | (written & strobes);
  endfunction

  // HOST_BUILD word of host h
  function automatic logic [WORD_WIDTH-1:0] host_build_word(input int h);
    logic [WORD_WIDTH-1:0] w;
    w = '0;
    w[IN_LANES_LSB+:LANE_COUNT_WIDTH] = LANE_COUNT_WIDTH'(lane(HOST_IN_LANES, h));
    w[OUT_LANES_LSB+:LANE_COUNT_WIDTH] = LANE_COUNT_WIDTH'(lane(HOST_OUT_LANES, h));
    w[HOP_LSB+:HOP_WIDTH] = HOP_WIDTH'(lane(HOP_STAGES, h));
    return w;
  endfunction

  // One select per register word
  typedef struct packed {
    logic id;
    logic build;
    logic latency;
    logic ctrl;
    logic status;
    logic cfg_error;
    logic progress;
    logic irq_status;
    logic irq_enable;
    logic packet_bits;
    logic shift_length;
    logic capture_packets;
    logic patterns;
    logic capture;
    logic [NUM_HOSTS-1:0] host_cfg;
    logic [NUM_HOSTS-1:0] host_offset;
    logic [NUM_HOSTS-1:0] host_build;
    logic [NUM_HOSTS-1:0] host_reserved;
    logic [NUM_HOSTS-1:0] host_status;
    logic [NUM_HOSTS-1:0] fail_count;
    logic [NUM_HOSTS-1:0] first_pattern;
    logic [NUM_HOSTS-1:0] first_shift;
    logic [NUM_HOSTS-1:0] first_mask;
    logic [NUM_HOSTS-1:0] result_reserved;
  } reg_hit_t;

  logic                                   setup;
  logic                                   decision;
  logic                                   access;
  logic                                   write_q;
  logic         [ADDR_WIDTH-1:WORD_SHIFT] addr_q;
  logic         [         WORD_WIDTH-1:0] wdata_q;
  logic         [         STRB_WIDTH-1:0] strb_q;

  logic         [         ADDR_WIDTH-1:0] word_address;
  logic         [   HOST_INDEX_WIDTH-1:0] cfg_field;
  logic         [     CFG_WORD_WIDTH-1:0] cfg_word;
  logic         [   HOST_INDEX_WIDTH-1:0] result_field;
  logic         [  RESULT_WORD_WIDTH-1:0] result_word;
  logic                                   cfg_region;
  logic                                   result_region;
  reg_hit_t                               hit;
  logic                                   mapped;
  logic                                   guarded_hit;
  logic                                   refused;
  logic                                   write_ok;
  logic                                   read_ok;
  logic         [         WORD_WIDTH-1:0] byte_mask;
  logic         [         WORD_WIDTH-1:0] write_bits;

  logic         [          IRQ_WIDTH-1:0] irq_events;
  logic         [          IRQ_WIDTH-1:0] irq_status;
  logic         [          IRQ_WIDTH-1:0] irq_enable;
  logic         [          IRQ_WIDTH-1:0] irq_clear;
  logic                                   irq_q;

  session_cfg_t                           staging;
  session_cfg_t                           staging_next;
  host_cfg_t                              host_staging     [NUM_HOSTS];
  host_cfg_t                              host_staging_next[NUM_HOSTS];
  logic         [         WORD_WIDTH-1:0] capture_view;
  logic         [         WORD_WIDTH-1:0] host_cfg_view    [NUM_HOSTS];
  logic         [         WORD_WIDTH-1:0] host_offset_view [NUM_HOSTS];
  logic         [         WORD_WIDTH-1:0] host_build_view  [NUM_HOSTS];
  logic         [         WORD_WIDTH-1:0] host_status_view [NUM_HOSTS];

  logic         [         WORD_WIDTH-1:0] read_data;
  logic                                   ready_q;
  logic                                   error_q;
  logic         [         WORD_WIDTH-1:0] rdata_q;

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
      addr_q  <= paddr[ADDR_WIDTH-1:WORD_SHIFT];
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
  assign cfg_region = addr_q[ADDR_WIDTH-1:CFG_REGION_LSB] == CFG_REGION;
  assign cfg_field = addr_q[CFG_FIELD_LSB+:HOST_INDEX_WIDTH];
  assign cfg_word = addr_q[WORD_SHIFT+:CFG_WORD_WIDTH];
  assign result_region = addr_q[ADDR_WIDTH-1:RESULT_REGION_LSB] == RESULT_REGION;
  assign result_field = addr_q[RESULT_FIELD_LSB+:HOST_INDEX_WIDTH];
  assign result_word = addr_q[WORD_SHIFT+:RESULT_WORD_WIDTH];

  always_comb begin
    hit = '0;
    case (word_address)
      REG_ID: hit.id = 1'b1;
      REG_BUILD: hit.build = 1'b1;
      REG_LATENCY: hit.latency = 1'b1;
      REG_CTRL: hit.ctrl = 1'b1;
      REG_STATUS: hit.status = 1'b1;
      REG_CFG_ERROR: hit.cfg_error = 1'b1;
      REG_PROGRESS: hit.progress = 1'b1;
      REG_IRQ_STATUS: hit.irq_status = 1'b1;
      REG_IRQ_ENABLE: hit.irq_enable = 1'b1;
      REG_PACKET_BITS: hit.packet_bits = 1'b1;
      REG_SHIFT_LENGTH: hit.shift_length = 1'b1;
      REG_CAPTURE_PACKETS: hit.capture_packets = 1'b1;
      REG_PATTERNS: hit.patterns = 1'b1;
      REG_CAPTURE: hit.capture = 1'b1;
      default: ;
    endcase
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (cfg_field == HOST_INDEX_WIDTH'(h)) begin
        hit.host_cfg[h] = cfg_region && cfg_word == WORD_HOST_CFG;
        hit.host_offset[h] = cfg_region && cfg_word == WORD_HOST_OFFSET;
        hit.host_build[h] = cfg_region && cfg_word == WORD_HOST_BUILD;
        hit.host_reserved[h] = cfg_region && cfg_word > WORD_HOST_BUILD;
      end
      if (result_field == HOST_INDEX_WIDTH'(h)) begin
        hit.host_status[h] = result_region && result_word == WORD_HOST_STATUS;
        hit.fail_count[h] = result_region && result_word == WORD_FAIL_COUNT;
        hit.first_pattern[h] = result_region && result_word == WORD_FIRST_PATTERN;
        hit.first_shift[h] = result_region && result_word == WORD_FIRST_SHIFT;
        hit.first_mask[h] = result_region && result_word == WORD_FIRST_MASK;
        hit.result_reserved[h] = result_region && result_word > WORD_FIRST_MASK;
      end
    end
  end

  // Refuse unmapped targets and configuration writes while busy
  assign mapped = |hit;
  assign guarded_hit = hit.packet_bits || hit.shift_length || hit.capture_packets ||
      hit.patterns || hit.capture || |hit.host_cfg || |hit.host_offset;
  assign refused = !mapped || (write_q && stat.status.busy && guarded_hit);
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
  assign stat.apb_start = write_ok && hit.ctrl && write_bits[CTRL_START];
  assign stat.apb_abort = write_ok && hit.ctrl && write_bits[CTRL_ABORT];

  // Build the staged CAPTURE word
  always_comb begin
    capture_view = '0;
    capture_view[SETTLE_LSB+:SETTLE_WIDTH] = staging.settle;
    capture_view[PULSES_LSB+:PULSES_WIDTH] = staging.pulses;
  end

  // Merge written bytes into the staged session fields
  always_comb begin
    // Bits outside the fields are not read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WORD_WIDTH-1:0] word;
    /* verilator lint_on UNUSEDSIGNAL */
    word = '0;
    staging_next = staging;
    if (write_ok && hit.packet_bits) begin
      word = merge_bytes(WORD_WIDTH'(staging.packet_bits), wdata_q, byte_mask);
      staging_next.packet_bits = word[0+:PACKET_BITS_WIDTH];
    end
    if (write_ok && hit.shift_length) begin
      word = merge_bytes(WORD_WIDTH'(staging.shift_length), wdata_q, byte_mask);
      staging_next.shift_length = word[0+:SHIFT_LENGTH_WIDTH];
    end
    if (write_ok && hit.capture_packets) begin
      word = merge_bytes(WORD_WIDTH'(staging.capture_packets), wdata_q, byte_mask);
      staging_next.capture_packets = word[0+:CAPTURE_PACKETS_WIDTH];
    end
    if (write_ok && hit.patterns) begin
      word = merge_bytes(WORD_WIDTH'(staging.patterns), wdata_q, byte_mask);
      staging_next.patterns = word[0+:PATTERNS_WIDTH];
    end
    if (write_ok && hit.capture) begin
      word = merge_bytes(capture_view, wdata_q, byte_mask);
      staging_next.settle = word[SETTLE_LSB+:SETTLE_WIDTH];
      staging_next.pulses = word[PULSES_LSB+:PULSES_WIDTH];
    end
  end

  // Load the session shadow at an accepted start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staging <= '0;
      cfg.session <= '0;
    end else begin
      staging <= staging_next;
      if (cfg.shadow_load) cfg.session <= staging;
    end
  end

  // Per-host staging, shadow and register views
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    localparam logic [WORD_WIDTH-1:0] HostBuild = host_build_word(h);

    // Merge written bytes into the staged host fields
    always_comb begin
      // Bits outside the fields are not read
      /* verilator lint_off UNUSEDSIGNAL */
      logic [WORD_WIDTH-1:0] word;
      /* verilator lint_on UNUSEDSIGNAL */
      word = '0;
      host_staging_next[h] = host_staging[h];
      if (write_ok && hit.host_cfg[h]) begin
        word = merge_bytes(host_cfg_view[h], wdata_q, byte_mask);
        host_staging_next[h].mode = mode_e'(word[MODE_LSB+:MODE_WIDTH]);
        host_staging_next[h].in_bits = word[IN_BITS_LSB+:LANE_COUNT_WIDTH];
        host_staging_next[h].out_bits = word[OUT_BITS_LSB+:LANE_COUNT_WIDTH];
      end
      if (write_ok && hit.host_offset[h]) begin
        word = merge_bytes(host_offset_view[h], wdata_q, byte_mask);
        host_staging_next[h].offset = word[0+:OFFSET_WIDTH];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        host_staging[h] <= '0;
        cfg.host[h] <= '0;
      end else begin
        host_staging[h] <= host_staging_next[h];
        if (cfg.shadow_load) cfg.host[h] <= host_staging[h];
      end
    end

    always_comb begin
      host_cfg_view[h] = '0;
      host_cfg_view[h][MODE_LSB+:MODE_WIDTH] = host_staging[h].mode;
      host_cfg_view[h][IN_BITS_LSB+:LANE_COUNT_WIDTH] = host_staging[h].in_bits;
      host_cfg_view[h][OUT_BITS_LSB+:LANE_COUNT_WIDTH] = host_staging[h].out_bits;
    end

    assign host_offset_view[h] = WORD_WIDTH'(host_staging[h].offset);
    assign host_build_view[h] = HostBuild;
    assign host_status_view[h] = WORD_WIDTH'({
      stat.host_result[h].fail, stat.host_result[h].finished
    });
  end

  // Collect interrupt events
  // An event and a W1C of its bit at one edge leave the bit set.
  assign irq_events = stat.events;
  assign irq_clear  = (write_ok && hit.irq_status) ? write_bits[IRQ_WIDTH-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_events;
      if (write_ok && hit.irq_enable) begin
        irq_enable <= IRQ_WIDTH'(merge_bytes(WORD_WIDTH'(irq_enable), wdata_q, byte_mask));
      end
      irq_q <= |(irq_status & irq_enable);
    end
  end

  // Select read data
  // The selects decode the address registered at setup, so the AND-OR tree starts at flops
  // and ends at the response flop.
  always_comb begin
    read_data = '0;
    read_data |= {WORD_WIDTH{hit.id}} & ID_VALUE;
    read_data |= {WORD_WIDTH{hit.build}} & BUILD_VALUE;
    read_data |= {WORD_WIDTH{hit.latency}} & LATENCY_VALUE;
    read_data |= {WORD_WIDTH{hit.status}} & WORD_WIDTH'(stat.status);
    read_data |= {WORD_WIDTH{hit.cfg_error}} & WORD_WIDTH'(stat.cfg_error);
    read_data |= {WORD_WIDTH{hit.progress}} & WORD_WIDTH'(stat.progress);
    read_data |= {WORD_WIDTH{hit.irq_status}} & WORD_WIDTH'(irq_status);
    read_data |= {WORD_WIDTH{hit.irq_enable}} & WORD_WIDTH'(irq_enable);
    read_data |= {WORD_WIDTH{hit.packet_bits}} & WORD_WIDTH'(staging.packet_bits);
    read_data |= {WORD_WIDTH{hit.shift_length}} & WORD_WIDTH'(staging.shift_length);
    read_data |= {WORD_WIDTH{hit.capture_packets}} & WORD_WIDTH'(staging.capture_packets);
    read_data |= {WORD_WIDTH{hit.patterns}} & WORD_WIDTH'(staging.patterns);
    read_data |= {WORD_WIDTH{hit.capture}} & capture_view;
    for (int h = 0; h < NUM_HOSTS; h++) begin
      read_data |= {WORD_WIDTH{hit.host_cfg[h]}} & host_cfg_view[h];
      read_data |= {WORD_WIDTH{hit.host_offset[h]}} & host_offset_view[h];
      read_data |= {WORD_WIDTH{hit.host_build[h]}} & host_build_view[h];
      read_data |= {WORD_WIDTH{hit.host_status[h]}} & host_status_view[h];
      read_data |= {WORD_WIDTH{hit.fail_count[h]}} & WORD_WIDTH'(stat.host_result[h].fail_count);
      read_data |= {WORD_WIDTH{hit.first_pattern[h]}} &
          WORD_WIDTH'(stat.host_result[h].first_pattern);
      read_data |= {WORD_WIDTH{hit.first_shift[h]}} & WORD_WIDTH'(stat.host_result[h].first_shift);
      read_data |= {WORD_WIDTH{hit.first_mask[h]}} & WORD_WIDTH'(stat.host_result[h].first_mask);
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
