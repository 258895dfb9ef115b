# Narmada-DBF timing constraints, ASAP7 (times in ps, loads in fF)

# 368.64 MHz is 2,712.67 ps, rounded down to a whole picosecond
set clock_period 2712

create_clock -name clk -period $clock_period [get_ports clk]

# Clock uncertainty
# Synthesis times ideal clocks, so skew, which is not known before the clock
# tree, is in the margins along with what the layout SDC
# (syn/pnr/ndb_pnr.sdc) covers. The platform's libraries have one delay per
# arc and corner, with no derating, so the local (within-die) variation that
# the corners leave out gets a flat margin.
# Setup, 150 ps: 30 ps peak cycle-to-cycle jitter of the 368.64 MHz reference
# clock (the converter's clock PLL, with the jitter that supply noise adds in
# the clock tree), 70 ps of local variation (about 3% of a path that fills the
# cycle), and 50 ps of clock skew between launch and capture flops, about
# what the layout runs' clock trees give (11 ps in beam_out, 50 to 65 ps in
# the equalizer).
# Hold, 70 ps: jitter does not reach hold, which launches and captures on the
# same edge. 20 ps of local variation of the clock branches and short data
# paths, as in the layout SDC, and the same 50 ps of skew. Synthesis inserts no
# hold buffers, so its hold slack only shows how much the layout must repair.
set_clock_uncertainty -setup 150 [get_clocks clk]
set_clock_uncertainty -hold 70 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Port budgets
# Every port faces a flop of a neighbour on the same clock (converter
# transport layer, beam sinks, APB and AXI4 interconnect). We give the
# neighbour 30% of the cycle on each side for its flop and route. For hold we
# assume the neighbour's clock-to-output and route take at least 5% of the
# cycle (136 ps), and that its capture flop needs our outputs held for 1% of
# the cycle (27 ps, about one flop hold time) with no route delay to help.
set input_max [expr {0.30 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.30 * $clock_period}]
set output_min [expr {-0.01 * $clock_period}]

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max $data_outputs
set_output_delay -clock clk -min $output_min $data_outputs

# Port drive and load
# A neighbour's output is taken to be a BUFx2, a small buffer such as a
# converter or interconnect output stage would use. Outputs carry the
# platform's default mapping load (ABC_LOAD_IN_FF of the ASAP7 platform).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 $data_outputs

# Resets
# rst_n goes only to the asynchronous clears of the synchronizer and the reset
# stages, where it is timed for recovery and removal like any input. Inside
# the block every reset is synchronous. The synchronizer and the register file
# drive one reset stage flop per unit, and per element or beam in the units
# with many reset flops, so no stage drives more than a few thousand flops.
# These are ordinary register paths and have no exception.
