// SRAM BIST register file proof harness

module rlb_mbist_formal_apb
  import rlb_mbist_pkg::*;
#(
    parameter int NUM_MEMS = 1,
    parameter mem_params_t MEM_ROWS = mem_params_t'(2),
    parameter mem_params_t MEM_COL_MUX = mem_params_t'(1),
    parameter mem_params_t MEM_DATA_WIDTH = mem_params_t'(4),
    parameter mem_params_t MEM_SPARE_ROWS = mem_params_t'(1),
    parameter mem_params_t MEM_SPARE_IOS = mem_params_t'(1),
    parameter mem_params_t MEM_READ_LATENCY = mem_params_t'(1)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               repair_rst_n,
    input logic        [                15:0] paddr,
    input logic                               psel,
    input logic                               penable,
    input logic                               pwrite,
    input logic        [                31:0] pwdata,
    input logic        [                 3:0] pstrb,
    input logic        [                 2:0] pprot,
    // Controller, log and port side, free
    input status_t                            status,
    input logic        [ CFG_ERROR_WIDTH-1:0] cfg_error,
    input mem_result_t [        NUM_MEMS-1:0] mem_result,
    input logic        [       IRQ_WIDTH-1:0] events,
    input logic                               session_clear,
    input logic                               commit,
    input logic        [        NUM_MEMS-1:0] commit_mask,
    input repair_t     [        NUM_MEMS-1:0] commit_value,
    input logic                               shadow_load,
    input logic        [ LOG_COUNT_WIDTH-1:0] log_count,
    input log_entry_t                         log_head,
    input logic        [FAIL_COUNT_WIDTH-1:0] log_dropped,
    input logic                               log_drop,
    input fail_event_t [        NUM_MEMS-1:0] fail
);

  localparam logic [15:0] ADDR_RESERVED = 16'h020C;

  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  rlb_mbist_cfg_if #(.NUM_MEMS(NUM_MEMS)) cfg_bus ();
  rlb_mbist_stat_if #(.NUM_MEMS(NUM_MEMS)) stat_bus ();
  rlb_mbist_log_if log_bus ();
  rlb_mbist_fail_if #(.NUM_MEMS(NUM_MEMS)) fail_bus ();

  rlb_mbist_regfile #(
      .NUM_MEMS(NUM_MEMS),
      .MEM_ROWS(MEM_ROWS),
      .MEM_COL_MUX(MEM_COL_MUX),
      .MEM_DATA_WIDTH(MEM_DATA_WIDTH),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_IOS(MEM_SPARE_IOS),
      .MEM_READ_LATENCY(MEM_READ_LATENCY)
  ) dut (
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
      .cfg(cfg_bus.regfile),
      .stat(stat_bus.regfile),
      .log(log_bus.regfile),
      .fails(fail_bus.sink)
  );

  assign cfg_bus.shadow_load = shadow_load;
  assign stat_bus.status = status;
  assign stat_bus.cfg_error = cfg_error;
  assign stat_bus.events = events;
  assign stat_bus.session_clear = session_clear;
  assign stat_bus.commit = commit;
  assign stat_bus.commit_mask = commit_mask;
  assign log_bus.count = log_count;
  assign log_bus.head = log_head;
  assign log_bus.dropped = log_dropped;
  assign log_bus.drop = log_drop;

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
    assign stat_bus.mem_result[m] = mem_result[m];
    assign stat_bus.commit_value[m] = commit_value[m];
    assign fail_bus.fail[m] = fail[m];
  end

  // Start in reset, then let rst_n fall in any cycle
  logic initialized = 1'b0;

  always_ff @(posedge clk) initialized <= 1'b1;

  always_comb if (!initialized) assume (!rst_n);

  // Drive the APB port by the protocol, the master reset with rst_n
  rlb_formal_apb_master u_master (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pready(pready),
      .paddr(paddr),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb)
  );

  // Decode the register map from the register table
  logic [15:0] word_address;
  logic [15:0] mem_offset;
  logic        mem_owned;
  logic        is_algo;
  logic        is_log;
  logic        is_result;
  logic        is_repair;
  logic        is_guarded;
  logic        is_locked;
  logic        is_mapped;
  logic        is_log_head;

  assign word_address = {paddr[15:2], 2'b00};
  assign mem_offset = word_address & 16'h000F;
  assign mem_owned = 32'((word_address & 16'h00F0) >> 4) < NUM_MEMS;
  assign is_algo = word_address >= ADDR_ALGO && word_address < ADDR_ALGO + 16'(4 * ALGO_ENTRIES);
  assign is_log = word_address >= ADDR_LOG_HEAD0 && word_address <= ADDR_LOG_POP;
  assign is_log_head = word_address >= ADDR_LOG_HEAD0 && word_address <= ADDR_LOG_MASK_HI;
  assign is_result = (word_address & 16'hFF00) == ADDR_MEM_STATUS && mem_owned;
  assign is_repair = (word_address & 16'hFF00) == ADDR_REPAIR_ROW && mem_owned &&
      mem_offset != (ADDR_RESERVED & 16'h000F);
  assign is_guarded = word_address == ADDR_SESSION_CFG || word_address == ADDR_BACKGROUND ||
      word_address == ADDR_PAUSE_CYCLES || is_algo || is_repair;
  assign is_locked = word_address == ADDR_CTRL || is_guarded;
  assign is_mapped = word_address == ADDR_ID || word_address == ADDR_BUILD ||
      word_address == ADDR_STATUS || word_address == ADDR_CFG_ERROR ||
      word_address == ADDR_IRQ_STATUS || word_address == ADDR_IRQ_ENABLE || is_log || is_result ||
      ((word_address & 16'hFF00) == ADDR_REPAIR_ROW && mem_owned) || is_locked;

  // Follow each access through its phases
  logic setup;
  logic decision;
  logic decision_q;
  logic rst_n_q;
  logic refuse;
  logic refuse_q;
  logic write_q;
  logic read_zero_q;
  logic read_id_q;
  logic command_q;

  assign setup = rst_n && psel && !penable;
  assign refuse = !is_mapped || (is_repair && !repair_rst_n) ||
      (pwrite && dut.lock && is_locked) || (pwrite && status.busy && is_guarded);

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
    decision <= setup;
    decision_q <= rst_n && decision;
    refuse_q <= refuse;
    write_q <= pwrite;
    read_zero_q <= !pwrite && is_log_head && log_count == '0;
    read_id_q <= !pwrite && word_address == ADDR_ID;
  end

  assign command_q = decision && pwrite && !refuse && rst_n;

  // Keep last cycle's register state
  session_cfg_t                    staging_q;
  element_t     [ALGO_ENTRIES-1:0] algorithm_q;
  logic         [   IRQ_WIDTH-1:0] irq_enable_q;
  logic                            lock_q;
  repair_t      [    NUM_MEMS-1:0] repair_q;
  logic         [    NUM_MEMS-1:0] repair_loaded_q;
  logic                            refused_write_q;
  logic                            repair_rst_n_q;

  always_ff @(posedge clk) begin
    staging_q <= dut.staging;
    algorithm_q <= dut.algorithm;
    irq_enable_q <= dut.irq_enable;
    lock_q <= dut.lock;
    repair_q <= dut.repair_regs;
    refused_write_q <= decision && rst_n && pwrite && refuse;
    repair_rst_n_q <= repair_rst_n;
    for (int m = 0; m < NUM_MEMS; m++) begin
      repair_loaded_q[m] <= !repair_rst_n || (rst_n && commit && commit_mask[m]) ||
          (decision && rst_n && pwrite && !refuse && is_repair &&
           32'((word_address & 16'h00F0) >> 4) == m);
    end
  end

  always_comb begin
    if (initialized) begin
      // Responses idle from the cycle after a reset cycle
      reset_idle : assert (rst_n_q || (!pready && !pslverr && prdata == '0 && !irq));

      // Exactly one wait state, and an error only with the response
      wait_state : assert (!decision || !pready);
      ready_after_wait : assert (pready == decision_q);
      error_with_ready : assert (!pslverr || pready);

      // Refusal by the rules of the decision cycle
      refused_by_rule : assert (!decision_q || pslverr == refuse_q);
      read_data_only_on_read : assert ((pready && !pslverr && !write_q) || prdata == '0);
      empty_log_reads_zero : assert (!(decision_q && read_zero_q) || prdata == '0);
      id_read : assert (!(decision_q && read_id_q) || prdata == BLOCK_ID);

      // A refused write changes nothing
      refused_write_quiet :
      assert (!refused_write_q || (dut.staging == staging_q && dut.algorithm == algorithm_q &&
                                   dut.irq_enable == irq_enable_q && dut.lock == lock_q));
      refused_write_no_command :
      assert (!(decision && rst_n && pwrite && refuse) ||
              (!stat_bus.apb_start && !stat_bus.apb_abort && !log_bus.pop));
      commands_in_decision :
      assert (!(stat_bus.apb_start || stat_bus.apb_abort || log_bus.pop) || command_q);

      // Tie the captured request to the bus for the induction step
      request_held :
      assert (!decision || (dut.decision && dut.addr_q == paddr[15:2] && dut.write_q == pwrite &&
                            dut.wdata_q == pwdata && dut.strb_q == pstrb));
      no_stray_decision : assert (decision || !dut.decision || !rst_n_q);
    end
  end

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_repair
    always_comb begin
      if (initialized) begin
        repair_reset_zero : assert (repair_rst_n_q || dut.repair_regs[m] == '0);
        repair_source : assert (dut.repair_regs[m] == repair_q[m] || repair_loaded_q[m]);
      end
    end
  end

endmodule
