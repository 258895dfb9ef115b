# Worst setup and hold slack of each corner, printed to the step's log after
# the flow's timing repair (POST_CTS_TCL and POST_GLOBAL_ROUTE_TCL in
# config.mk). It changes nothing. Set beside the repair lines of the same log,
# it shows which corner's hold the repair saw: repair_timing prints the worst
# hold slack over every corner it times.
foreach corner $::env(CORNERS) {
  set line "ndb corner slack: $corner"
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner \
      -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      append line " $check none"
    } else {
      set path [lindex $paths 0]
      append line [format " %s %.1f (%s)" $check [get_property $path slack] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
  puts $line
}
