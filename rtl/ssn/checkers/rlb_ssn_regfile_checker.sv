// Streaming-scan register model checker

module rlb_ssn_regfile_checker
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
    input logic         [               15:2] address,
    input logic                               psel,
    input logic                               penable,
    input logic                               pwrite,
    input logic         [               31:0] pwdata,
    input logic         [                3:0] pstrb,
    input logic         [               31:0] prdata,
    input logic                               pready,
    input logic                               apb_start,
    input logic                               apb_abort,
    input status_t                            status,
    input logic         [CFG_ERROR_WIDTH-1:0] cfg_error,
    input logic         [ PATTERNS_WIDTH-1:0] progress,
    input logic         [      IRQ_WIDTH-1:0] events,
    input host_result_t                       host_result [NUM_HOSTS],
    input session_cfg_t                       staging,
    input host_cfg_t                          host_staging[NUM_HOSTS],
    input logic         [      IRQ_WIDTH-1:0] irq_status,
    input logic         [      IRQ_WIDTH-1:0] irq_enable,
    input logic                               shadow_load,
    input session_cfg_t                       shadow,
    input host_cfg_t                          host_shadow [NUM_HOSTS]
);

  // Model the register table from the pins
  logic                         decision;
  logic                         write;
  logic                         refused;
  logic         [         31:0] written;
  logic         [         31:0] read_value;
  session_cfg_t                 staging_model;
  session_cfg_t                 shadow_model;
  host_cfg_t                    host_model       [NUM_HOSTS];
  host_cfg_t                    host_shadow_model[NUM_HOSTS];
  logic         [IRQ_WIDTH-1:0] irq_status_model;
  logic         [IRQ_WIDTH-1:0] irq_enable_model;

  rlb_ssn_regfile_model #(
      .BUS_WIDTH(BUS_WIDTH),
      .NUM_HOSTS(NUM_HOSTS),
      .HOST_IN_LANES(HOST_IN_LANES),
      .HOST_OUT_LANES(HOST_OUT_LANES),
      .HOP_STAGES(HOP_STAGES),
      .MAX_PACKET_BITS(MAX_PACKET_BITS)
  ) u_model (
      .clk(clk),
      .rst_n(rst_n),
      .address(address),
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
      .shadow_load(shadow_load),
      .decision(decision),
      .write(write),
      .refused(refused),
      .written(written),
      .read_value(read_value),
      .staging_model(staging_model),
      .shadow_model(shadow_model),
      .host_model(host_model),
      .host_shadow_model(host_shadow_model),
      .irq_status_model(irq_status_model),
      .irq_enable_model(irq_enable_model)
  );

  // Keep each read's value for its completion cycle
  logic        read_done_q;
  logic [31:0] read_value_q;

  always_ff @(posedge clk) begin
    read_done_q  <= rst_n && decision && !write && !refused;
    read_value_q <= read_value;
  end

  // Registers: each equals its model, so refused writes and reads change nothing
  a_staging_model :
  assert property (@(posedge clk) disable iff (!rst_n) staging == staging_model);

  a_shadow_model :
  assert property (@(posedge clk) disable iff (!rst_n) shadow == shadow_model);

  a_irq_enable_model :
  assert property (@(posedge clk) disable iff (!rst_n) irq_enable == irq_enable_model);

  // An event on a bit wins over a W1C of that bit at the same edge
  a_irq_status_model :
  assert property (@(posedge clk) disable iff (!rst_n) irq_status == irq_status_model);

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    a_host_staging_model :
    assert property (@(posedge clk) disable iff (!rst_n) host_staging[h] == host_model[h]);

    a_host_shadow_model :
    assert property (@(posedge clk) disable iff (!rst_n) host_shadow[h] == host_shadow_model[h]);
  end

  // Reads return the register's value in the decision cycle
  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_done_q && pready |-> prdata == read_value_q);

  // Commands need their bit written as one
  a_command_bits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!apb_start || written[CTRL_START]) && (!apb_abort || written[CTRL_ABORT]));

endmodule

bind rlb_ssn_regfile rlb_ssn_regfile_checker #(
    .BUS_WIDTH(BUS_WIDTH),
    .NUM_HOSTS(NUM_HOSTS),
    .HOST_IN_LANES(HOST_IN_LANES),
    .HOST_OUT_LANES(HOST_OUT_LANES),
    .HOP_STAGES(HOP_STAGES),
    .MAX_PACKET_BITS(MAX_PACKET_BITS)
) u_regfile_checker (
    .clk(clk),
    .rst_n(rst_n),
    .address(paddr[15:2]),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .apb_start(stat.apb_start),
    .apb_abort(stat.apb_abort),
    .status(stat.status),
    .cfg_error(stat.cfg_error),
    .progress(stat.progress),
    .events(stat.events),
    .host_result(stat.host_result),
    .staging(staging),
    .host_staging(host_staging),
    .irq_status(irq_status),
    .irq_enable(irq_enable),
    .shadow_load(cfg.shadow_load),
    .shadow(cfg.session),
    .host_shadow(cfg.host)
);
