# Narmada-DBF layout constraints, one unit at a time (ASAP7, ps and fF)

set clock_period 2713

create_clock -name clk -period $clock_period [get_ports clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Port budgets
# A unit's ports face flops of neighbouring units or of the host buses, all on
# the same clock. The neighbour keeps 30% of the cycle on each side. For hold
# we take at least 5% of the cycle (136 ps) for the neighbour's clock to
# output and route, and let its capture flop ask for our outputs to be held
# 1% of the cycle (27 ps) past the edge.
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {-0.01 * $clock_period}]

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max $data_outputs
set_output_delay -clock clk -min $output_min $data_outputs

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 $data_outputs

# Resets
# Reset is synchronous. A unit's rst_n and soft_rst come from its reset stage
# flop at the top level. The units with their own stages take rst_sync_n from
# the reset synchronizer flop and soft_rst_early from the register block. All
# of them are ordinary data inputs here and get the same budgets as any other
# port. They have no exception.
