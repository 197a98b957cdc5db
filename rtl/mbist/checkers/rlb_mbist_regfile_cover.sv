// Register file cover points

module rlb_mbist_regfile_cover
  import rlb_mbist_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 repair_rst_n,
    input logic                 access,
    input logic                 write,
    input logic                 ctrl_hit,
    input logic                 guarded_hit,
    input logic                 repair_hit,
    input logic                 lock,
    input logic                 busy,
    input logic                 commit,
    input logic [IRQ_WIDTH-1:0] irq_events,
    input logic [IRQ_WIDTH-1:0] irq_clear
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Repair register reset against sessions and accesses
  c_repair_reset_busy :
  cover property (!repair_rst_n && busy);

  c_repair_reset_meets_commit :
  cover property (!repair_rst_n && commit);

  c_repair_access_in_reset :
  cover property (access && repair_hit && !repair_rst_n);

  c_repair_access_after_reset :
  cover property (access && repair_hit && $past(repair_rst_n) && !$past(repair_rst_n, 2));

  // Access with its setup phase in the first cycle after rst_n
  c_access_after_reset :
  cover property (access && $past(rst_n) && !$past(rst_n, 2));

  // Writes refused while locked or busy
  c_ctrl_write_locked :
  cover property (access && write && ctrl_hit && lock);

  c_guarded_write_busy :
  cover property (access && write && guarded_hit && busy);

  // W1C that meets an event on the same bit
  c_irq_clear_meets_event :
  cover property ((irq_clear & irq_events) != '0);

endmodule

bind rlb_mbist_regfile rlb_mbist_regfile_cover u_regfile_cover (
    .clk(clk),
    .rst_n(rst_n),
    .repair_rst_n(repair_rst_n),
    .access(access),
    .write(write_q),
    .ctrl_hit(hit.ctrl),
    .guarded_hit(guarded_hit),
    .repair_hit(repair_hit),
    .lock(lock),
    .busy(stat.status.busy),
    .commit(stat.commit),
    .irq_events(irq_events),
    .irq_clear(irq_clear)
);
