// Register file cover points

module rlb_regfile_cover (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 decision,
    input logic                                 write,
    input logic                                 write_ok,
    input logic                                 busy,
    input logic                                 lock,
    input logic                                 ctrl_hit,
    input logic                                 sig_lo_hit,
    input logic                                 hist_hit,
    input logic                                 seed_hit,
    input logic                                 mask_hit,
    input logic                                 setting_hit,
    input logic                                 shadow_load,
    input logic [                         31:0] write_bits,
    input logic [      rlb_pkg::IRQ_EVENTS-1:0] irq_clear,
    input logic [      rlb_pkg::IRQ_EVENTS-1:0] events,
    input logic                                 snapshot,
    input logic [rlb_pkg::HIST_INDEX_WIDTH-1:0] hist_index,
    input logic [rlb_pkg::HIST_INDEX_WIDTH-1:0] hist_count
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic read;

  assign read = decision && !write;

  // Signature and history readout while a session runs
  c_sig_read_busy :
  cover property (read && sig_lo_hit && busy);

  c_hist_read_busy :
  cover property (read && hist_hit && busy);

  c_hist_read_meets_snapshot :
  cover property (read && hist_hit && snapshot && hist_index == hist_count);

  // Register requests that meet a session or an event
  c_ctrl_start_and_lock :
  cover property (write_ok && ctrl_hit && write_bits[rlb_pkg::CTRL_START_BIT] &&
      write_bits[rlb_pkg::CTRL_LOCK_BIT] && !lock);

  // Staging writes decided in cycle R (used) and R + 1 (kept), table writes in R + 1 (used)
  c_staging_write_in_start_cycle :
  cover property (shadow_load && $past(write_ok && setting_hit));

  c_staging_write_after_start_cycle :
  cover property (shadow_load && write_ok && setting_hit);

  c_table_write_after_start_cycle :
  cover property (shadow_load && write_ok && (seed_hit || mask_hit));

  c_seed_write_busy :
  cover property (decision && write && seed_hit && busy);

  c_mask_write_busy :
  cover property (decision && write && mask_hit && busy);

  c_mask_read_busy :
  cover property (read && mask_hit && busy);

  c_irq_clear_meets_event :
  cover property (|(irq_clear & events));

endmodule

bind rlb_regfile rlb_regfile_cover u_regfile_cover (
    .clk(clk),
    .rst_n(rst_n),
    .decision(decision),
    .write(write_q),
    .write_ok(write_ok),
    .busy(stat.busy),
    .lock(lock),
    .ctrl_hit(hit.ctrl),
    .sig_lo_hit(hit.sig_lo),
    .hist_hit(hit.hist_lo || hit.hist_hi),
    .seed_hit(seed_hit),
    .mask_hit(hit.mask),
    .setting_hit(|hit.setting),
    .shadow_load(cfg.shadow_load),
    .write_bits(write_bits),
    .irq_clear(irq_clear),
    .events(stat.events),
    .snapshot(stat.snapshot),
    .hist_index(hist_index_q),
    .hist_count(stat.hist_count[rlb_pkg::HIST_INDEX_WIDTH-1:0])
);
