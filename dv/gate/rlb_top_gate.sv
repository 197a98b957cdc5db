// Gate-level stand-in for rlb_top

// The testbench instantiates rlb_top with the build's parameters. The netlist
// has none, so this wrapper takes them, checks them against the synthesized
// build and connects the ports by name. RLB_GATE_LARGE_256 selects the large
// build at 256 chains, and the small build is the default.
module rlb_top #(
    parameter int NUM_CHAINS = 64,
    parameter int MAX_CHAIN_LENGTH = 512,
    parameter int LONGEST_CHAIN = MAX_CHAIN_LENGTH,
    parameter int NUM_CHANNELS = 4,
    parameter int PRPG_WIDTH = 32,
    parameter int DECOMP_WIDTH = 64,
    parameter int MISR_WIDTH = 32,
    parameter int NUM_DOMAINS = 8,
    parameter int NUM_GROUPS = 8,
    parameter int SEED_ENTRIES = 16,
    parameter int MASK_ENTRIES = 64
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [            15:0] paddr,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [            31:0] pwdata,
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [            31:0] prdata,
    output logic                    pready,
    output logic                    pslverr,
    input  logic                    sm_start,
    input  logic                    sm_abort,
    input  logic [NUM_CHANNELS-1:0] chan_in,
    output logic [NUM_CHANNELS-1:0] chan_out,
    output logic [  NUM_CHAINS-1:0] chain_si,
    input  logic [  NUM_CHAINS-1:0] chain_so,
    output logic [ NUM_DOMAINS-1:0] scan_en,
    output logic [ NUM_DOMAINS-1:0] cut_clk_en,
    output logic                    bist_active,
    output logic                    done,
    output logic                    pass,
    output logic                    fail,
    output logic                    irq
);

  // Refuse any build but the synthesized one
`ifdef RLB_GATE_LARGE_256
  if (NUM_CHAINS != 256 || MAX_CHAIN_LENGTH != 256 || LONGEST_CHAIN != 256 || NUM_CHANNELS != 16 ||
      PRPG_WIDTH != 64 || DECOMP_WIDTH != 64 || MISR_WIDTH != 64 || NUM_DOMAINS != 8 ||
      NUM_GROUPS != 32 || SEED_ENTRIES != 16 || MASK_ENTRIES != 64) begin : g_bad_build
    $error("the gate-level netlist is the large build at 256 chains");
  end
`else
  if (NUM_CHAINS != 64 || MAX_CHAIN_LENGTH != 512 || LONGEST_CHAIN != 512 || NUM_CHANNELS != 4 ||
      PRPG_WIDTH != 32 || DECOMP_WIDTH != 64 || MISR_WIDTH != 32 || NUM_DOMAINS != 8 ||
      NUM_GROUPS != 8 || SEED_ENTRIES != 16 || MASK_ENTRIES != 64) begin : g_bad_build
    $error("the gate-level netlist is the small build");
  end
`endif

  rlb_gate_netlist u_netlist (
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
      .sm_start(sm_start),
      .sm_abort(sm_abort),
      .chan_in(chan_in),
      .chan_out(chan_out),
      .chain_si(chain_si),
      .chain_so(chain_so),
      .scan_en(scan_en),
      .cut_clk_en(cut_clk_en),
      .bist_active(bist_active),
      .done(done),
      .pass(pass),
      .fail(fail),
      .irq(irq)
  );
endmodule
