# Rancocas streaming-scan network clock and port constraints

current_design rlb_ssn_top

# Clock at 533 MHz, in picoseconds
set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
# The TAP bridge and the reset synchronizer sit beside the block and get 40% of
# the cycle. The bus source and sink and the cores' scan ports can be across the
# die and get 60%.
set near_max [expr {0.40 * $clk_period}]
set far_max [expr {0.60 * $clk_period}]

# Clock arrival at the chip's flops
# As in the other blocks, every port delay is taken from the clock arrival at one
# of the block's own register clock pins, and the tree's skew is added on the
# side that makes each check harder.
set reference_pin [get_pins {u_ctrl.done$*/CLK}]
if {[llength $reference_pin] != 1} {
  error "rlb: no single clock pin for the port reference"
}
set tree_skew 60

# Minimum delays
# A hold time is a negative minimum output delay.
set input_min 20
set near_output_hold 10
set far_output_hold 30

# Inputs from the TAP bridge and the reset synchronizer
set near_inputs [get_ports {paddr* psel penable pwrite pwdata* pstrb* pprot* rst_n}]

# Bus words and scan-out channels
set far_inputs [get_ports {ssn_in_data* ssn_in_valid chan_out*}]

foreach {ports max_delay} [list $near_inputs $near_max $far_inputs $far_max] {
  set_input_delay -max [expr {$max_delay + $tree_skew}] -clock clk -reference_pin $reference_pin $ports
  set_input_delay -min [expr {$input_min - $tree_skew}] -clock clk -reference_pin $reference_pin $ports
}

# Outputs to the TAP bridge and the session's owner
set near_outputs [get_ports {prdata* pready pslverr ssn_active done pass fail irq}]

# Outputs to the bus sink and the cores' scan ports
set far_outputs [get_ports {ssn_out_data* ssn_out_valid chan_in* scan_en*}]

foreach {ports max_delay hold} [list $near_outputs $near_max $near_output_hold \
  $far_outputs $far_max $far_output_hold] {
  set_output_delay -max [expr {$max_delay + $tree_skew}] -clock clk -reference_pin $reference_pin $ports
  set_output_delay -min [expr {-$hold - $tree_skew}] -clock clk -reference_pin $reference_pin $ports
}

# Outputs to the cores' clock gates
# A clock gate sits near the root of its core's tree and can see the edge up to
# the whole insertion delay before the leaves, so its setup takes the LBIST
# block's tree insertion delay in place of the skew.
set tree_insertion 360
set gate_outputs [get_ports {shift_en* capture_en*}]
set_output_delay -max [expr {$far_max + $tree_insertion}] -clock clk -reference_pin $reference_pin \
  $gate_outputs
set_output_delay -min [expr {-$far_output_hold - $tree_skew}] -clock clk -reference_pin $reference_pin \
  $gate_outputs

# Drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
