// Compactor and MISR miter harness

module rlb_formal_response #(
    parameter int NUM_CHAINS = 16,
    parameter int NUM_CHANNELS = 2,
    parameter int MASK_ENTRIES = 2,
    parameter int MISR_WIDTH = 16,
    parameter bit SINGLE_ERROR = 1'b0,
    localparam int ENTRY_INDEX_WIDTH = (MASK_ENTRIES > 1) ? $clog2(MASK_ENTRIES) : 1,
    localparam int MASK_WORDS = (NUM_CHAINS + rlb_pkg::APB_DATA_WIDTH - 1) / rlb_pkg::APB_DATA_WIDTH,
    localparam int WORD_INDEX_WIDTH = (MASK_WORDS > 1) ? $clog2(MASK_WORDS) : 1,
    localparam int CHAIN_INDEX_WIDTH = $clog2(NUM_CHAINS)
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input rlb_pkg::session_cfg_t                                 cfg,
    input logic                                                  start,
    input logic                                                  clear,
    input logic                                                  pattern_step,
    input logic                                                  so_valid,
    input logic                  [               NUM_CHAINS-1:0] so_data,
    input logic                  [               NUM_CHAINS-1:0] masked_noise,
    input logic                                                  flip_request,
    input logic                  [        CHAIN_INDEX_WIDTH-1:0] flip_chain,
    input logic                                                  mask_req,
    input logic                                                  mask_write,
    input logic                  [        ENTRY_INDEX_WIDTH-1:0] mask_entry,
    input logic                  [         WORD_INDEX_WIDTH-1:0] mask_word,
    input logic                  [  rlb_pkg::APB_DATA_WIDTH-1:0] mask_wdata,
    input logic                  [rlb_pkg::APB_DATA_WIDTH/8-1:0] mask_strb
);

  localparam int TREE_STAGES = rlb_pkg::tree_stages(NUM_CHAINS, NUM_CHANNELS);

  rlb_cfg_if cfg_bus ();
  rlb_ctl_if ctl_bus ();

  assign cfg_bus.cfg = cfg;
  assign ctl_bus.start = start;
  assign ctl_bus.clear = clear;
  assign ctl_bus.pattern_step = pattern_step;

  // Keep register accesses inside the table, as the register file does
  always_comb begin
    assume (int'(mask_word) < MASK_WORDS);
    assume (int'(mask_entry) < MASK_ENTRIES);
  end

  // Build two copies that differ only in so_data
  logic [NUM_CHAINS-1:0] so_difference;

  for (genvar side = 0; side < 2; side++) begin : g_copy
    rlb_scan_if #(.NUM_CHAINS(NUM_CHAINS)) scan_bus ();
    rlb_comp_if #(.NUM_CHANNELS(NUM_CHANNELS)) comp_bus ();
    rlb_sig_if #(.MISR_WIDTH(MISR_WIDTH)) sig_bus ();
    rlb_mask_if #(
        .NUM_CHAINS  (NUM_CHAINS),
        .MASK_ENTRIES(MASK_ENTRIES)
    ) mask_bus ();
    logic [NUM_CHANNELS-1:0] chan_out;

    assign scan_bus.so_data = (side == 0) ? so_data : so_data ^ so_difference;
    assign scan_bus.so_valid = so_valid;
    assign mask_bus.req = mask_req;
    assign mask_bus.write = mask_write;
    assign mask_bus.entry = mask_entry;
    assign mask_bus.word = mask_word;
    assign mask_bus.wdata = mask_wdata;
    assign mask_bus.strb = mask_strb;

    rlb_compactor #(
        .NUM_CHAINS  (NUM_CHAINS),
        .NUM_CHANNELS(NUM_CHANNELS),
        .MASK_ENTRIES(MASK_ENTRIES)
    ) compactor (
        .clk(clk),
        .rst_n(rst_n),
        .chan_out(chan_out),
        .cfg(cfg_bus.unit),
        .ctl(ctl_bus.response),
        .scan(scan_bus.compactor),
        .comp(comp_bus.compactor),
        .mask(mask_bus.compactor)
    );

    rlb_misr #(
        .NUM_CHANNELS(NUM_CHANNELS),
        .MISR_WIDTH  (MISR_WIDTH)
    ) misr (
        .clk  (clk),
        .rst_n(rst_n),
        .cfg  (cfg_bus.unit),
        .ctl  (ctl_bus.response),
        .comp (comp_bus.misr),
        .sig  (sig_bus.misr)
    );
  end

  // Compare the mask state, the table and the unload pipeline of the copies
  logic [NUM_CHAINS-1:0] active_mask;
  logic partials_equal;
  logic control_equal;
  logic tree_equal;
  logic outputs_equal;
  logic comp_valid;
  logic [NUM_CHANNELS-1:0] comp_difference;
  logic [MISR_WIDTH-1:0] signature_difference;

  if (TREE_STAGES == 2) begin : g_partials
    assign partials_equal = g_copy[0].compactor.g_two_stages.partial_q ==
        g_copy[1].compactor.g_two_stages.partial_q;
  end else begin : g_no_partials
    assign partials_equal = 1'b1;
  end

  assign control_equal =
      g_copy[0].compactor.interval_left_q == g_copy[1].compactor.interval_left_q &&
      g_copy[0].compactor.select_entry_q == g_copy[1].compactor.select_entry_q &&
      g_copy[0].compactor.table_data_q == g_copy[1].compactor.table_data_q &&
      g_copy[0].compactor.active_mask_q == g_copy[1].compactor.active_mask_q &&
      g_copy[0].compactor.access_state_q == g_copy[1].compactor.access_state_q &&
      g_copy[0].compactor.rdata_q == g_copy[1].compactor.rdata_q &&
      g_copy[0].compactor.valid_q == g_copy[1].compactor.valid_q &&
      g_copy[0].compactor.u_mask_table.g_flops.memory ==
      g_copy[1].compactor.u_mask_table.g_flops.memory &&
      g_copy[0].compactor.u_mask_table.read_data == g_copy[1].compactor.u_mask_table.read_data;

  assign tree_equal = partials_equal &&
      g_copy[0].compactor.comp_data_q == g_copy[1].compactor.comp_data_q;

  assign outputs_equal = g_copy[0].chan_out == g_copy[1].chan_out &&
      g_copy[0].sig_bus.signature == g_copy[1].sig_bus.signature &&
      g_copy[0].sig_bus.match == g_copy[1].sig_bus.match;

  assign active_mask = g_copy[0].compactor.active_mask_q;
  assign comp_valid = g_copy[0].comp_bus.valid;
  assign comp_difference = g_copy[0].comp_bus.data ^ g_copy[1].comp_bus.data;
  assign signature_difference = g_copy[0].sig_bus.signature ^ g_copy[1].sig_bus.signature;

  // Start both copies in one state
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) initial_cycle <= 1'b0;

  always_comb begin
    if (initial_cycle) assume (control_equal && tree_equal && outputs_equal);
  end

  if (!SINGLE_ERROR) begin : g_masked_noise
    assign so_difference = masked_noise & active_mask;

    // Masked chains never reach the compactor flops, chan_out or the MISR
    always_comb begin
      assert (control_equal);
      assert (tree_equal);
      assert (outputs_equal);
      assert (!comp_valid || comp_difference == '0);
      assert (signature_difference == '0);
    end

  end else begin : g_single_error
    // Cycles from the error to the first MISR state that holds it
    localparam int ARRIVAL = TREE_STAGES + 1;
    localparam int AGE_WIDTH = $clog2(ARRIVAL + 1);

    logic flipped = 1'b0;
    logic [AGE_WIDTH-1:0] age = '0;
    logic flip;

    // Flip one bit of one unmasked chain in one unload cycle
    assign flip = flip_request && !flipped && so_valid && int'(flip_chain) < NUM_CHAINS &&
        !active_mask[flip_chain];
    assign so_difference = flip ? NUM_CHAINS'(1) << flip_chain : '0;

    // Count the cycles since the error, up to its arrival in the MISR
    always_ff @(posedge clk) begin
      if (flip) begin
        flipped <= 1'b1;
        age <= AGE_WIDTH'(1);
      end else if (flipped && age != AGE_WIDTH'(ARRIVAL)) begin
        age <= age + AGE_WIDTH'(1);
      end
    end

    // Keep start, abort and reset away after the error, because they clear the signature
    always_comb begin
      if (flipped || flip) assume (rst_n && !start && !clear);
    end

    // The copies agree until the error, and their signatures never agree again
    always_comb begin
      assert (control_equal);
      if (!flipped || age == AGE_WIDTH'(ARRIVAL)) assert (tree_equal);
      if (!flipped || age != AGE_WIDTH'(ARRIVAL)) assert (signature_difference == '0);
      if (flipped && age == AGE_WIDTH'(TREE_STAGES)) begin
        assert (comp_valid && comp_difference != '0);
        assert ((comp_difference & (comp_difference - NUM_CHANNELS'(1))) == '0);
      end
      if (flipped && age == AGE_WIDTH'(ARRIVAL)) assert (signature_difference != '0);
    end
  end

endmodule
