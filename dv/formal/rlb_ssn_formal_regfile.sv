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

  // Model the register table from the pins
  rlb_ssn_regfile_model #(
      .BUS_WIDTH(BUS_WIDTH),
      .NUM_HOSTS(NUM_HOSTS),
      .HOST_IN_LANES(HOST_IN_LANES),
      .HOST_OUT_LANES(HOST_OUT_LANES),
      .HOP_STAGES(HOP_STAGES),
      .MAX_PACKET_BITS(MAX_PACKET_BITS)
  ) model (
      .clk(clk),
      .rst_n(rst_n),
      .address(paddr[15:2]),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .status(status),
      .cfg_error(cfg_error),
      .progress(progress),
      .events(events),
      .host_result(host_result),
      .shadow_load(shadow_load)
  );

  // Take the decoded access from the model
  logic        access;
  logic        write_q;
  logic        refused;
  logic        write_ok;
  logic [31:0] written;
  logic [15:0] address_q;

  assign access    = model.decision && rst_n;
  assign write_q   = model.write;
  assign refused   = model.refused;
  assign write_ok  = access && write_q && !refused;
  assign written   = model.written;
  assign address_q = model.address_q;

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
    read_value_q <= model.read_value;
    irq_pending_q <= rst_n ? model.irq_status_model & model.irq_enable_model : '0;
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
      staging_model : assert (dut.staging == model.staging_model);
      shadow_model : assert (cfg_bus.session == model.shadow_model);
      irq_status_model : assert (dut.irq_status == model.irq_status_model);
      irq_enable_model : assert (dut.irq_enable == model.irq_enable_model);
    end
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    always_comb begin
      if (initialized && rst_n_q) begin
        host_staging_model : assert (dut.host_staging[h] == model.host_model[h]);
        host_shadow_model : assert (cfg_bus.host[h] == model.host_shadow_model[h]);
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
      cover (access && write_q && status.busy && model.guarded && model.host_window);
      cover (write_ok && model.host_window && model.host_word == 0 &&
             model.byte_mask_q == 32'h00FF_0000);
      cover (write_ok && address_q == REG_IRQ_STATUS && (written[IRQ_WIDTH-1:0] & events) != '0);
    end
  end

endmodule
