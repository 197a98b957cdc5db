// Top-level testbench

module tb_top #(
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
    parameter int MASK_ENTRIES = 64,
    parameter bit DEMO_CUT = 1'b0
);
  rlb_tb_if bus ();

  logic [NUM_CHANNELS-1:0] chan_out;
  logic [NUM_CHAINS-1:0] chain_si;
  logic [NUM_CHAINS-1:0] chain_so;
  logic [NUM_DOMAINS-1:0] scan_en;
  logic [NUM_DOMAINS-1:0] cut_clk_en;
  logic [NUM_DOMAINS-1:0] gated_clk;

  // Clock and cycle count
  initial begin
    bus.clk   = 1'b0;
    bus.cycle = 0;
    forever #5 bus.clk = ~bus.clk;
  end

  always @(posedge bus.clk) bus.cycle <= bus.cycle + 1;

  // Block under test
  rlb_top #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_CHAIN_LENGTH(MAX_CHAIN_LENGTH),
      .LONGEST_CHAIN(LONGEST_CHAIN),
      .NUM_CHANNELS(NUM_CHANNELS),
      .PRPG_WIDTH(PRPG_WIDTH),
      .DECOMP_WIDTH(DECOMP_WIDTH),
      .MISR_WIDTH(MISR_WIDTH),
      .NUM_DOMAINS(NUM_DOMAINS),
      .NUM_GROUPS(NUM_GROUPS),
      .SEED_ENTRIES(SEED_ENTRIES),
      .MASK_ENTRIES(MASK_ENTRIES)
  ) u_dut (
      .clk(bus.clk),
      .rst_n(bus.rst_n),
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
      .chan_in(bus.chan_in[NUM_CHANNELS-1:0]),
      .chan_out(chan_out),
      .chain_si(chain_si),
      .chain_so(chain_so),
      .scan_en(scan_en),
      .cut_clk_en(cut_clk_en),
      .bist_active(bus.bist_active),
      .done(bus.done),
      .pass(bus.pass),
      .fail(bus.fail),
      .irq(bus.irq)
  );

  // Widen the build's vectors into the bundle
  always_comb begin
    bus.chan_out = '0;
    bus.chan_out[NUM_CHANNELS-1:0] = chan_out;
    bus.chain_si = '0;
    bus.chain_si[NUM_CHAINS-1:0] = chain_si;
    bus.chain_so = '0;
    bus.chain_so[NUM_CHAINS-1:0] = chain_so;
    bus.scan_en = '0;
    bus.scan_en[NUM_DOMAINS-1:0] = scan_en;
    bus.cut_clk_en = '0;
    bus.cut_clk_en[NUM_DOMAINS-1:0] = cut_clk_en;
  end

  // Clock gates, one per domain
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_gate
    rlb_tb_clock_gate u_gate (
        .clk(bus.clk),
        .enable(cut_clk_en[d]),
        .gated_clk(gated_clk[d])
    );
  end

  // CUT model: the generic one, or the demonstration CUT in its scan wrapper
  if (DEMO_CUT) begin : g_demo_cut
    rlb_tb_demo_cut #(
        .NUM_CHAINS(NUM_CHAINS),
        .NUM_DOMAINS(NUM_DOMAINS),
        .LONGEST_CHAIN(LONGEST_CHAIN)
    ) u_cut (
        .clk(bus.clk),
        .gated_clk(gated_clk),
        .scan_en(scan_en),
        .cut_clk_en(cut_clk_en),
        .chain_si(chain_si),
        .chain_so(chain_so),
        .bus(bus)
    );
  end else begin : g_generic_cut
    rlb_tb_cut #(
        .NUM_CHAINS(NUM_CHAINS),
        .NUM_DOMAINS(NUM_DOMAINS),
        .LONGEST_CHAIN(LONGEST_CHAIN)
    ) u_cut (
        .clk(bus.clk),
        .gated_clk(gated_clk),
        .scan_en(scan_en),
        .cut_clk_en(cut_clk_en),
        .chain_si(chain_si),
        .chain_so(chain_so),
        .bus(bus)
    );
  end

  // Run the test named by +test=
  initial begin
    rlb_tb_pkg::rlb_tb_claim_tests tests;
    rlb_tb_pkg::build_t build;
    build.num_chains = NUM_CHAINS;
    build.max_chain_length = MAX_CHAIN_LENGTH;
    build.longest_chain = LONGEST_CHAIN;
    build.num_channels = NUM_CHANNELS;
    build.prpg_width = PRPG_WIDTH;
    build.decomp_width = DECOMP_WIDTH;
    build.misr_width = MISR_WIDTH;
    build.num_domains = NUM_DOMAINS;
    build.num_groups = NUM_GROUPS;
    build.seed_entries = SEED_ENTRIES;
    build.mask_entries = MASK_ENTRIES;
    tests = new(bus, build);
    tests.main();
  end
endmodule
