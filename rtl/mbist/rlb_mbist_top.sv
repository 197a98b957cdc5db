// Rancocas SRAM BIST top level

module rlb_mbist_top
  import rlb_mbist_pkg::*;
#(
    parameter int NUM_MEMS = 1,
    parameter mem_params_t MEM_ROWS = mem_params_t'(64),
    parameter mem_params_t MEM_COL_MUX = mem_params_t'(4),
    parameter mem_params_t MEM_DATA_WIDTH = mem_params_t'(32),
    parameter mem_params_t MEM_SPARE_ROWS = mem_params_t'(1),
    parameter mem_params_t MEM_SPARE_IOS = mem_params_t'(1),
    parameter mem_params_t MEM_READ_LATENCY = mem_params_t'(1),
    localparam int ROW_WIDTH = build_row_width(MEM_ROWS, NUM_MEMS),
    localparam int ADDR_WIDTH = build_addr_width(MEM_ROWS, MEM_COL_MUX, NUM_MEMS),
    localparam int DATA_WIDTH = max_lane(MEM_DATA_WIDTH, NUM_MEMS),
    localparam int IO_WIDTH = index_bits(DATA_WIDTH)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     repair_rst_n,
    // APB4 slave
    input  logic [                             15:0] paddr,
    input  logic                                     psel,
    input  logic                                     penable,
    input  logic                                     pwrite,
    input  logic [                             31:0] pwdata,
    input  logic [                              3:0] pstrb,
    input  logic [                              2:0] pprot,
    output logic [                             31:0] prdata,
    output logic                                     pready,
    output logic                                     pslverr,
    // Safety manager
    input  logic                                     sm_start,
    input  logic                                     sm_abort,
    // Memory test ports
    output logic [                     NUM_MEMS-1:0] mem_test_en,
    output logic [                     NUM_MEMS-1:0] mem_ce,
    output logic [                     NUM_MEMS-1:0] mem_we,
    output logic [          NUM_MEMS*ADDR_WIDTH-1:0] mem_addr,
    output logic [          NUM_MEMS*DATA_WIDTH-1:0] mem_wdata,
    input  logic [          NUM_MEMS*DATA_WIDTH-1:0] mem_rdata,
    // Repair
    output logic [          NUM_MEMS*MAX_SPARES-1:0] repair_row_en,
    output logic [NUM_MEMS*MAX_SPARES*ROW_WIDTH-1:0] repair_row_addr,
    output logic [          NUM_MEMS*MAX_SPARES-1:0] repair_io_en,
    output logic [ NUM_MEMS*MAX_SPARES*IO_WIDTH-1:0] repair_io_index,
    // Result
    output logic                                     bist_active,
    output logic                                     done,
    output logic                                     pass,
    output logic                                     fail,
    output logic                                     irq
);

  localparam int MAX_RL = max_lane(MEM_READ_LATENCY, NUM_MEMS);

  // Build checks
  if (NUM_MEMS < 1 || NUM_MEMS > MAX_MEMS) begin : g_bad_mems
    $error("NUM_MEMS out of range");
  end
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_check
    localparam int Rows = lane(MEM_ROWS, m);
    localparam int ColMux = lane(MEM_COL_MUX, m);
    localparam int Width = lane(MEM_DATA_WIDTH, m);
    if (Rows < 2 || Rows > MAX_ROWS) begin : g_bad_rows
      $error("MEM_ROWS out of range");
    end
    if (ColMux != 1 && ColMux != 2 && ColMux != 4 && ColMux != 8) begin : g_bad_col_mux
      $error("MEM_COL_MUX must be 1, 2, 4 or 8");
    end
    if (Width < MIN_DATA_WIDTH || Width > MAX_DATA_WIDTH) begin : g_bad_width
      $error("MEM_DATA_WIDTH out of range");
    end
    if (lane(
            MEM_SPARE_ROWS, m
        ) > MAX_SPARES || lane(
            MEM_SPARE_IOS, m
        ) > MAX_SPARES) begin : g_bad_spares
      $error("MEM_SPARE_ROWS or MEM_SPARE_IOS out of range");
    end
    if (lane(
            MEM_READ_LATENCY, m
        ) < 1 || lane(
            MEM_READ_LATENCY, m
        ) > MAX_READ_LATENCY) begin : g_bad_latency
      $error("MEM_READ_LATENCY out of range");
    end
  end

  // Unit interfaces
  rlb_mbist_cfg_if #(.NUM_MEMS(NUM_MEMS)) cfg_bus ();
  rlb_mbist_stat_if #(.NUM_MEMS(NUM_MEMS)) stat_bus ();
  rlb_mbist_seq_if seq_bus ();
  rlb_mbist_op_if op_bus ();
  rlb_mbist_port_if #(.NUM_MEMS(NUM_MEMS)) port_bus ();
  rlb_mbist_fail_if #(.NUM_MEMS(NUM_MEMS)) fail_bus ();
  rlb_mbist_bira_if #(.NUM_MEMS(NUM_MEMS)) bira_bus ();
  rlb_mbist_log_if log_bus ();

  // Register file
  rlb_mbist_regfile #(
      .NUM_MEMS(NUM_MEMS),
      .MEM_ROWS(MEM_ROWS),
      .MEM_COL_MUX(MEM_COL_MUX),
      .MEM_DATA_WIDTH(MEM_DATA_WIDTH),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_IOS(MEM_SPARE_IOS),
      .MEM_READ_LATENCY(MEM_READ_LATENCY)
  ) u_regfile (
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

  // Session controller
  rlb_mbist_ctrl #(
      .NUM_MEMS(NUM_MEMS),
      .MEM_ROWS(MEM_ROWS),
      .MEM_COL_MUX(MEM_COL_MUX),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_IOS(MEM_SPARE_IOS),
      .MAX_RL(MAX_RL)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .sm_start(sm_start),
      .sm_abort(sm_abort),
      .bist_active(bist_active),
      .done(done),
      .pass(pass),
      .fail(fail),
      .cfg(cfg_bus.ctrl),
      .stat(stat_bus.ctrl),
      .seq(seq_bus.ctrl),
      .ports(port_bus.ctrl),
      .bira(bira_bus.ctrl),
      .fails(fail_bus.sink),
      .log(log_bus.ctrl)
  );

  // March sequencer
  rlb_mbist_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_bus.seq),
      .seq(seq_bus.seq),
      .op(op_bus.seq)
  );

  // Memory ports and their analyzers
  // Each port and analyzer share one memory interface, which the top copies into
  // the shared buses so that every element of them has one driver.
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
    localparam int Width = lane(MEM_DATA_WIDTH, m);

    rlb_mbist_mem_if mem_bus ();

    assign fail_bus.fail[m] = mem_bus.fail;
    assign port_bus.mark_row[m] = mem_bus.mark_row;
    assign port_bus.mark_io[m] = mem_bus.mark_io;
    assign bira_bus.fail_seen[m] = mem_bus.fail_seen;
    assign bira_bus.found[m] = mem_bus.found;
    assign bira_bus.solution[m] = mem_bus.solution;

    rlb_mbist_port #(
        .MEM_INDEX(m),
        .NUM_MEMS(NUM_MEMS),
        .ROWS(lane(MEM_ROWS, m)),
        .COL_MUX(lane(MEM_COL_MUX, m)),
        .DATA_WIDTH(Width),
        .SPARE_ROWS(lane(MEM_SPARE_ROWS, m)),
        .SPARE_IOS(lane(MEM_SPARE_IOS, m)),
        .READ_LATENCY(lane(MEM_READ_LATENCY, m)),
        .ADDR_LANE(ADDR_WIDTH),
        .DATA_LANE(DATA_WIDTH),
        .ROW_LANE(ROW_WIDTH),
        .IO_LANE(IO_WIDTH)
    ) u_port (
        .clk(clk),
        .rst_n(rst_n),
        .cfg(cfg_bus.port),
        .op(op_bus.port),
        .ctl(port_bus.port),
        .mem(mem_bus.port),
        .mem_test_en(mem_test_en[m]),
        .mem_ce(mem_ce[m]),
        .mem_we(mem_we[m]),
        .mem_addr(mem_addr[m*ADDR_WIDTH+:ADDR_WIDTH]),
        .mem_wdata(mem_wdata[m*DATA_WIDTH+:DATA_WIDTH]),
        .mem_rdata(mem_rdata[m*DATA_WIDTH+:DATA_WIDTH]),
        .repair_row_en(repair_row_en[m*MAX_SPARES+:MAX_SPARES]),
        .repair_row_addr(repair_row_addr[m*MAX_SPARES*ROW_WIDTH+:MAX_SPARES*ROW_WIDTH]),
        .repair_io_en(repair_io_en[m*MAX_SPARES+:MAX_SPARES]),
        .repair_io_index(repair_io_index[m*MAX_SPARES*IO_WIDTH+:MAX_SPARES*IO_WIDTH])
    );

    rlb_mbist_bira #(
        .MEM_INDEX(m),
        .NUM_MEMS(NUM_MEMS),
        .ROWS(lane(MEM_ROWS, m)),
        .DATA_WIDTH(Width),
        .SPARE_ROWS(lane(MEM_SPARE_ROWS, m)),
        .SPARE_IOS(lane(MEM_SPARE_IOS, m))
    ) u_bira (
        .clk  (clk),
        .rst_n(rst_n),
        .bira (bira_bus.bira),
        .mem  (mem_bus.bira)
    );
  end

  // Fail log
  rlb_mbist_fail_log #(
      .NUM_MEMS(NUM_MEMS)
  ) u_fail_log (
      .clk  (clk),
      .rst_n(rst_n),
      .fails(fail_bus.sink),
      .log  (log_bus.log)
  );

endmodule
