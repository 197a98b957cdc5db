// SRAM BIST memory pins proof harness

module rlb_mbist_formal_pins
  import rlb_mbist_pkg::*;
#(
    parameter int NUM_MEMS = 1,
    parameter mem_params_t MEM_ROWS = mem_params_t'(2),
    parameter mem_params_t MEM_COL_MUX = mem_params_t'(1),
    parameter mem_params_t MEM_DATA_WIDTH = mem_params_t'(4),
    parameter mem_params_t MEM_SPARE_ROWS = mem_params_t'(1),
    parameter mem_params_t MEM_SPARE_IOS = mem_params_t'(1),
    parameter mem_params_t MEM_READ_LATENCY = mem_params_t'(1),
    localparam int ROW_WIDTH = build_row_width(MEM_ROWS, NUM_MEMS),
    localparam int ADDR_WIDTH = build_addr_width(MEM_ROWS, MEM_COL_MUX, NUM_MEMS),
    localparam int DATA_WIDTH = max_lane(MEM_DATA_WIDTH, NUM_MEMS),
    localparam int IO_WIDTH = index_bits(DATA_WIDTH)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           repair_rst_n,
    input logic [                   15:0] paddr,
    input logic                           psel,
    input logic                           penable,
    input logic                           pwrite,
    input logic [                   31:0] pwdata,
    input logic [                    3:0] pstrb,
    input logic [                    2:0] pprot,
    input logic                           sm_start,
    input logic                           sm_abort,
    input logic [NUM_MEMS*DATA_WIDTH-1:0] mem_rdata
);

  localparam int MAX_RL = max_lane(MEM_READ_LATENCY, NUM_MEMS);
  localparam int SLOT_WIDTH = 2 + ROW_WIDTH + IO_WIDTH;

  typedef logic [MAX_SPARES*SLOT_WIDTH-1:0] repair_pins_t;

  logic [                             31:0] prdata;
  logic                                     pready;
  logic                                     pslverr;
  logic [                     NUM_MEMS-1:0] mem_test_en;
  logic [                     NUM_MEMS-1:0] mem_ce;
  logic [                     NUM_MEMS-1:0] mem_we;
  logic [          NUM_MEMS*ADDR_WIDTH-1:0] mem_addr;
  logic [          NUM_MEMS*DATA_WIDTH-1:0] mem_wdata;
  logic [          NUM_MEMS*MAX_SPARES-1:0] repair_row_en;
  logic [NUM_MEMS*MAX_SPARES*ROW_WIDTH-1:0] repair_row_addr;
  logic [          NUM_MEMS*MAX_SPARES-1:0] repair_io_en;
  logic [ NUM_MEMS*MAX_SPARES*IO_WIDTH-1:0] repair_io_index;
  logic                                     bist_active;
  logic                                     done;
  logic                                     pass;
  logic                                     fail;
  logic                                     irq;

  rlb_mbist_top #(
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
      .sm_start(sm_start),
      .sm_abort(sm_abort),
      .mem_test_en(mem_test_en),
      .mem_ce(mem_ce),
      .mem_we(mem_we),
      .mem_addr(mem_addr),
      .mem_wdata(mem_wdata),
      .mem_rdata(mem_rdata),
      .repair_row_en(repair_row_en),
      .repair_row_addr(repair_row_addr),
      .repair_io_en(repair_io_en),
      .repair_io_index(repair_io_index),
      .bist_active(bist_active),
      .done(done),
      .pass(pass),
      .fail(fail),
      .irq(irq)
  );

  // Start in both resets, then let either fall in any cycle
  // The repair registers hold any value until their first reset, as after power-on.
  logic initialized = 1'b0;

  logic powered = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
    powered <= initialized;
  end

  always_comb if (!initialized) assume (!rst_n && !repair_rst_n);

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

  // Watch the end of a session
  logic    rst_n_q;
  logic    done_q;
  logic    done_rise;
  status_t status;
  logic    aborted_q;
  logic    abort_end;

  assign status = dut.stat_bus.status;

  always_ff @(posedge clk) begin
    rst_n_q   <= rst_n;
    done_q    <= done;
    aborted_q <= status.aborted;
  end

  assign done_rise = done && !done_q;
  assign abort_end = status.aborted && !aborted_q;

  always_comb begin
    if (initialized) begin
      // Ports idle from the cycle after a reset cycle
      reset_idle :
      assert (rst_n_q || (mem_test_en == '0 && mem_ce == '0 && mem_we == '0 && !bist_active &&
                          !done && !pass && !fail && !irq && !pready && !pslverr && prdata == '0));
    end
  end

  // Answer a claim of the safety manager with done and fail at the end of an abort
  always_comb begin
    if (initialized && rst_n_q) begin
      abort_answer :
      assert (!abort_end || (done == (status.sm_session || status.sm_missed) && fail == done &&
                             !pass));
    end
  end

  // Per-memory pin rules
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
    localparam int Latency = lane(MEM_READ_LATENCY, m);

    // Gather the repair pins and the pins that the registers call for
    // The registers hold only the memory's implemented bits, so the lanes lose nothing.
    repair_pins_t pins;
    repair_pins_t register_pins;
    repair_pins_t pins_q;
    repair_pins_t register_pins_q;
    repair_t      registers;

    assign registers = dut.u_regfile.repair_regs[m];

    for (genvar s = 0; s < MAX_SPARES; s++) begin : g_slot
      assign pins[s*SLOT_WIDTH+:SLOT_WIDTH] = {
        repair_row_en[m*MAX_SPARES+s],
        repair_row_addr[(m*MAX_SPARES+s)*ROW_WIDTH+:ROW_WIDTH],
        repair_io_en[m*MAX_SPARES+s],
        repair_io_index[(m*MAX_SPARES+s)*IO_WIDTH+:IO_WIDTH]
      };
      assign register_pins[s*SLOT_WIDTH+:SLOT_WIDTH] = {
        registers.row_en[s],
        registers.row_addr[s][ROW_WIDTH-1:0],
        registers.io_en[s],
        registers.io_index[s][IO_WIDTH-1:0]
      };
    end

    // Keep the recent test enables, reads and repair pins
    logic [        1:0] test_en_q;
    logic [Latency-1:0] read_q;
    logic               changed_q;

    always_ff @(posedge clk) begin
      test_en_q <= {test_en_q[0], mem_test_en[m]};
      pins_q <= pins;
      register_pins_q <= register_pins;
      changed_q <= rst_n_q && pins != pins_q;
      if (!rst_n) begin
        read_q <= '0;
      end else begin
        read_q <= Latency'({read_q, mem_ce[m] && !mem_we[m]});
      end
    end

    // Repair pins follow the registers outside test mode, apart from cycle E
    // A done raised by the end of an abort is not cycle E and gets no exception.
    always_comb begin
      if (powered) begin
        repair_follow :
        assert (mem_test_en[m] || (done_rise && !abort_end) || pins == register_pins_q);
      end
    end

    always_comb begin
      if (initialized && rst_n_q) begin
        // Accesses only in test mode, at least two cycles after it began
        access_in_test : assert (!mem_ce[m] || (mem_test_en[m] && test_en_q == 2'b11));
        write_is_access : assert (!mem_we[m] || mem_ce[m]);

        // Test mode held until the last read word is sampled
        read_word_in_test : assert (!read_q[Latency-1] || mem_test_en[m]);

        // A memory outside the session stays out of test mode
        selected_only : assert (!mem_test_en[m] || dut.cfg_bus.cfg.mem_select[m]);

        // Repair pins change with no read in flight and no access in the next cycle
        repair_quiet : assert (!(pins != pins_q) || (!mem_ce[m] && read_q == '0));
        repair_gap : assert (!changed_q || !mem_ce[m]);
      end
    end
  end

endmodule
