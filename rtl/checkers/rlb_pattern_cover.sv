// Pattern generator cover points

module rlb_pattern_cover #(
    parameter int NUM_GROUPS = 8
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  start,
    input logic                  shift_adv,
    input logic                  det,
    input logic [NUM_GROUPS-1:0] group_and,
    input logic [NUM_GROUPS-1:0] group_or,
    input logic [NUM_GROUPS-1:0] hold,
    input logic                  lbist_load,
    input logic                  det_reload,
    input logic                  ring_step,
    input logic                  guard_fire
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic lbist_shift;
  logic ring_load;
  logic loaded;

  assign lbist_shift = shift_adv && !det;
  assign ring_load   = lbist_load || det_reload;

  // Tell the session's first ring load from later reloads
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      loaded <= 1'b0;
    end else if (ring_load) begin
      loaded <= 1'b1;
    end
  end

  // Weight codes and low-toggle hold on a group
  c_weight_half :
  cover property (lbist_shift && |(~group_and & ~group_or));

  c_weight_quarter :
  cover property (lbist_shift && |group_and);

  c_weight_three_quarters :
  cover property (lbist_shift && |group_or);

  c_low_toggle_hold :
  cover property (lbist_shift && |hold);

  // Zero guard on a load, a reload and a step
  c_zero_guard_load :
  cover property (guard_fire && ring_load && !loaded);

  c_zero_guard_reload :
  cover property (guard_fire && ring_load && loaded);

  c_zero_guard_step :
  cover property (guard_fire && !ring_load && ring_step);

endmodule

bind rlb_pattern_gen rlb_pattern_cover #(
    .NUM_GROUPS(NUM_GROUPS)
) u_pattern_cover (
    .clk(clk),
    .rst_n(rst_n),
    .start(ctl.start),
    .shift_adv(scan.shift_adv),
    .det(det),
    .group_and(group_and),
    .group_or(group_or),
    .hold(hold),
    .lbist_load(lbist_load),
    .det_reload(det_reload),
    .ring_step(ring_step),
    .guard_fire(guard_fire)
);
