set report [open $::env(REPORTS_DIR)/6_corner_timing.rpt w]

# WORST SLACK PER CORNER AND CLOCK
# Slack in ps of the worst path launched or captured by each clock, on either
# edge and from or to ports, "none" where no path is timed. The group lines
# split that figure by path group, which the final report gives per group.
# The corners are those the flow read its libraries for.
set corners default
if {[env_var_exists_and_non_empty CORNERS]} {
  set corners $::env(CORNERS)
}
set groups {}
foreach group [sta::path_group_names] {
  if {$group ne "unconstrained"} {
    lappend groups $group
  }
}

# Smaller of two slacks, where an empty one means no path
proc lesser {slack other} {
  if {$slack eq {} || ($other ne {} && $other < $slack)} {
    return $other
  }
  return $slack
}

# The path ends of one search are freed by the next, so each slack is read
# before the next search. Reading an older one crashes in Path::minMax.
proc worst_slack {args} {
  set worst {}
  foreach path [find_timing_paths {*}$args] {
    set worst [lesser $worst [$path slack]]
  }
  return $worst
}

proc slack_text {slack} {
  if {$slack eq {}} {
    return none
  }
  return [format %.2f [expr {$slack * 1e12}]]
}

foreach corner_name $corners {
  set corner_args {}
  if {[env_var_exists_and_non_empty CORNERS]} {
    set corner_args [list -corner $corner_name]
  }
  foreach clock [all_clocks] {
    set clock_name [get_name $clock]
    foreach {check delay} {setup max hold min} {
      set clock_worst {}
      set group_lines {}
      foreach group $groups {
        set search [list -path_delay $delay {*}$corner_args -path_group [list $group] \
          -group_path_count 1]
        set group_worst [lesser [worst_slack {*}$search -from $clock] \
          [worst_slack {*}$search -to $clock]]
        if {$group_worst ne {}} {
          lappend group_lines "group $corner_name $clock_name $check [slack_text $group_worst] $group"
          set clock_worst [lesser $clock_worst $group_worst]
        }
      }
      puts $report "slack $corner_name $clock_name $check [slack_text $clock_worst]"
      foreach line $group_lines {
        puts $report $line
      }
    }
  }
}

# RESET RELEASE
# Worst slack of the paths that carry a reset release: from the reset ports of
# a unit, and from the synchronizers of cmb_reset to its outputs.
set reset_inputs [get_ports -quiet {i_rst_n i_por_n}]
set reset_outputs [get_ports -quiet {o_rst_n o_por_rst_n}]
foreach corner_name $corners {
  set corner_args {}
  if {[env_var_exists_and_non_empty CORNERS]} {
    set corner_args [list -corner $corner_name]
  }
  foreach {check delay} {setup max hold min} {
    set search [list -path_delay $delay {*}$corner_args -group_path_count 1]
    set worst {}
    if {[llength $reset_inputs]} {
      set worst [lesser $worst [worst_slack {*}$search -from $reset_inputs]]
    }
    if {[llength $reset_outputs]} {
      set worst [lesser $worst [worst_slack {*}$search -to $reset_outputs]]
    }
    puts $report "reset $corner_name $check [slack_text $worst]"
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
