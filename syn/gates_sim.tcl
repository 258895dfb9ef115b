# Cell functions of the gate netlist for Verilator, run as yosys -c syn/gates_sim.tcl
#
# The ASAP7 cell models drive their flops through timing-check delayed
# signals and UDPs, which Verilator does not simulate. We take each cell's
# function from its Liberty view instead, flatten the cells into the netlist's
# modules, and write plain logic. The netlist's own hierarchy stays, so that
# Verilator compiles a module used many times once. The RAM macros stay as
# instances, for their simulation model.

set netlist $::env(GATES_NETLIST)
set output $::env(GATES_SIM_NETLIST)
set cell_libs $::env(GATES_CELL_LIBS)
set macro_libs $::env(GATES_MACRO_LIBS)

foreach lib $cell_libs {
  yosys read_liberty -ignore_miss_func $lib
}
foreach lib $macro_libs {
  yosys read_liberty -lib $lib
}
yosys read_verilog $netlist
yosys hierarchy -check -top ndb_top_gates
yosys setattr -mod -set keep_hierarchy 1 ndb_*_gates*
yosys flatten
yosys opt_clean -purge
yosys write_verilog -noattr [file join $output]
