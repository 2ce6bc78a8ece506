source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# PRE-PLACEMENT EXCEPTIONS
# Reset nets get their buffer trees at placement, so reset paths are left out
# here. The unit layouts time them, cmb_reset up to its outputs and every other
# unit from its reset ports.
set reset_ports [get_ports -quiet {*rst*_n *por_n}]
set reset_cells [get_cells -quiet *rst_sync*]
if {[llength $reset_ports]} {
  set_false_path -from $reset_ports
}
if {[llength $reset_cells]} {
  set_false_path -from $reset_cells
}

# UNIT OF A FLAT NAME
proc unit_of {name} {
  if {[regexp {^(g_wrap\[\d+\]|g_[a-z_]+\.u_[a-z_]+|u_[a-z_]+)\.} $name -> unit]} {
    return $unit
  }
  return "(top)"
}

# Path pins run from the endpoint back to the clock source.
proc path_pins {path_end} {
  set pins [lreverse [[$path_end path] pins]]
  if {[get_property [lindex $pins 0] is_port] && [llength [get_clocks -quiet [get_full_name [lindex $pins 0]]]]} {
    set pins [lrange $pins 1 end]
  }
  return $pins
}

proc logic_depth {path_end} {
  set pins [path_pins $path_end]
  set depth 0
  foreach pin $pins {
    if {[get_property $pin direction] == "output" && ![get_property $pin is_port]} {
      incr depth
    }
  }
  if {[string match */CLK [get_full_name [lindex $pins 0]]]} {
    incr depth -1
  }
  return $depth
}

proc point_name {pin} {
  regsub {/[A-Z]+$} [get_full_name $pin] {} name
  return $name
}

proc start_name {path_end} {
  return [point_name [lindex [path_pins $path_end] 0]]
}

# Path ends live only until the next search, so the slack is read at once.
proc worst_slack {delay corner clock} {
  set found [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 -to $clock]
  if {![llength $found]} {
    return "none"
  }
  return [format %.1f [expr {[[lindex $found 0] slack] * 1e12}]]
}

# SUMMARY
set report_file $::env(REPORTS_DIR)/synth_timing.rpt
set out [open $report_file w]

proc emit {out line} {
  puts $line
  puts $out $line
}

emit $out "design $::env(DESIGN_NAME), [llength [get_cells *]] cells, setup at WC, hold at BC"


set violated 0
foreach clock [all_clocks] {
  set setup_slack [worst_slack max WC $clock]
  set hold_slack [worst_slack min BC $clock]
  foreach slack [list $setup_slack $hold_slack] {
    if {$slack != "none" && $slack < 0} {
      set violated 1
    }
  }
  emit $out "clock [get_name $clock] worst setup slack $setup_slack ps, worst hold slack $hold_slack ps"
}

# Port budgets are estimates, so the register to register margin is given apart.
set internal [find_timing_paths -path_delay max -corner WC -group_path_count 1 \
  -from [all_registers -clock_pins] -to [all_registers -data_pins]]
if {[llength $internal]} {
  set path_end [lindex $internal 0]
  emit $out [format "register to register worst setup slack %.1f ps, depth %d, %s -> %s" \
    [expr {[$path_end slack] * 1e12}] [logic_depth $path_end] [start_name $path_end] \
    [point_name [[$path_end vertex] pin]]]
}

# PER UNIT, BY ENDPOINT
set ends [find_timing_paths -path_delay max -corner WC -group_path_count 100000 \
  -endpoint_path_count 1 -sort_by_slack]
array set worst {}
array set count {}
array set failing {}
foreach path_end $ends {
  set end_name [point_name [[$path_end vertex] pin]]
  set unit [unit_of $end_name]
  incr count($unit)
  set slack [$path_end slack]
  if {$slack < 0} {
    incr failing($unit)
  }
  if {![info exists worst($unit)]} {
    set worst($unit) $path_end
  }
}

emit $out ""
emit $out [format "%-28s %6s %6s %9s %5s  %s" unit ends fail slack_ps depth "worst path start -> end"]
foreach unit [lsort [array names worst]] {
  set path_end $worst($unit)
  set start [start_name $path_end]
  set end [point_name [[$path_end vertex] pin]]
  set fails [expr {[info exists failing($unit)] ? $failing($unit) : 0}]
  emit $out [format "%-28s %6d %6d %9.1f %5d  %s -> %s" $unit $count($unit) $fails \
    [expr {[$path_end slack] * 1e12}] [logic_depth $path_end] $start $end]
}

# WORST PATHS
emit $out ""
emit $out [format "%9s %5s  %s" slack_ps depth "start -> end"]
foreach path_end [lrange $ends 0 19] {
  set start [start_name $path_end]
  set end [point_name [[$path_end vertex] pin]]
  emit $out [format "%9.1f %5d  %s -> %s" [expr {[$path_end slack] * 1e12}] \
    [logic_depth $path_end] $start $end]
}
close $out

report_checks -path_delay max -corner WC -group_path_count 20 -fields {fanout slew} \
  > $::env(REPORTS_DIR)/synth_paths_max.rpt
report_checks -path_delay min -corner BC -group_path_count 5 \
  > $::env(REPORTS_DIR)/synth_paths_min.rpt
check_setup -verbose

if {$violated} {
  error "negative slack, see $report_file"
}
