set report [open $::env(REPORTS_DIR)/6_corner_timing.rpt w]

# WORST SLACK PER CORNER AND CLOCK
# Slack in ps of the worst path captured by each clock, "none" where no path is
# timed. The corners are those the flow read its libraries for.
set corners default
if {[env_var_exists_and_non_empty CORNERS]} {
  set corners $::env(CORNERS)
}
foreach corner_name $corners {
  set corner_args {}
  if {[env_var_exists_and_non_empty CORNERS]} {
    set corner_args [list -corner $corner_name]
  }
  foreach clock [all_clocks] {
    foreach {check delay} {setup max hold min} {
      set paths [find_timing_paths -path_delay $delay {*}$corner_args -group_path_count 1 \
        -to $clock]
      set slack none
      if {[llength $paths]} {
        set slack [format %.2f [expr {[[lindex $paths 0] slack] * 1e12}]]
      }
      puts $report "slack $corner_name [get_name $clock] $check $slack"
    }
  }
}

# ROUTED SIGNAL NETS
# A net with two or more pins and no wire is unrouted
set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] == "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "nets routed $routed unrouted $unrouted"
close $report
