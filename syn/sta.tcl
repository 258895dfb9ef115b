# Slow-corner timing for make synth, run as sta -exit syn/sta.tcl
#
# A unit is timed with its repeated blocks (multipliers, adder trees) as
# timing models. Each block is first timed on its own (STA_MODEL set), which
# reports its internal register paths and writes its model. The top level
# reads the netlists of its glue and of every unit (STA_NETLIST, a list).

set top $::env(STA_TOP)
set netlist $::env(STA_NETLIST)
set libs $::env(STA_LIBS)
set models $::env(STA_MODELS)
set sdc $::env(STA_SDC)
set outdir $::env(STA_OUT)
set model_file $::env(STA_MODEL)
set path_count 10

# Standard cells first, so the SDC is read in their units (ps)
foreach lib [concat $libs $models] {
  read_liberty $lib
}
foreach file $netlist {
  read_verilog $file
}
link_design $top

set ::ndb_pre_placement 1
read_sdc $sdc

# Constraint checks
# An unclocked flop or an unconstrained endpoint would drop out of every
# figure below, so the run fails on any of them.
set check_file [file join $outdir check_setup.txt]
check_setup -verbose -no_clock -unconstrained_endpoints -loops \
  -generated_clocks -multiple_clock > $check_file
set channel [open $check_file r]
set check_text [string trim [read $channel]]
close $channel
if {$check_text ne ""} {
  puts "sta: check_setup reported problems, see $check_file"
  exit 1
}

# Slack summary
# Any later search frees the path ends that find_timing_paths returns, so
# the design figures are taken first and the path ends used at once.
set channel [open [file join $outdir summary.txt] w]
if {$model_file eq ""} {
  puts $channel "worst_slack [format %.1f [worst_slack -max]]"
  puts $channel "tns [format %.1f [total_negative_slack -max]]"
  puts $channel "worst_hold_slack [format %.1f [worst_slack -min]]"
}

# Paths to report
# A block reports only its register-to-register paths, because its ports
# are timed in the unit through its model.
set path_args [list -path_delay max -group_path_count $path_count \
  -endpoint_path_count 1]
if {$model_file ne ""} {
  set registers [all_registers]
  if {[llength $registers] == 0} {
    set ends {}
  } else {
    lappend path_args -from [all_registers -clock_pins] \
      -to [all_registers -data_pins]
    set ends [find_timing_paths {*}$path_args -sort_by_slack]
  }
} else {
  set ends [find_timing_paths {*}$path_args -sort_by_slack]
  if {[llength $ends] == 0} {
    puts "sta: no timed paths in $top"
    exit 1
  }
}

foreach path_end $ends {
  set slack [format %.1f [get_property $path_end slack]]
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  puts $channel "path $slack $start $end"
}
close $channel

if {[llength $ends] > 0} {
  report_checks {*}$path_args -fields {slew capacitance input_pin fanout} \
    -digits 1 > [file join $outdir paths.txt]
}
if {$model_file eq ""} {
  report_checks -path_delay min -group_path_count $path_count \
    -endpoint_path_count 1 -digits 1 > [file join $outdir hold_paths.txt]
} else {
  write_timing_model -library_name $top -cell_name $top $model_file
}

