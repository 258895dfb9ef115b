# Narmada-DBF layout constraints, one unit at a time (ASAP7, ps and fF)

# 368.64 MHz is 2,712.67 ps, rounded down to a whole picosecond
set clock_period 2712

create_clock -name clk -period $clock_period [get_ports clk]

# Clock uncertainty
# The flow propagates the clock after clock tree synthesis, so skew is then
# computed from the tree and is not part of these margins. They cover what
# the flow does not model. The platform's libraries have one delay per arc and
# corner, with no derating, so the local (within-die) variation that the WC
# and BC corners leave out gets a flat margin here.
# Setup, 100 ps: 30 ps peak cycle-to-cycle jitter of the 368.64 MHz reference
# clock (the converter's clock PLL, with the jitter that supply noise adds in
# the clock tree), and 70 ps of local variation, about 3% of a path that fills
# the cycle, between the launch and capture clock branches and along the data
# path.
# Hold, 20 ps: jitter does not reach hold, which launches and captures on the
# same edge. 20 ps covers local variation of the clock branches below their
# common point (about 10% of the tree's insertion delay, 140 to 150 ps at WC
# in the beam_out run) and of the short data paths that hold checks. Before
# clock tree synthesis the clock is ideal and these are the only margins.
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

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
