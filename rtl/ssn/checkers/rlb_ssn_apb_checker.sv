// Streaming-scan APB port checker

module rlb_ssn_apb_checker
  import rlb_ssn_pkg::*;
#(
    parameter int NUM_HOSTS = 2,
    parameter int BUS_WIDTH = 16,
    parameter int MAX_PACKET_BITS = 256
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic         [         15:0] paddr,
    input logic                         psel,
    input logic                         penable,
    input logic                         pwrite,
    input logic         [         31:0] pwdata,
    input logic         [          3:0] pstrb,
    input logic         [          2:0] pprot,
    input logic         [         31:0] prdata,
    input logic                         pready,
    input logic                         pslverr,
    input logic                         irq,
    input logic                         apb_start,
    input logic                         apb_abort,
    input logic                         busy,
    input logic                         decision,
    input logic         [         15:2] captured_address,
    input logic                         captured_write,
    input logic         [         31:0] captured_wdata,
    input logic         [          3:0] captured_strb,
    input session_cfg_t                 staging,
    input host_cfg_t                    host_staging    [NUM_HOSTS],
    input logic         [IRQ_WIDTH-1:0] irq_events,
    input logic         [IRQ_WIDTH-1:0] irq_status,
    input logic         [IRQ_WIDTH-1:0] irq_enable,
    input logic                         shadow_load,
    input session_cfg_t                 shadow,
    input host_cfg_t                    host_shadow     [NUM_HOSTS]
);

  localparam int CFG_WORDS = 4;
  localparam int RESULT_WORDS = 8;
  localparam logic [31:0] BUILD_EXPECTED = 32'(BUS_WIDTH) | (32'(NUM_HOSTS) << 8) |
      (32'(MAX_PACKET_BITS) << 16);

  // Register map, independent of the unit's decode
  function automatic bit in_window(input logic [15:0] address, input logic [15:0] base,
                                   input int bytes);
    return int'(address) >= int'(base) && int'(address) < int'(base) + bytes;
  endfunction

  function automatic bit is_host_cfg(input logic [15:0] address);
    return in_window(address, REG_HOST_BASE, 4 * CFG_WORDS * NUM_HOSTS) &&
        (int'(address) % (4 * CFG_WORDS)) < 8;
  endfunction

  function automatic bit is_guarded(input logic [15:0] address);
    return address == REG_PACKET_BITS || address == REG_SHIFT_LENGTH ||
        address == REG_CAPTURE_PACKETS || address == REG_PATTERNS || address == REG_CAPTURE ||
        is_host_cfg(address);
  endfunction

  function automatic bit is_mapped(input logic [15:0] address);
    return address == REG_ID || address == REG_BUILD || address == REG_LATENCY ||
        address == REG_CTRL || address == REG_STATUS || address == REG_CFG_ERROR ||
        address == REG_PROGRESS || address == REG_IRQ_STATUS || address == REG_IRQ_ENABLE ||
        is_guarded(address) || in_window(address, REG_HOST_BASE, 4 * CFG_WORDS * NUM_HOSTS) ||
        in_window(address, REG_RESULT_BASE, 4 * RESULT_WORDS * NUM_HOSTS);
  endfunction

  logic        setup;
  logic        start;
  logic        stray;
  logic        waiting;
  logic        writing;
  logic [23:0] request;
  logic [15:0] word_address;
  logic        decision_model_q;
  logic [23:0] open_request_q;
  logic [15:0] open_address_q;
  logic        open_write_q;
  logic [31:0] open_wdata_q;
  logic [ 3:0] open_strb_q;
  logic        open_write;
  logic        irq_pending;
  logic        ctrl_write;
  logic        refused_write;
  logic        read_done_q;

  // Tell a setup that starts an access from a stray one
  // A setup in the decision cycle of an open access is ignored and the open access
  // completes as addressed. The properties therefore follow their own model of the
  // decision cycles and their own copy of the request taken at the setup that started it.
  assign setup = psel && !penable;
  assign start = setup && !decision_model_q;
  assign stray = setup && decision_model_q;
  assign waiting = psel && penable && !pready;
  assign writing = (start || waiting) && pwrite;
  assign request = {paddr, pwrite, pstrb, pprot};
  assign word_address = {paddr[15:2], 2'b00};
  assign irq_pending = |(irq_status & irq_enable);

  // Follow the decision cycles
  always_ff @(posedge clk) decision_model_q <= rst_n && start;

  // Capture the request at the setup of each access
  always_ff @(posedge clk) begin
    if (start) begin
      open_request_q <= request;
      open_address_q <= word_address;
      open_write_q <= pwrite;
      open_wdata_q <= pwdata;
      open_strb_q <= pstrb;
    end
  end

  // Mark the completion of a read
  always_ff @(posedge clk) read_done_q <= rst_n && decision_model_q && !open_write_q;

  // Decode the open access in its decision cycle
  assign open_write = decision_model_q && open_write_q;
  assign ctrl_write = open_write && open_address_q == REG_CTRL;
  assign refused_write = open_write && (!is_mapped(
      open_address_q
  ) || (busy && is_guarded(
      open_address_q
  )));

  // Master: setup is followed by an access phase
  // A stray setup is accepted in place of the first access cycle, and the access phase
  // must then follow it.
  m_access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> psel && penable || stray);

  // Master: penable only inside a selected transfer
  m_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  // Master: penable drops after the completion cycle
  m_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable);

  // Master: request held from setup to completion
  // A stray setup may carry any request, because the block ignores all of it. The
  // completion cycle after it may hold that request or bring back the open access's own,
  // and nothing else.
  m_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> $stable(request) || stray);

  m_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) waiting |=> $stable(request));

  m_request_after_stray :
  assert property (@(posedge clk) disable iff (!rst_n) stray |=> $stable(
      request
  ) && $stable(
      pwdata
  ) || request == open_request_q && (!open_write_q || pwdata == open_wdata_q));

  // Master: write data held from setup to completion
  m_wdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n) writing |=> $stable(pwdata) || stray);

  // Slave: pready only in an access phase, pslverr only with pready
  s_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  s_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  // Slave: exactly one wait state
  s_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !pready ##1 pready);

  s_ready_after_wait :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> $past(rst_n && decision_model_q));

  // Slave: response idle from the cycle after a reset cycle
  s_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !pready && !pslverr && prdata == '0 && !irq);

  // Register file: decision cycles as the bus starts them, with the request captured
  // A stray setup therefore opens no access.
  r_decision_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) decision == decision_model_q);

  r_request_captured :
  assert property (@(posedge clk) disable iff (!rst_n) decision_model_q |-> decision &&
      captured_address == open_address_q[15:2] && captured_write == open_write_q &&
      captured_wdata == open_wdata_q && captured_strb == open_strb_q);

  r_decision_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) decision |-> psel && !pready);

  // Register file: read data only in an accepted read completion
  r_rdata_zero_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pready && read_done_q && !pslverr) |-> prdata == '0);

  // Register file: unmapped addresses refused, mapped reads accepted
  r_unmapped_refused :
  assert property (@(posedge clk) disable iff (!rst_n) start && !is_mapped(
      word_address
  ) |=> ##1 pslverr);

  r_mapped_read_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) start && !pwrite && is_mapped(
      word_address
  ) |=> ##1 !pslverr);

  // Register file: configuration writes refused while busy, other mapped writes accepted
  r_busy_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n) open_write && busy && is_guarded(
      open_address_q
  ) |=> pslverr);

  r_mapped_write_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) open_write && !refused_write |=> !pslverr);

  // Register file: ID reads the block identifier
  r_id_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && !pwrite && word_address == REG_ID |=> ##1 prdata == ID_VALUE);

  r_build_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && !pwrite && word_address == REG_BUILD |=> ##1 prdata == BUILD_EXPECTED);

  // Register file: a refused write leaves the staging and IRQ_ENABLE alone
  r_refused_write_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) refused_write |=> $stable(
      staging
  ) && $stable(
      irq_enable
  ));

  // Register file: commands only in the decision cycle of a CTRL write
  r_command_in_decision :
  assert property (@(posedge clk) disable iff (!rst_n) apb_start || apb_abort |-> ctrl_write);

  r_start_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_write && open_strb_q[0] && open_wdata_q[CTRL_START] |-> apb_start);

  r_abort_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_write && open_strb_q[0] && open_wdata_q[CTRL_ABORT] |-> apb_abort);

  // Register file: an event sets its bit even against a W1C at the same edge
  r_event_wins :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (irq_status & $past(
      irq_events
  )) == $past(
      irq_events
  ));

  // Register file: status bits rise only by an event
  r_status_from_event :
  assert property (@(posedge clk) disable iff (!rst_n) (irq_status & ~$past(
      irq_status
  ) & ~$past(
      irq_events
  )) == '0);

  // Register file: irq follows the enabled status one cycle later
  r_irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == ($past(rst_n) && $past(irq_pending)));

  // Register file: the session shadow changes only at a shadow load
  r_shadow_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      shadow
  ) |-> $past(
      !rst_n || shadow_load
  ));

  // Per-host staging and shadow
  // Properties inside generate loops compare against their own flops, because $past and
  // $changed there were seen to misfire in Verilator.
  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    host_cfg_t staging_q;
    host_cfg_t shadow_q;
    logic write_q;
    logic load_q;

    always_ff @(posedge clk) begin
      staging_q <= host_staging[h];
      shadow_q <= host_shadow[h];
      write_q <= !rst_n || (open_write && !busy &&
          open_address_q >= REG_HOST_BASE + 16'(16 * h) &&
          open_address_q < REG_HOST_BASE + 16'(16 * h + 8));
      load_q <= !rst_n || shadow_load;
    end

    // Host staging changes only by an accepted write while idle
    r_host_staging_write :
    assert property (@(posedge clk) disable iff (!rst_n) host_staging[h] != staging_q |-> write_q);

    // Host shadow changes only at a shadow load
    r_host_shadow_load :
    assert property (@(posedge clk) disable iff (!rst_n) host_shadow[h] != shadow_q |-> load_q);
  end

endmodule

bind rlb_ssn_regfile rlb_ssn_apb_checker #(
    .NUM_HOSTS(NUM_HOSTS),
    .BUS_WIDTH(BUS_WIDTH),
    .MAX_PACKET_BITS(MAX_PACKET_BITS)
) u_apb_checker (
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
    .apb_start(stat.apb_start),
    .apb_abort(stat.apb_abort),
    .busy(stat.status.busy),
    .decision(decision),
    .captured_address(addr_q),
    .captured_write(write_q),
    .captured_wdata(wdata_q),
    .captured_strb(strb_q),
    .staging(staging),
    .host_staging(host_staging),
    .irq_events(irq_events),
    .irq_status(irq_status),
    .irq_enable(irq_enable),
    .shadow_load(cfg.shadow_load),
    .shadow(cfg.session),
    .host_shadow(cfg.host)
);
