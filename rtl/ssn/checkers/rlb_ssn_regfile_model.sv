// Streaming-scan register model

module rlb_ssn_regfile_model
  import rlb_ssn_pkg::*;
#(
    parameter int BUS_WIDTH = 16,
    parameter int NUM_HOSTS = 2,
    parameter host_params_t HOST_IN_LANES = host_params_t'(16'h0404),
    parameter host_params_t HOST_OUT_LANES = host_params_t'(16'h0404),
    parameter host_params_t HOP_STAGES = host_params_t'(0),
    parameter int MAX_PACKET_BITS = 256
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic         [               15:2] address,
    input  logic                               psel,
    input  logic                               penable,
    input  logic                               pwrite,
    input  logic         [               31:0] pwdata,
    input  logic         [                3:0] pstrb,
    input  status_t                            status,
    input  logic         [CFG_ERROR_WIDTH-1:0] cfg_error,
    input  logic         [ PATTERNS_WIDTH-1:0] progress,
    input  logic         [      IRQ_WIDTH-1:0] events,
    input  host_result_t                       host_result      [NUM_HOSTS],
    input  logic                               shadow_load,
    output logic                               decision,
    output logic                               write,
    output logic                               refused,
    output logic         [               31:0] written,
    output logic         [               31:0] read_value,
    output session_cfg_t                       staging_model,
    output session_cfg_t                       shadow_model,
    output host_cfg_t                          host_model       [NUM_HOSTS],
    output host_cfg_t                          host_shadow_model[NUM_HOSTS],
    output logic         [      IRQ_WIDTH-1:0] irq_status_model,
    output logic         [      IRQ_WIDTH-1:0] irq_enable_model
);

  localparam int HOST_BASE = int'(REG_HOST_BASE);
  localparam int RESULT_BASE = int'(REG_RESULT_BASE);
  localparam int HOST_BYTES = 16;
  localparam int RESULT_BYTES = 32;

  // Follow the accesses from the pins: a setup outside a decision cycle opens one
  logic        start;
  logic        decision_q;
  logic [15:0] address_q;
  logic        write_q;
  logic [31:0] wdata_q;
  logic [31:0] byte_mask_q;

  assign start = psel && !penable && !decision_q;
  assign decision = decision_q;
  assign write = write_q;

  always_ff @(posedge clk) begin
    decision_q <= rst_n && start;
    if (start) begin
      address_q <= {address, 2'b00};
      write_q <= pwrite;
      wdata_q <= pwdata;
      byte_mask_q <= {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
    end
  end

  // Decode the open access from the register table
  int          host_index;
  int          host_word;
  int          result_index;
  int          result_word;
  logic        host_window;
  logic        result_window;
  logic        guarded;
  logic        mapped;

  always_comb begin
    host_index = (int'(address_q) - HOST_BASE) / HOST_BYTES;
    host_word = int'(address_q) % HOST_BYTES;
    result_index = (int'(address_q) - RESULT_BASE) / RESULT_BYTES;
    result_word = int'(address_q) % RESULT_BYTES;
    host_window = int'(address_q) >= HOST_BASE &&
        int'(address_q) < HOST_BASE + HOST_BYTES * NUM_HOSTS;
    result_window = int'(address_q) >= RESULT_BASE &&
        int'(address_q) < RESULT_BASE + RESULT_BYTES * NUM_HOSTS;
    guarded = address_q == REG_PACKET_BITS || address_q == REG_SHIFT_LENGTH ||
        address_q == REG_CAPTURE_PACKETS || address_q == REG_PATTERNS ||
        address_q == REG_CAPTURE || (host_window && host_word < 8);
    mapped = address_q == REG_ID || address_q == REG_BUILD || address_q == REG_LATENCY ||
        address_q == REG_CTRL || address_q == REG_STATUS || address_q == REG_CFG_ERROR ||
        address_q == REG_PROGRESS || address_q == REG_IRQ_STATUS ||
        address_q == REG_IRQ_ENABLE || guarded || host_window || result_window;
  end

  logic write_ok;

  assign refused  = !mapped || (write_q && status.busy && guarded);
  assign write_ok = decision_q && rst_n && write_q && !refused;
  assign written  = wdata_q & byte_mask_q;

  // Model the staged words and the interrupt registers
  session_cfg_t                 staging_next;
  host_cfg_t                    host_next        [NUM_HOSTS];
  logic         [IRQ_WIDTH-1:0] irq_enable_next;
  logic         [IRQ_WIDTH-1:0] irq_clear;
  logic         [         31:0] capture_word;
  logic         [         31:0] host_cfg_word    [NUM_HOSTS];

  // Keep the bytes whose strobe is low
  function automatic logic [31:0] merge(input logic [31:0] held, input logic [31:0] data,
                                        input logic [31:0] mask);
    return (held & ~mask) | (data & mask);
  endfunction

  always_comb begin
    // Bits outside the fields are not read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] word;
    /* verilator lint_on UNUSEDSIGNAL */
    word = '0;
    capture_word = {21'b0, staging_model.pulses, staging_model.settle};
    staging_next = staging_model;
    irq_enable_next = irq_enable_model;
    irq_clear = '0;
    if (write_ok) begin
      unique case (address_q)
        REG_PACKET_BITS: begin
          word = merge(32'(staging_model.packet_bits), wdata_q, byte_mask_q);
          staging_next.packet_bits = word[PACKET_BITS_WIDTH-1:0];
        end
        REG_SHIFT_LENGTH: begin
          word = merge(32'(staging_model.shift_length), wdata_q, byte_mask_q);
          staging_next.shift_length = word[SHIFT_LENGTH_WIDTH-1:0];
        end
        REG_CAPTURE_PACKETS: begin
          word = merge(32'(staging_model.capture_packets), wdata_q, byte_mask_q);
          staging_next.capture_packets = word[CAPTURE_PACKETS_WIDTH-1:0];
        end
        REG_PATTERNS: begin
          word = merge(32'(staging_model.patterns), wdata_q, byte_mask_q);
          staging_next.patterns = word[PATTERNS_WIDTH-1:0];
        end
        REG_CAPTURE: begin
          word = merge(capture_word, wdata_q, byte_mask_q);
          staging_next.settle = word[SETTLE_WIDTH-1:0];
          staging_next.pulses = word[8+:PULSES_WIDTH];
        end
        REG_IRQ_ENABLE: begin
          word = merge(32'(irq_enable_model), wdata_q, byte_mask_q);
          irq_enable_next = word[IRQ_WIDTH-1:0];
        end
        REG_IRQ_STATUS: irq_clear = written[IRQ_WIDTH-1:0];
        default: ;
      endcase
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_model
    assign host_cfg_word[h] = {
      10'b0, host_model[h].out_bits, 2'b0, host_model[h].in_bits, 6'b0, host_model[h].mode
    };

    always_comb begin
      // Bits outside the fields are not read
      /* verilator lint_off UNUSEDSIGNAL */
      logic [31:0] word;
      /* verilator lint_on UNUSEDSIGNAL */
      word = '0;
      host_next[h] = host_model[h];
      if (write_ok && host_window && host_index == h && host_word == 0) begin
        word = merge(host_cfg_word[h], wdata_q, byte_mask_q);
        host_next[h].mode = mode_e'(word[1:0]);
        host_next[h].in_bits = word[8+:LANE_COUNT_WIDTH];
        host_next[h].out_bits = word[16+:LANE_COUNT_WIDTH];
      end
      if (write_ok && host_window && host_index == h && host_word == 4) begin
        word = merge(32'(host_model[h].offset), wdata_q, byte_mask_q);
        host_next[h].offset = word[OFFSET_WIDTH-1:0];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        host_model[h] <= '0;
        host_shadow_model[h] <= '0;
      end else begin
        host_model[h] <= host_next[h];
        if (shadow_load) host_shadow_model[h] <= host_model[h];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      staging_model <= '0;
      shadow_model <= '0;
      irq_status_model <= '0;
      irq_enable_model <= '0;
    end else begin
      staging_model <= staging_next;
      if (shadow_load) shadow_model <= staging_model;
      irq_status_model <= (irq_status_model & ~irq_clear) | events;
      irq_enable_model <= irq_enable_next;
    end
  end

  // Read every register from the table
  always_comb begin
    int latency;
    latency = INPUT_LATENCY;
    for (int h = 0; h < NUM_HOSTS; h++) latency += HOST_LATENCY + lane(HOP_STAGES, h);
    read_value = '0;
    unique case (address_q)
      REG_ID: read_value = ID_VALUE;
      REG_BUILD: read_value = 32'(BUS_WIDTH) | 32'(NUM_HOSTS) << 8 | 32'(MAX_PACKET_BITS) << 16;
      REG_LATENCY: read_value = 32'(latency);
      REG_STATUS: read_value = 32'(status);
      REG_CFG_ERROR: read_value = 32'(cfg_error);
      REG_PROGRESS: read_value = 32'(progress);
      REG_IRQ_STATUS: read_value = 32'(irq_status_model);
      REG_IRQ_ENABLE: read_value = 32'(irq_enable_model);
      REG_PACKET_BITS: read_value = 32'(staging_model.packet_bits);
      REG_SHIFT_LENGTH: read_value = 32'(staging_model.shift_length);
      REG_CAPTURE_PACKETS: read_value = 32'(staging_model.capture_packets);
      REG_PATTERNS: read_value = 32'(staging_model.patterns);
      REG_CAPTURE: read_value = capture_word;
      default: ;
    endcase
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (host_window && host_index == h) begin
        if (host_word == 0) read_value = host_cfg_word[h];
        if (host_word == 4) read_value = 32'(host_model[h].offset);
        if (host_word == 8) begin
          read_value = 32'(lane(HOST_IN_LANES, h)) | 32'(lane(HOST_OUT_LANES, h)) << 8 |
              32'(lane(HOP_STAGES, h)) << 16;
        end
      end
      if (result_window && result_index == h) begin
        if (result_word == 0) read_value = {30'b0, host_result[h].fail, host_result[h].finished};
        if (result_word == 4) read_value = host_result[h].fail_count;
        if (result_word == 8) read_value = 32'(host_result[h].first_pattern);
        if (result_word == 12) read_value = 32'(host_result[h].first_shift);
        if (result_word == 16) read_value = host_result[h].first_mask;
      end
    end
  end

endmodule
