# Slack per corner and unrouted nets, read by syn/pnr_report.py

# Worst paths
# The flow's own reports give one worst slack over all corners, so we list
# the ten worst endpoints of each corner and check, one path a line
# (corner, check, slack, startpoint, endpoint).
set report [open $::env(REPORTS_DIR)/6_corner_paths.rpt w]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner \
      -group_path_count 10 -endpoint_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $report "$corner $check none"
    }
    foreach path $paths {
      puts $report [format "%s %s %.1f %s %s" $corner $check \
        [get_property $path slack] \
        [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
  }
}
close $report

# Unrouted nets
# A signal net with two or more pins and no wire in the final database
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
set report [open $::env(REPORTS_DIR)/6_unrouted.rpt w]
puts $report "unrouted [llength $unrouted]"
foreach name $unrouted {
  puts $report $name
}
close $report
