// Streaming-scan testbench port bundle

// The testbench classes drive and read these through a virtual interface,
// which lint does not follow.
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL
interface rlb_ssn_tb_if;
  localparam int WIDEST_HOSTS = 16;
  localparam int WIDEST_LANES = 32;
  localparam int WIDEST_BUS = 64;

  logic clk;
  logic rst_n;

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

  // Scan bus
  logic [WIDEST_BUS-1:0] in_data;
  logic in_valid;
  logic [WIDEST_BUS-1:0] out_data;
  logic out_valid;

  // Core side, one lane group per host at the widest build
  logic [WIDEST_HOSTS-1:0][WIDEST_LANES-1:0] chan_in;
  logic [WIDEST_HOSTS-1:0][WIDEST_LANES-1:0] chan_out;
  logic [WIDEST_HOSTS-1:0] scan_en;
  logic [WIDEST_HOSTS-1:0] shift_en;
  logic [WIDEST_HOSTS-1:0] capture_en;

  // Result
  logic active;
  logic done;
  logic pass;
  logic fail;
  logic irq;

  // Rising edges of clk so far, so cycle t reads t between edge t and t + 1
  longint cycle;
endinterface
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on UNDRIVEN
