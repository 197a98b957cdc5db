// Compactor assertions

module rlb_compactor_checker #(
    parameter int NUM_CHAINS = 64,
    parameter int NUM_CHANNELS = 4,
    parameter int MASK_ENTRIES = 64,
    localparam int ENTRY_INDEX_WIDTH = (MASK_ENTRIES > 1) ? $clog2(MASK_ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CHANNELS-1:0] chan_out,
    input logic start,
    input logic clear,
    input logic pattern_step,
    input logic mask_en,
    input logic so_valid,
    input logic [NUM_CHAINS-1:0] so_data,
    input logic [NUM_CHAINS-1:0] active_mask,
    input logic [NUM_CHAINS-1:0] gated_so,
    input logic comp_valid,
    input logic [NUM_CHANNELS-1:0] comp_data,
    input logic table_read,
    input logic ram_request,
    input logic ram_write,
    input logic [ENTRY_INDEX_WIDTH-1:0] ram_address,
    input logic [NUM_CHAINS-1:0] ram_read_data,
    input logic mask_req,
    input logic mask_write,
    input logic [ENTRY_INDEX_WIDTH-1:0] mask_entry,
    input logic mask_ack,
    input logic access_read
);

  localparam int TREE_STAGES = rlb_pkg::tree_stages(NUM_CHAINS, NUM_CHANNELS);

  // Register accesses answer within this many cycles of the request
  localparam int ACCESS_MIN_CYCLES = 2;
  localparam int ACCESS_MAX_CYCLES = 4;

  logic restart;
  logic [NUM_CHANNELS-1:0] unmasked_parity;

  assign restart = start | clear;

  // Recompute each channel from the unmasked chains
  always_comb begin
    unmasked_parity = '0;
    for (int chain = 0; chain < NUM_CHAINS; chain++) begin
      if (!active_mask[chain]) begin
        unmasked_parity[chain%NUM_CHANNELS] ^= so_data[chain];
      end
    end
  end

  // Check that a masked chain reaches no tree input
  property p_masked_gated;
    @(posedge clk) disable iff (!rst_n) (gated_so & active_mask) == '0;
  endproperty
  a_masked_gated :
  assert property (p_masked_gated)
  else $error("masked chain reaches the XOR tree");

  // Check that the compactor flops hold the parity of the unmasked chains only
  property p_masked_parity;
    @(posedge clk) disable iff (!rst_n) so_valid ##0 !restart [* TREE_STAGES] |=>
        comp_data == $past(
        unmasked_parity, TREE_STAGES
    );
  endproperty
  a_masked_parity :
  assert property (p_masked_parity)
  else $error("compactor flops differ from the parity of the unmasked chains");

  // Check that chan_out holds the parity of the unmasked chains only
  property p_masked_chan_out;
    @(posedge clk) disable iff (!rst_n) so_valid ##0 !restart [* TREE_STAGES + 1] |=>
        chan_out == $past(
        unmasked_parity, TREE_STAGES + 1
    );
  endproperty
  a_masked_chan_out :
  assert property (p_masked_chan_out)
  else $error("chan_out differs from the parity of the unmasked chains");

  // Check that the mask is all zeros without MASK_EN
  property p_mask_off;
    @(posedge clk) disable iff (!rst_n) so_valid && !mask_en |-> active_mask == '0;
  endproperty
  a_mask_off :
  assert property (p_mask_off)
  else $error("chain masked with MASK_EN clear");

  // Check that the active mask never changes during an unload
  property p_mask_stable;
    @(posedge clk) disable iff (!rst_n) so_valid && !restart |-> $stable(
        active_mask
    );
  endproperty
  a_mask_stable :
  assert property (p_mask_stable)
  else $error("active mask changed during an unload");

  // Check that pattern_step reads the table and loads the active mask two cycles later
  property p_table_read;
    @(posedge clk) disable iff (!rst_n)
        pattern_step && mask_en && !clear |-> table_read && ram_request && !ram_write;
  endproperty
  a_table_read :
  assert property (p_table_read)
  else $error("pattern_step did not read the mask table");

  property p_mask_load;
    @(posedge clk) disable iff (!rst_n) table_read ##1 !restart |=> active_mask == $past(
        ram_read_data
    );
  endproperty
  a_mask_load :
  assert property (p_mask_load)
  else $error("active mask not loaded from the table read");

  // Check the register-side handshake and its bound
  property p_ack_bound;
    @(posedge clk) disable iff (!rst_n) $rose(
        mask_req
    ) |-> ##[ACCESS_MIN_CYCLES:ACCESS_MAX_CYCLES] mask_ack;
  endproperty
  a_ack_bound :
  assert property (p_ack_bound)
  else $error("mask-table access not answered within %0d cycles", ACCESS_MAX_CYCLES);

  property p_ack_once;
    @(posedge clk) disable iff (!rst_n) mask_ack |-> mask_req ##1 !mask_ack;
  endproperty
  a_ack_once :
  assert property (p_ack_once)
  else $error("mask-table ack without a request or twice");

  // Check that a RAM write is the second half of a read-modify-write of the same word
  property p_write_after_read;
    @(posedge clk) disable iff (!rst_n)
        ram_request && ram_write |-> mask_req && mask_write && ram_address == mask_entry &&
        $past(
        ram_request && !ram_write && ram_address == mask_entry
    );
  endproperty
  a_write_after_read :
  assert property (p_write_after_read)
  else $error("mask-table write without the read of its word");

  // Check that a register write reaches the RAM exactly once and a read never writes
  // A write in the ack cycle itself still counts, so the check adds the current cycle.
  logic [1:0] request_writes;

  always_ff @(posedge clk) begin
    if (!rst_n || mask_ack) begin
      request_writes <= '0;
    end else if (ram_request && ram_write && request_writes != '1) begin
      request_writes <= request_writes + 2'd1;
    end
  end

  a_write_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_ack |-> request_writes + 2'(ram_request && ram_write) == 2'(mask_write))
  else $error("mask-table write not performed exactly once");

  // Check that the session read wins the RAM
  property p_session_first;
    @(posedge clk) disable iff (!rst_n) table_read |-> !ram_write;
  endproperty
  a_session_first :
  assert property (p_session_first)
  else $error("register access took the RAM from a session read");

  a_session_owns_port :
  assert property (@(posedge clk) disable iff (!rst_n) table_read |-> !access_read)
  else $error("register access started in a session read cycle");

  // Check the unload latency, so_valid in t + 1 to comp.valid in t + D - 1
  property p_valid_latency;
    @(posedge clk) disable iff (!rst_n) so_valid ##0 !restart [* TREE_STAGES] |=> comp_valid;
  endproperty
  a_valid_latency :
  assert property (p_valid_latency)
  else $error("comp.valid missing %0d cycles after so_valid", TREE_STAGES);

  property p_valid_source;
    @(posedge clk) disable iff (!rst_n) !so_valid |-> ##TREE_STAGES !comp_valid;
  endproperty
  a_valid_source :
  assert property (p_valid_source)
  else $error("comp.valid without so_valid %0d cycles before", TREE_STAGES);

  // Check that start and clear empty the pipeline
  property p_restart_flush;
    @(posedge clk) disable iff (!rst_n) restart |=> !comp_valid [* TREE_STAGES];
  endproperty
  a_restart_flush :
  assert property (p_restart_flush)
  else $error("comp.valid after start or clear");

  property p_restart_zero;
    @(posedge clk) disable iff (!rst_n) restart |=> chan_out == '0;
  endproperty
  a_restart_zero :
  assert property (p_restart_zero)
  else $error("chan_out not zero after start or clear");

  // Check that chan_out loads only valid compactor data
  property p_chan_out_hold;
    logic [NUM_CHANNELS-1:0] held;
    @(posedge clk) disable iff (!rst_n) (!comp_valid && !restart,
    held = chan_out
    ) |=> chan_out == held;
  endproperty
  a_chan_out_hold :
  assert property (p_chan_out_hold)
  else $error("chan_out changed without comp.valid, start or clear");

  property p_chan_out_load;
    logic [NUM_CHANNELS-1:0] loaded;
    @(posedge clk) disable iff (!rst_n) (comp_valid && !restart,
    loaded = comp_data
    ) |=> chan_out == loaded;
  endproperty
  a_chan_out_load :
  assert property (p_chan_out_load)
  else $error("chan_out did not load comp.data");

  // Check the reset values
  property p_reset_zero;
    @(posedge clk) !rst_n |=> chan_out == '0 && !comp_valid;
  endproperty
  a_reset_zero :
  assert property (p_reset_zero)
  else $error("chan_out or comp.valid set after reset");

endmodule

bind rlb_compactor rlb_compactor_checker #(
    .NUM_CHAINS  (NUM_CHAINS),
    .NUM_CHANNELS(NUM_CHANNELS),
    .MASK_ENTRIES(MASK_ENTRIES)
) u_compactor_checker (
    .clk(clk),
    .rst_n(rst_n),
    .chan_out(chan_out),
    .start(ctl.start),
    .clear(ctl.clear),
    .pattern_step(ctl.pattern_step),
    .mask_en(cfg.cfg.mask_en),
    .so_valid(scan.so_valid),
    .so_data(scan.so_data),
    .active_mask(active_mask_q),
    .gated_so(gated_so),
    .comp_valid(comp.valid),
    .comp_data(comp.data),
    .table_read(table_read),
    .ram_request(ram_request),
    .ram_write(ram_write),
    .ram_address(ram_address),
    .ram_read_data(ram_read_data),
    .mask_req(mask.req),
    .mask_write(mask.write),
    .mask_entry(mask.entry),
    .mask_ack(mask.ack),
    .access_read(access_read)
);
