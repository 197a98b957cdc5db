// Streaming-scan register file proof harness

module rlb_ssn_formal_regfile
  import rlb_ssn_pkg::*;
#(
    parameter int BUS_WIDTH = 16,
    parameter int NUM_HOSTS = 2,
    parameter host_params_t HOST_IN_LANES = host_params_t'(16'h0404),
    parameter host_params_t HOST_OUT_LANES = host_params_t'(16'h0404),
    parameter host_params_t HOP_STAGES = host_params_t'(0),
    parameter int MAX_PACKET_BITS = 256
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic         [               15:0] paddr,
    input logic                               psel,
    input logic                               penable,
    input logic                               pwrite,
    input logic         [               31:0] pwdata,
    input logic         [                3:0] pstrb,
    input logic         [                2:0] pprot,
    // Controller and host side, free
    input status_t                            status,
    input logic         [CFG_ERROR_WIDTH-1:0] cfg_error,
    input logic         [ PATTERNS_WIDTH-1:0] progress,
    input logic         [      IRQ_WIDTH-1:0] events,
    input host_result_t                       host_result[NUM_HOSTS],
    input logic                               shadow_load
);

  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  rlb_ssn_cfg_if #(.NUM_HOSTS(NUM_HOSTS)) cfg_bus ();

  rlb_ssn_stat_if #(.NUM_HOSTS(NUM_HOSTS)) stat_bus ();

  rlb_ssn_regfile #(
      .BUS_WIDTH(BUS_WIDTH),
      .NUM_HOSTS(NUM_HOSTS),
      .HOST_IN_LANES(HOST_IN_LANES),
      .HOST_OUT_LANES(HOST_OUT_LANES),
      .HOP_STAGES(HOP_STAGES),
      .MAX_PACKET_BITS(MAX_PACKET_BITS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .cfg(cfg_bus.regfile),
      .stat(stat_bus.regfile)
  );

  // Drive the interfaces from the free inputs
  assign cfg_bus.shadow_load = shadow_load;
  assign stat_bus.status = status;
  assign stat_bus.cfg_error = cfg_error;
  assign stat_bus.progress = progress;
  assign stat_bus.events = events;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_result
    assign stat_bus.host_result[h] = host_result[h];
  end

  // Start in reset, then let rst_n fall in any cycle
  // The APB inputs stay free in every cycle, so a master may also break the protocol.
  logic initialized = 1'b0;

  always_ff @(posedge clk) initialized <= 1'b1;

  always_comb if (!initialized) assume (!rst_n);

  // Follow the accesses: a setup outside a decision cycle opens one
  logic        start;
  logic        decision_q;
  logic [15:0] address_q;
  logic        write_q;
  logic [31:0] wdata_q;
  logic [31:0] byte_mask_q;

  assign start = psel && !penable && !decision_q;

  always_ff @(posedge clk) begin
    decision_q <= rst_n && start;
    if (start) begin
      address_q <= {paddr[15:2], 2'b00};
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
  logic        access;
  logic        refused;
  logic        write_ok;
  logic [31:0] written;

  always_comb begin
    host_index = (int'(address_q) - int'(REG_HOST_BASE)) / 16;
    host_word = int'(address_q) % 16;
    result_index = (int'(address_q) - int'(REG_RESULT_BASE)) / 32;
    result_word = int'(address_q) % 32;
    host_window = int'(address_q) >= int'(REG_HOST_BASE) &&
        int'(address_q) < int'(REG_HOST_BASE) + 16 * NUM_HOSTS;
    result_window = int'(address_q) >= int'(REG_RESULT_BASE) &&
        int'(address_q) < int'(REG_RESULT_BASE) + 32 * NUM_HOSTS;
    guarded = address_q == REG_PACKET_BITS || address_q == REG_SHIFT_LENGTH ||
        address_q == REG_CAPTURE_PACKETS || address_q == REG_PATTERNS ||
        address_q == REG_CAPTURE || (host_window && host_word < 8);
    mapped = address_q == REG_ID || address_q == REG_BUILD || address_q == REG_LATENCY ||
        address_q == REG_CTRL || address_q == REG_STATUS || address_q == REG_CFG_ERROR ||
        address_q == REG_PROGRESS || address_q == REG_IRQ_STATUS ||
        address_q == REG_IRQ_ENABLE || guarded || host_window || result_window;
  end

  assign access   = decision_q && rst_n;
  assign refused  = !mapped || (write_q && status.busy && guarded);
  assign write_ok = access && write_q && !refused;
  assign written  = wdata_q & byte_mask_q;

  // Keep the bytes whose strobe is low
  function automatic logic [31:0] merge(input logic [31:0] held);
    return (held & ~byte_mask_q) | (wdata_q & byte_mask_q);
  endfunction

  // Model every writable register
  session_cfg_t                 staging;
  session_cfg_t                 shadow;
  host_cfg_t                    host_staging [NUM_HOSTS];
  host_cfg_t                    host_shadow  [NUM_HOSTS];
  logic         [IRQ_WIDTH-1:0] irq_status;
  logic         [IRQ_WIDTH-1:0] irq_enable;
  logic         [         31:0] capture_word;
  logic         [         31:0] host_cfg_word[NUM_HOSTS];

  always_comb begin
    capture_word = {21'b0, staging.pulses, staging.settle};
    for (int h = 0; h < NUM_HOSTS; h++) begin
      host_cfg_word[h] = {
        10'b0, host_staging[h].out_bits, 2'b0, host_staging[h].in_bits, 6'b0, host_staging[h].mode
      };
    end
  end

  always_ff @(posedge clk) begin
    logic [31:0] word;
    if (!rst_n) begin
      staging <= '0;
      shadow <= '0;
      irq_status <= '0;
      irq_enable <= '0;
      for (int h = 0; h < NUM_HOSTS; h++) begin
        host_staging[h] <= '0;
        host_shadow[h]  <= '0;
      end
    end else begin
      if (shadow_load) begin
        shadow <= staging;
        host_shadow <= host_staging;
      end
      irq_status <= (irq_status & ~(write_ok && address_q == REG_IRQ_STATUS ?
                                    written[IRQ_WIDTH-1:0] : '0)) | events;
      if (write_ok) begin
        word = merge(32'(staging.packet_bits));
        if (address_q == REG_PACKET_BITS) staging.packet_bits <= word[PACKET_BITS_WIDTH-1:0];
        word = merge(32'(staging.shift_length));
        if (address_q == REG_SHIFT_LENGTH) staging.shift_length <= word[SHIFT_LENGTH_WIDTH-1:0];
        word = merge(32'(staging.capture_packets));
        if (address_q == REG_CAPTURE_PACKETS)
          staging.capture_packets <= word[CAPTURE_PACKETS_WIDTH-1:0];
        word = merge(32'(staging.patterns));
        if (address_q == REG_PATTERNS) staging.patterns <= word[PATTERNS_WIDTH-1:0];
        word = merge(capture_word);
        if (address_q == REG_CAPTURE) begin
          staging.settle <= word[7:0];
          staging.pulses <= word[10:8];
        end
        word = merge(32'(irq_enable));
        if (address_q == REG_IRQ_ENABLE) irq_enable <= word[IRQ_WIDTH-1:0];
        for (int h = 0; h < NUM_HOSTS; h++) begin
          word = merge(host_cfg_word[h]);
          if (host_window && host_index == h && host_word == 0) begin
            host_staging[h].mode <= mode_e'(word[1:0]);
            host_staging[h].in_bits <= word[13:8];
            host_staging[h].out_bits <= word[21:16];
          end
          word = merge(32'(host_staging[h].offset));
          if (host_window && host_index == h && host_word == 4) begin
            host_staging[h].offset <= word[OFFSET_WIDTH-1:0];
          end
        end
      end
    end
  end

  // Read every register from the table
  logic [31:0] read_value;

  always_comb begin
    int latency;
    latency = 1;
    for (int h = 0; h < NUM_HOSTS; h++) latency += 4 + lane(HOP_STAGES, h);
    read_value = '0;
    unique case (address_q)
      REG_ID: read_value = ID_VALUE;
      REG_BUILD: read_value = 32'(BUS_WIDTH) | 32'(NUM_HOSTS) << 8 | 32'(MAX_PACKET_BITS) << 16;
      REG_LATENCY: read_value = 32'(latency);
      REG_STATUS: read_value = 32'(status);
      REG_CFG_ERROR: read_value = 32'(cfg_error);
      REG_PROGRESS: read_value = 32'(progress);
      REG_IRQ_STATUS: read_value = 32'(irq_status);
      REG_IRQ_ENABLE: read_value = 32'(irq_enable);
      REG_PACKET_BITS: read_value = 32'(staging.packet_bits);
      REG_SHIFT_LENGTH: read_value = 32'(staging.shift_length);
      REG_CAPTURE_PACKETS: read_value = 32'(staging.capture_packets);
      REG_PATTERNS: read_value = 32'(staging.patterns);
      REG_CAPTURE: read_value = capture_word;
      default: ;
    endcase
    for (int h = 0; h < NUM_HOSTS; h++) begin
      if (host_window && host_index == h) begin
        if (host_word == 0) read_value = host_cfg_word[h];
        if (host_word == 4) read_value = 32'(host_staging[h].offset);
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

  // Keep each decision's outcome for its completion cycle
  logic                 rst_n_q;
  logic                 completion;
  logic                 refused_q;
  logic                 read_q;
  logic [         31:0] read_value_q;
  logic [IRQ_WIDTH-1:0] irq_pending_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    completion <= access;
    refused_q <= refused;
    read_q <= !write_q;
    read_value_q <= read_value;
    irq_pending_q <= rst_n ? irq_status & irq_enable : '0;
  end

  // Check the response: one wait state, the refusal rule and the read data
  always_comb begin
    if (initialized) begin
      ready_timing : assert (pready == completion);
      error_rule : assert (pslverr == (completion && refused_q));
      read_data : assert (prdata == ((completion && read_q && !refused_q) ? read_value_q : 32'b0));
      irq_timing : assert (irq == (irq_pending_q != '0));
    end
  end

  // Check every register against the model
  always_comb begin
    if (initialized && rst_n_q) begin
      staging_model : assert (dut.staging == staging);
      shadow_model : assert (cfg_bus.session == shadow);
      irq_status_model : assert (dut.irq_status == irq_status);
      irq_enable_model : assert (dut.irq_enable == irq_enable);
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    always_comb begin
      if (initialized && rst_n_q) begin
        host_staging_model : assert (dut.host_staging[h] == host_staging[h]);
        host_shadow_model : assert (cfg_bus.host[h] == host_shadow[h]);
      end
    end
  end

  // Check the commands: only an accepted CTRL write with the bit written as one
  always_comb begin
    if (initialized) begin
      start_command :
      assert (stat_bus.apb_start == (write_ok && address_q == REG_CTRL && written[CTRL_START]));
      abort_command :
      assert (stat_bus.apb_abort == (write_ok && address_q == REG_CTRL && written[CTRL_ABORT]));
    end
  end

  // Reach a refused busy write, a partial write of a host field and a W1C against an event
  always_comb begin
    if (initialized && rst_n) begin
      cover (access && write_q && status.busy && guarded && host_window);
      cover (write_ok && host_window && host_word == 0 && byte_mask_q == 32'h00FF_0000);
      cover (write_ok && address_q == REG_IRQ_STATUS && (written[IRQ_WIDTH-1:0] & events) != '0);
    end
  end

endmodule
