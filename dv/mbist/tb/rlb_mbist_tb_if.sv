// SRAM BIST testbench port bundle

// The testbench classes drive and read these through a virtual interface,
// which lint does not follow.
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL
interface rlb_mbist_tb_if;
  localparam int WIDEST_MEMS = 8;

  logic clk;
  logic rst_n;
  logic repair_rst_n;

  // APB4
  logic [15:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // Safety manager
  logic sm_start;
  logic sm_abort;

  // Memory pins, one lane per memory at the widest build
  logic [WIDEST_MEMS-1:0] test_en;
  logic [WIDEST_MEMS-1:0] ce;
  logic [WIDEST_MEMS-1:0] we;
  logic [WIDEST_MEMS-1:0][15:0] addr;
  logic [WIDEST_MEMS-1:0][63:0] wdata;
  logic [WIDEST_MEMS-1:0][1:0] row_en;
  logic [WIDEST_MEMS-1:0][1:0][11:0] row_addr;
  logic [WIDEST_MEMS-1:0][1:0] io_en;
  logic [WIDEST_MEMS-1:0][1:0][5:0] io_index;

  // Result
  logic bist_active;
  logic done;
  logic pass;
  logic fail;
  logic irq;

  // Rising edges of clk so far, so cycle t reads t between edge t and t + 1
  longint cycle;

  // Memory models call the reference model only once it holds the build
  bit model_ready;
endinterface
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on UNDRIVEN
