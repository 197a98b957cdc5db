// Streaming-scan register file cover points

module rlb_ssn_regfile_cover
  import rlb_ssn_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 setup,
    input logic                 psel,
    input logic                 penable,
    input logic                 decision,
    input logic                 access,
    input logic                 pready,
    input logic                 write,
    input logic                 refused,
    input logic                 busy,
    input logic                 guarded_hit,
    input logic                 result_hit,
    input logic                 status_hit,
    input logic [          3:0] strobes,
    input logic [IRQ_WIDTH-1:0] irq_clear,
    input logic [IRQ_WIDTH-1:0] irq_events
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Writes refused while busy, and partial strobes
  c_config_write_busy :
  cover property (access && write && busy && guarded_hit);

  c_partial_strobe_write :
  cover property (access && write && !refused && strobes != 4'hF && strobes != '0);

  c_unmapped_access :
  cover property (access && refused && !guarded_hit);

  // Result and status reads while a session runs
  c_result_read_busy :
  cover property (access && !write && busy && result_hit);

  c_status_read_busy :
  cover property (access && !write && busy && status_hit);

  // A W1C that meets an event on the same bit
  c_irq_clear_meets_event :
  cover property ((irq_clear & irq_events) != '0);

  // A setup phase in the decision cycle of an open access
  c_setup_in_access :
  cover property (psel && !penable && decision);

  // Reset in the decision and completion cycles of a write
  // These points are written without the reset disable, and each needs rst_n high in the
  // cycle before, so the random state before the first reset cannot hit them.
  c_reset_in_write_decision :
  cover property (disable iff (1'b0) !rst_n && $past(rst_n) && decision && write);

  c_reset_in_write_completion :
  cover property (disable iff (1'b0) !rst_n && $past(rst_n) && pready && write);

  // Access with its setup phase in the first cycle after rst_n
  c_access_after_reset :
  cover property (access && $past(setup) && $past(rst_n) && !$past(rst_n, 2));

endmodule

bind rlb_ssn_regfile rlb_ssn_regfile_cover u_regfile_cover (
    .clk(clk),
    .rst_n(rst_n),
    .setup(setup),
    .psel(psel),
    .penable(penable),
    .decision(decision),
    .access(access),
    .pready(pready),
    .write(write_q),
    .refused(refused),
    .busy(stat.status.busy),
    .guarded_hit(guarded_hit),
    .result_hit(hit.host_status != '0 || hit.fail_count != '0 || hit.first_pattern != '0 ||
                hit.first_shift != '0 || hit.first_mask != '0),
    .status_hit(hit.status),
    .strobes(strb_q),
    .irq_clear(irq_clear),
    .irq_events(irq_events)
);
