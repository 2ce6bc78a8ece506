# CLOCKS
# Periods in picoseconds: core 450 MHz, TCK 50 MHz
set clk_period 2222
set tck_period 20000

create_clock -name i_clk -period $clk_period [get_ports i_clk]

set has_tck [llength [get_ports -quiet i_tck]]
if {$has_tck} {
  create_clock -name i_tck -period $tck_period [get_ports i_tck]

  # The clocks are unrelated. The only crossing is the TAP bridge, which holds
  # its payload stable and passes request and acknowledge levels through
  # two-flop synchronizers, so no path between the domains is timed.
  set_clock_groups -asynchronous -group [get_clocks i_clk] -group [get_clocks i_tck]
}

# PORT DELAYS
# Fractions of the period taken outside the block. Input plus output maximum
# leaves 40% for the feed-through functional and ROM paths.
set input_max_share 0.30
set input_min_share 0.05
set output_max_share 0.30
set output_min_share 0.0

set tap_names {i_tms i_tdi i_trst_n o_tdo o_tdo_en}
set clock_names {i_clk i_tck}

proc constrain_ports {ports clock period in_max in_min out_max out_min} {
  set inputs {}
  set outputs {}
  foreach port $ports {
    if {[get_property $port direction] == "input"} {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }
  if {[llength $inputs]} {
    set_input_delay -clock $clock -max [expr {$period * $in_max}] $inputs
    set_input_delay -clock $clock -min [expr {$period * $in_min}] $inputs
  }
  if {[llength $outputs]} {
    set_output_delay -clock $clock -max [expr {$period * $out_max}] $outputs
    set_output_delay -clock $clock -min [expr {$period * $out_min}] $outputs
  }
}

set core_ports {}
set tap_ports {}
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_name $port]
  if {[lsearch -exact $tap_names $name] >= 0} {
    lappend tap_ports $port
  } elseif {[lsearch -exact $clock_names $name] < 0} {
    lappend core_ports $port
  }
}

constrain_ports $core_ports i_clk $clk_period \
  $input_max_share $input_min_share $output_max_share $output_min_share
if {$has_tck && [llength $tap_ports]} {
  constrain_ports $tap_ports i_tck $tck_period \
    $input_max_share $input_min_share $output_max_share $output_min_share
}

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
