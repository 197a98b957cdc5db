// SRAM BIST APB port checker

module rlb_mbist_apb_checker
  import rlb_mbist_pkg::*;
#(
    parameter int NUM_MEMS = 1,
    parameter mem_params_t MEM_ROWS = mem_params_t'(64),
    parameter mem_params_t MEM_DATA_WIDTH = mem_params_t'(32),
    parameter mem_params_t MEM_SPARE_ROWS = mem_params_t'(1),
    parameter mem_params_t MEM_SPARE_IOS = mem_params_t'(1)
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic                                                      repair_rst_n,
    input logic         [  APB_ADDR_WIDTH-1:0]                       paddr,
    input logic                                                      psel,
    input logic                                                      penable,
    input logic                                                      pwrite,
    input logic         [  APB_DATA_WIDTH-1:0]                       pwdata,
    input logic         [APB_DATA_WIDTH/8-1:0]                       pstrb,
    input logic         [                 2:0]                       pprot,
    input logic         [  APB_DATA_WIDTH-1:0]                       prdata,
    input logic                                                      pready,
    input logic                                                      pslverr,
    input logic                                                      irq,
    input logic                                                      apb_start,
    input logic                                                      apb_abort,
    input logic                                                      log_pop,
    input logic         [ LOG_COUNT_WIDTH-1:0]                       log_count,
    input logic                                                      busy,
    input logic                                                      lock,
    input logic                                                      decision,
    input logic         [  APB_ADDR_WIDTH-1:2]                       captured_address,
    input logic                                                      captured_write,
    input logic         [  APB_DATA_WIDTH-1:0]                       captured_wdata,
    input logic         [APB_DATA_WIDTH/8-1:0]                       captured_strb,
    input session_cfg_t                                              staging,
    input logic         [       IRQ_WIDTH-1:0]                       irq_events,
    input logic         [       IRQ_WIDTH-1:0]                       irq_status,
    input logic         [       IRQ_WIDTH-1:0]                       irq_enable,
    input logic                                                      shadow_load,
    input session_cfg_t                                              shadow,
    input element_t     [    ALGO_ENTRIES-1:0]                       algorithm,
    input logic                                                      session_clear,
    input logic         [        NUM_MEMS-1:0]                       fail_valid,
    input logic         [        NUM_MEMS-1:0][FAIL_COUNT_WIDTH-1:0] fail_count,
    input logic                                                      commit,
    input logic         [        NUM_MEMS-1:0]                       commit_mask,
    input repair_t      [        NUM_MEMS-1:0]                       repair_regs
);

  localparam int REPAIR_WORDS = 3;
  localparam logic [APB_DATA_WIDTH-1:0] ID_VALUE = 32'h524C_4D42;

  // Register map, independent of the unit's decode
  function automatic bit in_window(input logic [APB_ADDR_WIDTH-1:0] address,
                                   input logic [APB_ADDR_WIDTH-1:0] base, input int bytes);
    return int'(address) >= int'(base) && int'(address) < int'(base) + bytes;
  endfunction

  function automatic bit is_algo(input logic [APB_ADDR_WIDTH-1:0] address);
    return in_window(address, ADDR_ALGO, 4 * ALGO_ENTRIES);
  endfunction

  function automatic bit is_repair(input logic [APB_ADDR_WIDTH-1:0] address);
    return in_window(address, ADDR_REPAIR_ROW, MEM_STRIDE * NUM_MEMS) &&
        (int'(address) % MEM_STRIDE) / 4 < REPAIR_WORDS;
  endfunction

  function automatic bit is_repair_of(input logic [APB_ADDR_WIDTH-1:0] address, input int m);
    return is_repair(address) && (int'(address) - int'(ADDR_REPAIR_ROW)) / MEM_STRIDE == m;
  endfunction

  function automatic bit is_guarded(input logic [APB_ADDR_WIDTH-1:0] address);
    return address == ADDR_SESSION_CFG || address == ADDR_BACKGROUND ||
        address == ADDR_PAUSE_CYCLES || is_algo(address) || is_repair(address);
  endfunction

  function automatic bit is_locked(input logic [APB_ADDR_WIDTH-1:0] address);
    return address == ADDR_CTRL || is_guarded(address);
  endfunction

  function automatic bit is_mapped(input logic [APB_ADDR_WIDTH-1:0] address);
    return address == ADDR_ID || address == ADDR_BUILD || address == ADDR_STATUS ||
        address == ADDR_CFG_ERROR || address == ADDR_IRQ_STATUS || address == ADDR_IRQ_ENABLE ||
        in_window(address, ADDR_LOG_HEAD0, int'(ADDR_LOG_POP) - int'(ADDR_LOG_HEAD0) + 4) ||
        in_window(address, ADDR_MEM_STATUS, MEM_STRIDE * NUM_MEMS) ||
        in_window(address, ADDR_REPAIR_ROW, MEM_STRIDE * NUM_MEMS) || is_locked(address);
  endfunction

  function automatic bit is_log_head(input logic [APB_ADDR_WIDTH-1:0] address);
    return in_window(address, ADDR_LOG_HEAD0, int'(ADDR_LOG_COUNT) - int'(ADDR_LOG_HEAD0));
  endfunction

  // Implemented repair bits, from the geometry
  function automatic repair_t repair_implemented(input int m);
    repair_t mask;
    int row_width;
    int index_width;
    mask = '0;
    row_width = $clog2(lane(MEM_ROWS, m));
    index_width = $clog2(lane(MEM_DATA_WIDTH, m));
    for (int s = 0; s < MAX_SPARES; s++) begin
      if (s < lane(MEM_SPARE_ROWS, m)) begin
        mask.row_en[s] = 1'b1;
        for (int b = 0; b < row_width; b++) mask.row_addr[s][b] = 1'b1;
      end
      if (s < lane(MEM_SPARE_IOS, m)) begin
        mask.io_en[s] = 1'b1;
        for (int b = 0; b < index_width; b++) mask.io_index[s][b] = 1'b1;
      end
    end
    return mask;
  endfunction

  logic setup;
  logic start;
  logic intrusion;
  logic waiting;
  logic writing;
  logic [APB_ADDR_WIDTH+APB_DATA_WIDTH/8+3:0] request;
  logic [APB_ADDR_WIDTH-1:0] word_address;
  logic [APB_ADDR_WIDTH-1:0] open_address_q;
  logic open_write_q;
  logic [APB_DATA_WIDTH-1:0] open_wdata_q;
  logic [APB_DATA_WIDTH/8-1:0] open_strb_q;
  logic open_write;
  logic irq_pending;
  logic ctrl_write;
  logic pop_write;
  logic refused_write;
  logic decision_model_q;
  logic read_done_q;

  // Tell a setup that starts an access from one inside a decision cycle
  // A setup inside a decision cycle breaks the protocol and is ignored, so it starts no
  // access. The block properties therefore follow the open access through the request
  // captured at its own setup, not through the bus.
  assign setup = psel && !penable;
  assign start = setup && !decision_model_q;
  assign intrusion = setup && decision_model_q;
  assign waiting = psel && penable && !pready;
  assign writing = (setup || waiting) && pwrite;
  assign request = {paddr, pwrite, pstrb, pprot};
  assign word_address = {paddr[APB_ADDR_WIDTH-1:2], 2'b00};
  assign irq_pending = |(irq_status & irq_enable);

  // Follow the decision cycles
  always_ff @(posedge clk) decision_model_q <= rst_n && start;

  // Capture the request at the setup of each access
  always_ff @(posedge clk) begin
    if (start) begin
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
  assign ctrl_write = open_write && open_address_q == ADDR_CTRL;
  assign pop_write = open_write && open_address_q == ADDR_LOG_POP;
  assign refused_write = open_write && (!is_mapped(
      open_address_q
  ) || (lock && is_locked(
      open_address_q
  )) || (busy && is_guarded(
      open_address_q
  )) || (!repair_rst_n && is_repair(
      open_address_q
  )));

  // Master: setup is followed by an access phase
  // A setup in the decision cycle of an open access is accepted in its place, because the
  // block ignores it. That setup must then be followed by the access phase itself.
  m_access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> psel && penable || intrusion);

  // Master: penable only inside a selected transfer
  m_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  // Master: penable drops after the completion cycle
  m_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable);

  // Master: request held from setup to completion
  // A setup in the decision cycle of an open access may bring its own address, direction and
  // protection, which the block ignores. Its strobes and write data must still be held,
  // because what a change of them would do to the open write is not defined.
  m_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) setup || waiting |=> $stable(
      request
  ) || intrusion && $stable(
      pstrb
  ));

  // Master: write data held from setup to completion
  m_wdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n) writing |=> $stable(pwdata));

  // Slave: pready only in an access phase
  s_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  // Slave: pslverr only with pready
  s_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  // Slave: exactly one wait state
  s_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !pready ##1 pready);

  // Slave: no response without a preceding decision cycle
  s_ready_after_wait :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> $past(
      rst_n && decision_model_q && psel && !pready
  ));

  // Slave: response idle from the cycle after a reset cycle
  s_idle_after_reset :
  assert property (@(posedge clk) !rst_n |=> !pready && !pslverr && prdata == '0 && !irq);

  // Register file: decision cycles as the bus starts them, with the request captured
  r_decision_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) decision == decision_model_q);

  r_request_captured :
  assert property (@(posedge clk) disable iff (!rst_n) decision_model_q |-> decision &&
      captured_address == open_address_q[APB_ADDR_WIDTH-1:2] &&
      captured_write == open_write_q && captured_wdata == open_wdata_q &&
      captured_strb == open_strb_q);

  // Register file: read data only in an accepted read completion
  r_rdata_zero_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(pready && read_done_q && !pslverr) |-> prdata == '0);

  // Register file: unmapped addresses refused
  r_unmapped_refused :
  assert property (@(posedge clk) disable iff (!rst_n) start && !is_mapped(
      word_address
  ) |=> ##1 pslverr);

  // Register file: mapped reads accepted, repair registers only outside their reset
  r_mapped_read_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) start && !pwrite && is_mapped(
      word_address
  ) && !is_repair(
      word_address
  ) |=> ##1 !pslverr);

  r_repair_read_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) start && !pwrite && is_repair(
      word_address
  ) ##1 repair_rst_n |=> !pslverr);

  // Register file: repair registers refused while repair_rst_n is low
  r_repair_reset_refused :
  assert property (@(posedge clk) disable iff (!rst_n) start && is_repair(
      word_address
  ) ##1 !repair_rst_n |=> pslverr);

  // Register file: locked targets refused
  r_locked_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n) start && pwrite && is_locked(
      word_address
  ) ##1 lock |=> pslverr);

  // Register file: session, algorithm and repair writes refused while busy
  r_busy_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n) start && pwrite && is_guarded(
      word_address
  ) ##1 busy |=> pslverr);

  // Register file: other mapped writes accepted
  r_mapped_write_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) start && pwrite && is_mapped(
      word_address
  ) ##1
      !(lock && is_locked(
      open_address_q
  )) && !(busy && is_guarded(
      open_address_q
  )) && !(!repair_rst_n && is_repair(
      open_address_q
  )) |=> !pslverr);

  // Register file: log head words read zero while the log is empty
  r_empty_log_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) start && !pwrite && is_log_head(
      word_address
  ) ##1 log_count == '0 |=> prdata == '0);

  // Register file: ID reads the block identifier
  r_id_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && !pwrite && word_address == ADDR_ID |=> ##1 prdata == ID_VALUE);

  // Register file: a refused write leaves staging, IRQ_ENABLE and LOCK alone
  // The algorithm table has its own check below.
  r_refused_write_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) refused_write |=> $stable(
      staging
  ) && $stable(
      irq_enable
  ) && $stable(
      lock
  ));

  // Register file: commands only in the decision cycle of an accepted CTRL write
  r_command_in_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_start || apb_abort |-> ctrl_write && !lock);

  // Register file: every accepted START or ABORT is forwarded
  r_start_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_write && !lock && open_strb_q[0] && open_wdata_q[CTRL_START_BIT] |-> apb_start);

  r_abort_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_write && !lock && open_strb_q[0] && open_wdata_q[CTRL_ABORT_BIT] |-> apb_abort);

  // Register file: LOG_POP forwarded in its decision cycle only
  r_pop_in_decision :
  assert property (@(posedge clk) disable iff (!rst_n) log_pop |-> pop_write);

  r_pop_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_write && open_strb_q[0] && open_wdata_q[0] |-> log_pop);

  // Register file: LOCK holds until rst_n and sets on an accepted write
  r_lock_held :
  assert property (@(posedge clk) disable iff (!rst_n) lock |=> lock);

  r_lock_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_write && open_strb_q[1] && open_wdata_q[CTRL_LOCK_BIT] |=> lock);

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

  // Register file: the shadow changes only at a shadow load
  r_shadow_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      shadow
  ) |-> $past(
      !rst_n || shadow_load
  ));

  // Register file: algorithm entries change only by an accepted write while idle
  // Properties inside generate loops compare against their own flops, because $past and
  // $changed there were seen to misfire in Verilator.
  for (genvar e = 0; e < ALGO_ENTRIES; e++) begin : g_algo
    element_t entry_q;
    logic write_q;

    always_ff @(posedge clk) begin
      entry_q <= algorithm[e];
      write_q <= !rst_n || (open_write && open_address_q == ADDR_ALGO + 16'(4 * e) && !busy &&
          !lock);
    end

    r_algo_idle_write :
    assert property (@(posedge clk) disable iff (!rst_n) algorithm[e] != entry_q |-> write_q);
  end

  // Per-memory counters and repair registers
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
    localparam repair_t Implemented = repair_implemented(m);

    logic [FAIL_COUNT_WIDTH-1:0] count_expected;
    repair_t repair_q;
    logic repair_reset_q;
    logic repair_write_q;

    // Predict the fail count from the previous cycle
    always_ff @(posedge clk) begin
      if (!rst_n || session_clear) count_expected <= '0;
      else count_expected <= fail_count[m] + FAIL_COUNT_WIDTH'(fail_valid[m]);
    end

    always_ff @(posedge clk) begin
      repair_q <= repair_regs[m];
      repair_reset_q <= !repair_rst_n;
      repair_write_q <= !repair_rst_n || (rst_n && commit && commit_mask[m]) ||
          (rst_n && open_write && is_repair_of(
          open_address_q, m
      ) && !busy && !lock);
    end

    // Fail counts clear at a winning start or reset and count every fail event
    r_fail_count :
    assert property (@(posedge clk) disable iff (!rst_n) fail_count[m] == count_expected);

    // Repair registers reset on repair_rst_n and take only implemented bits
    // The registers hold any value until the first repair_rst_n, and the first cycle
    // compares them with a copy that has not loaded yet, so rst_n disables these too.
    r_repair_reset :
    assert property (@(posedge clk) disable iff (!rst_n) repair_reset_q |-> repair_regs[m] == '0);

    r_repair_implemented :
    assert property (@(posedge clk) disable iff (!rst_n) repair_reset_q || repair_regs[m] != repair_q
        |-> (repair_regs[m] & ~Implemented) == '0);

    // Repair registers change only by reset, commit or an accepted write while idle
    r_repair_source :
    assert property (@(posedge clk) disable iff (!rst_n) repair_regs[m] != repair_q |-> repair_write_q);
  end

endmodule

bind rlb_mbist_regfile rlb_mbist_apb_checker #(
    .NUM_MEMS(NUM_MEMS),
    .MEM_ROWS(MEM_ROWS),
    .MEM_DATA_WIDTH(MEM_DATA_WIDTH),
    .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
    .MEM_SPARE_IOS(MEM_SPARE_IOS)
) u_apb_checker (
    .clk(clk),
    .rst_n(rst_n),
    .repair_rst_n(repair_rst_n),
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
    .log_pop(log.pop),
    .log_count(log.count),
    .busy(stat.status.busy),
    .lock(lock),
    .decision(decision),
    .captured_address(addr_q),
    .captured_write(write_q),
    .captured_wdata(wdata_q),
    .captured_strb(strb_q),
    .staging(staging),
    .irq_events(irq_events),
    .irq_status(irq_status),
    .irq_enable(irq_enable),
    .shadow_load(cfg.shadow_load),
    .shadow(cfg.cfg),
    .algorithm(algorithm),
    .session_clear(stat.session_clear),
    .fail_valid(fail_valid),
    .fail_count(fail_counts),
    .commit(stat.commit),
    .commit_mask(stat.commit_mask),
    .repair_regs(repair_regs)
);
