// Compactor cover points

module rlb_compactor_cover #(
    parameter int NUM_CHAINS = 64
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  so_valid,
    input logic                  mask_en,
    input logic [NUM_CHAINS-1:0] active_mask,
    input logic                  access_idle,
    input logic                  access_request,
    input logic                  table_read
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Unload with every chain masked, and with some chains masked
  c_all_chains_masked :
  cover property (so_valid && mask_en && (&active_mask));

  c_some_chains_masked :
  cover property (so_valid && mask_en && (|active_mask) && !(&active_mask));


  // Register read of the table that waits for a session read
  c_mask_read_waits :
  cover property (access_idle && access_request && table_read);

endmodule

bind rlb_compactor rlb_compactor_cover #(
    .NUM_CHAINS(NUM_CHAINS)
) u_compactor_cover (
    .clk(clk),
    .rst_n(rst_n),
    .so_valid(scan.so_valid),
    .mask_en(cfg.cfg.mask_en),
    .active_mask(active_mask_q),
    .access_idle(access_state_q == ACCESS_IDLE),
    .access_request(mask.req),
    .table_read(table_read)
);
