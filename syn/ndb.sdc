# Narmada-DBF timing constraints, ASAP7 (times in ps, loads in fF)

set clock_period 2713

create_clock -name clk -period $clock_period [get_ports clk]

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

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 $data_outputs

# Resets before placement
# The reset port, the synchronized reset and the soft reset reach every
# control flop through one unbuffered net until placement buffers them. We
# leave them untimed in synthesis (ndb_pre_placement set), and the layout
# flow times them once they are buffered.
if {[info exists ::ndb_pre_placement] && $::ndb_pre_placement} {
  set reset_ports [get_ports -quiet {rst_n soft_rst}]
  if {[llength $reset_ports] > 0} {
    set_false_path -from $reset_ports
  }
  set reset_nets [get_nets -quiet {rst_sync_n soft_rst}]
  if {[llength $reset_nets] > 0} {
    set_false_path -through $reset_nets
  }
}
