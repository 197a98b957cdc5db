# Rancocas SRAM BIST clock and port constraints

current_design rlb_mbist_top

# Clock at 533 MHz, in picoseconds
set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk]

# Clock of the chip's flops at the far end of every port
# The ports are timed against a virtual clock whose source latency stands for
# the clock arrival at the flops that drive and receive them, as for the LBIST
# block. The block has not been laid out yet, so the latency is the LBIST
# block's insertion delay of 200 ps to 370 ps at the slow corner from the
# clock-tree report of make pnr-small, and it must be replaced by this block's
# own figure once it has a layout.
set port_clk_min_latency 200
set port_clk_max_latency 370
create_clock -name port_clk -period $clk_period
set_clock_latency -source -min $port_clk_min_latency [get_clocks port_clk]
set_clock_latency -source -max $port_clk_max_latency [get_clocks port_clk]

# Port budgets
# The TAP bridge, the safety manager and the reset synchronizers sit beside the
# block and get 40% of the cycle. The memories' test ports and repair inputs can
# be across the die and get 60%.
set near_max [expr {0.40 * $clk_period}]
set far_max [expr {0.60 * $clk_period}]
set input_min 20
set near_output_min 10
set far_output_min 30

# Inputs from the TAP bridge, the safety manager and the reset synchronizers
set near_inputs [get_ports {paddr* psel penable pwrite pwdata* pstrb* pprot* sm_start sm_abort \
  rst_n repair_rst_n}]
set_input_delay -max $near_max -clock port_clk $near_inputs
set_input_delay -min $input_min -clock port_clk $near_inputs

# Read data from the memories
set far_inputs [get_ports {mem_rdata*}]
set_input_delay -max $far_max -clock port_clk $far_inputs
set_input_delay -min $input_min -clock port_clk $far_inputs

# Outputs to the TAP bridge and the safety manager
set near_outputs [get_ports {prdata* pready pslverr done pass fail irq bist_active}]
set_output_delay -max $near_max -clock port_clk $near_outputs
set_output_delay -min $near_output_min -clock port_clk $near_outputs

# Outputs to the memories' test ports and repair inputs
set far_outputs [get_ports {mem_test_en* mem_ce* mem_we* mem_addr* mem_wdata* repair_*}]
set_output_delay -max $far_max -clock port_clk $far_outputs
set_output_delay -min $far_output_min -clock port_clk $far_outputs

# Drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
