# Rancocas-LBIST clock and port constraints

current_design rlb_top

# Clock at 533 MHz, in picoseconds
set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
# Every input and output of the block sits at a flop, so the block itself
# needs little of the cycle at a port. The external side is given what its
# route needs: the TAP bridge, the safety manager and the reset synchronizer
# are placed beside the block and get 40% of the cycle, while the CUT's chain
# ends, its clock gates and the pads can be across the tile and get 60%.
set near_max [expr {0.40 * $clk_period}]
set far_max [expr {0.60 * $clk_period}]

# Clock arrival at the chip's flops
# The flops that drive and receive the block's ports sit on the same clock
# tree as the block, so every port delay is taken from the clock arrival at
# one of the block's own register clock pins, which the propagated clock gives
# at each corner. A fixed latency can't serve both corners: the slow corner's
# figure held the fast corner's outputs about 180 ps past the block's own
# clock. The far-end flops can sit anywhere in the tree, so the tree's skew is
# added to each delay on the side that makes its check harder. The skew was
# 51.6 ps at the slow corner and 36.6 ps at the fast corner in the routed
# large build at 256 chains, and 30.8 ps and 24.1 ps in the small build after
# global route.
set reference_pin [get_pins {u_session_ctrl.done$*/CLK}]
if {[llength $reference_pin] != 1} {
  error "rlb: no single clock pin for the port reference"
}
set tree_skew 60

# Minimum delays
# An input's earliest change is the driving flop's clock-to-output time at
# the fast corner, with no credit taken for the wire. An output must hold past
# the receiving flop's hold time, and for ports into the CUT also past the
# insertion delay of its clock gates, whose clocks can arrive that much after
# the block's. A hold time is a negative minimum output delay.
set input_min 20
set near_output_hold 10
set far_output_hold 30

# Inputs from the TAP bridge, the safety manager and the reset synchronizer
set near_inputs [get_ports {paddr* psel penable pwrite pwdata* pstrb* pprot* sm_start sm_abort rst_n}]

# Inputs from the CUT's chain ends and the pads
set far_inputs [get_ports {chain_so* chan_in*}]

foreach {ports max_delay} [list $near_inputs $near_max $far_inputs $far_max] {
  set_input_delay -max [expr {$max_delay + $tree_skew}] -clock clk -reference_pin $reference_pin $ports
  set_input_delay -min [expr {$input_min - $tree_skew}] -clock clk -reference_pin $reference_pin $ports
}

# Outputs to the TAP bridge and the safety manager
set near_outputs [get_ports {prdata* pready pslverr done pass fail irq}]

# Outputs to the CUT's chain heads, scan enables, test muxes and pads
set far_outputs [get_ports {chain_si* scan_en* bist_active chan_out*}]

foreach {ports max_delay hold} [list $near_outputs $near_max $near_output_hold \
  $far_outputs $far_max $far_output_hold] {
  set_output_delay -max [expr {$max_delay + $tree_skew}] -clock clk -reference_pin $reference_pin $ports
  set_output_delay -min [expr {-$hold - $tree_skew}] -clock clk -reference_pin $reference_pin $ports
}

# Outputs to the CUT's clock gates
# A clock gate sits near the root of the CUT's tree and can see the edge up to
# the whole insertion delay before the leaves, so its setup takes the tree's
# insertion delay in place of the skew. The insertion delay was 356.3 ps at
# the slow corner in the routed large build at 256 chains.
set tree_insertion 360
set gate_outputs [get_ports {cut_clk_en*}]
set_output_delay -max [expr {$far_max + $tree_insertion}] -clock clk -reference_pin $reference_pin \
  $gate_outputs
set_output_delay -min [expr {-$far_output_hold - $tree_skew}] -clock clk -reference_pin $reference_pin \
  $gate_outputs

# Drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
