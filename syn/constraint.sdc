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

# Clock of the chip's flops at the far end of every port
# The flops that drive and receive the block's ports sit on the same clock
# tree as the block, so every port is timed against a virtual clock of the
# same period whose source latency stands for their clock arrival. The
# latency is the block's own insertion delay, 200 ps to 370 ps at the slow
# corner, as the clock-tree report of make pnr-small measured it before the
# ports were timed this way. Timing the ports from
# the ideal edge instead would ask the hold repair to cover the whole
# insertion delay behind every input. The latency must be a source latency,
# because a virtual clock's network latency is dropped once the clock tree is
# built.
set port_clk_min_latency 200
set port_clk_max_latency 370
create_clock -name port_clk -period $clk_period
set_clock_latency -source -min $port_clk_min_latency [get_clocks port_clk]
set_clock_latency -source -max $port_clk_max_latency [get_clocks port_clk]

# Minimum delays
# An input's earliest change is the driving flop's clock-to-output time at
# the fast corner, with no credit taken for the wire. An output must also
# hold past the receiving flop's hold time plus the insertion delay of the
# CUT's clock gates, whose clocks can arrive that much after the block's.
set input_min 20
set near_output_min 10
set far_output_min 30

# Inputs from the TAP bridge, the safety manager and the reset synchronizer
set near_inputs [get_ports {paddr* psel penable pwrite pwdata* pstrb* pprot* sm_start sm_abort rst_n}]
set_input_delay -max $near_max -clock port_clk $near_inputs
set_input_delay -min $input_min -clock port_clk $near_inputs

# Inputs from the CUT's chain ends and the pads
set far_inputs [get_ports {chain_so* chan_in*}]
set_input_delay -max $far_max -clock port_clk $far_inputs
set_input_delay -min $input_min -clock port_clk $far_inputs

# Outputs to the TAP bridge and the safety manager
set near_outputs [get_ports {prdata* pready pslverr done pass fail irq}]
set_output_delay -max $near_max -clock port_clk $near_outputs
set_output_delay -min $near_output_min -clock port_clk $near_outputs

# Outputs to the CUT's chain heads, scan enables, clock gates, test muxes and pads
set far_outputs [get_ports {chain_si* scan_en* cut_clk_en* bist_active chan_out*}]
set_output_delay -max $far_max -clock port_clk $far_outputs
set_output_delay -min $far_output_min -clock port_clk $far_outputs

# Drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
