// SRAM BIST top-level testbench

module tb_mbist_top
  import rlb_mbist_pkg::*;
#(
    parameter int NUM_MEMS = 1,
    parameter mem_params_t MEM_ROWS = mem_params_t'(64),
    parameter mem_params_t MEM_COL_MUX = mem_params_t'(4),
    parameter mem_params_t MEM_DATA_WIDTH = mem_params_t'(32),
    parameter mem_params_t MEM_SPARE_ROWS = mem_params_t'(1),
    parameter mem_params_t MEM_SPARE_IOS = mem_params_t'(1),
    parameter mem_params_t MEM_READ_LATENCY = mem_params_t'(1)
);
  localparam int ROW_WIDTH = build_row_width(MEM_ROWS, NUM_MEMS);
  localparam int ADDR_WIDTH = build_addr_width(MEM_ROWS, MEM_COL_MUX, NUM_MEMS);
  localparam int DATA_WIDTH = max_lane(MEM_DATA_WIDTH, NUM_MEMS);
  localparam int IO_WIDTH = index_bits(DATA_WIDTH);

  rlb_mbist_tb_if bus ();

  logic [NUM_MEMS-1:0] mem_test_en;
  logic [NUM_MEMS-1:0] mem_ce;
  logic [NUM_MEMS-1:0] mem_we;
  logic [NUM_MEMS*ADDR_WIDTH-1:0] mem_addr;
  logic [NUM_MEMS*DATA_WIDTH-1:0] mem_wdata;
  logic [NUM_MEMS*DATA_WIDTH-1:0] mem_rdata;
  logic [NUM_MEMS*MAX_SPARES-1:0] repair_row_en;
  logic [NUM_MEMS*MAX_SPARES*ROW_WIDTH-1:0] repair_row_addr;
  logic [NUM_MEMS*MAX_SPARES-1:0] repair_io_en;
  logic [NUM_MEMS*MAX_SPARES*IO_WIDTH-1:0] repair_io_index;
  logic [NUM_MEMS-1:0][63:0] sram_rdata;

  // Clock and cycle count, both resets low from time zero
  initial begin
    bus.clk = 1'b0;
    bus.cycle = 0;
    bus.rst_n = 1'b0;
    bus.repair_rst_n = 1'b0;
    forever #5 bus.clk = ~bus.clk;
  end

  always @(posedge bus.clk) bus.cycle <= bus.cycle + 1;

  // Block under test
  rlb_mbist_top #(
      .NUM_MEMS(NUM_MEMS),
      .MEM_ROWS(MEM_ROWS),
      .MEM_COL_MUX(MEM_COL_MUX),
      .MEM_DATA_WIDTH(MEM_DATA_WIDTH),
      .MEM_SPARE_ROWS(MEM_SPARE_ROWS),
      .MEM_SPARE_IOS(MEM_SPARE_IOS),
      .MEM_READ_LATENCY(MEM_READ_LATENCY)
  ) u_dut (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
      .repair_rst_n(bus.repair_rst_n),
      .paddr(bus.paddr),
      .psel(bus.psel),
      .penable(bus.penable),
      .pwrite(bus.pwrite),
      .pwdata(bus.pwdata),
      .pstrb(bus.pstrb),
      .pprot(bus.pprot),
      .prdata(bus.prdata),
      .pready(bus.pready),
      .pslverr(bus.pslverr),
      .sm_start(bus.sm_start),
      .sm_abort(bus.sm_abort),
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
      .bist_active(bus.bist_active),
      .done(bus.done),
      .pass(bus.pass),
      .fail(bus.fail),
      .irq(bus.irq)
  );

  // Spread the flat vectors into the bundle, whole lanes so that stray high bits show
  always_comb begin
    bus.test_en = '0;
    bus.ce = '0;
    bus.we = '0;
    bus.addr = '0;
    bus.wdata = '0;
    bus.row_en = '0;
    bus.row_addr = '0;
    bus.io_en = '0;
    bus.io_index = '0;
    for (int m = 0; m < NUM_MEMS; m++) begin
      bus.test_en[m] = mem_test_en[m];
      bus.ce[m] = mem_ce[m];
      bus.we[m] = mem_we[m];
      bus.addr[m] = 16'(mem_addr[m*ADDR_WIDTH+:ADDR_WIDTH]);
      bus.wdata[m] = 64'(mem_wdata[m*DATA_WIDTH+:DATA_WIDTH]);
      for (int s = 0; s < MAX_SPARES; s++) begin
        bus.row_en[m][s] = repair_row_en[m*MAX_SPARES+s];
        bus.row_addr[m][s] = 12'(repair_row_addr[(m*MAX_SPARES+s)*ROW_WIDTH+:ROW_WIDTH]);
        bus.io_en[m][s] = repair_io_en[m*MAX_SPARES+s];
        bus.io_index[m][s] = 6'(repair_io_index[(m*MAX_SPARES+s)*IO_WIDTH+:IO_WIDTH]);
      end
    end
  end

  // Memory models, one per memory
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
    rlb_mbist_tb_sram #(
        .MEM_INDEX(m),
        .DW(lane(MEM_DATA_WIDTH, m))
    ) u_sram (
        .bus(bus),
        .rdata(sram_rdata[m])
    );
    assign mem_rdata[m*DATA_WIDTH+:DATA_WIDTH] = DATA_WIDTH'(sram_rdata[m]);
  end

  // Run the test named by +test=
  initial begin
    rlb_mbist_tb_pkg::rlb_mbist_tb_tests tests;
    rlb_mbist_tb_pkg::build_t build;
    build.num_mems = NUM_MEMS;
    for (int m = 0; m < MAX_MEMS; m++) begin
      build.rows[m] = (m < NUM_MEMS) ? lane(MEM_ROWS, m) : 0;
      build.col_mux[m] = (m < NUM_MEMS) ? lane(MEM_COL_MUX, m) : 0;
      build.dw[m] = (m < NUM_MEMS) ? lane(MEM_DATA_WIDTH, m) : 0;
      build.sr[m] = (m < NUM_MEMS) ? lane(MEM_SPARE_ROWS, m) : 0;
      build.si[m] = (m < NUM_MEMS) ? lane(MEM_SPARE_IOS, m) : 0;
      build.rl[m] = (m < NUM_MEMS) ? lane(MEM_READ_LATENCY, m) : 0;
    end
    build.max_rl = max_lane(MEM_READ_LATENCY, NUM_MEMS);
    build.data_width = DATA_WIDTH;
    build.num_bit_bg = bit_backgrounds(DATA_WIDTH);
    tests = new(bus, build);
    tests.main();
  end
endmodule
