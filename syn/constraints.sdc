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

# PORT CLASSES
# Share of the period outside the unit for each class: reg (registered on
# this side), logic (logic here, a flop on the other side) and pin (a pin of
# the block). Ports that a unit table does not name are reg, and a design
# without a table has pins only. Async ports take a reset pin of the block,
# which asserts a reset at any time, and are not timed.
array set share_max {pin 0.30 reg 0.80 logic 0.30}

# Between units the driver holds its output until 4 % of the period after the
# clock edge (a negative minimum output delay), and the receiver takes no
# earlier arrival than that, so the minimum budgets add up like the maximum
# ones. Pins keep the minimum input delay stated for the block.
array set share_min_input {pin 0.05 reg 0.04 logic 0.04}
array set share_min_output {pin 0.0 reg -0.04 logic -0.04}

set tap_names {i_tms i_tdi i_trst_n o_tdo o_tdo_en}
set clock_names {i_clk i_tck}

# Resets leave cmb_reset through the last flop of a synchronizer and fan out in
# every unit.
set reset_names {i_rst_n i_por_n i_rst_pin_n i_por_pin_n}

# UNIT TABLES
# The classes follow the boundary audit of the default build (Synthesis and
# timing, section Audit).
# Both ends of a feed-through are logic, and a port wired to a pin of the block
# is pin.
set units {}

proc unit_table {unit class ports} {
  global units unit_ports
  if {[lsearch -exact $units $unit] < 0} {
    lappend units $unit
  }
  set unit_ports($unit,$class) $ports
}

unit_table cmb_sequencer logic {
  i_start i_abort i_mode i_step_budget i_ucode_we i_ucode_addr i_ucode_wdata i_grp_valid
  i_grp_depth_max i_grp_aw_max i_grp_empty i_capture_idle i_retest_go i_rom_sel_empty i_rom_len
  i_hold
}

unit_table cmb_scheduler logic {
  i_inst_sel i_toggle_budget i_rewind i_run_start i_run_active i_grp_next
}

unit_table cmb_collector logic {i_fail_vec i_pass_start i_abort i_mode i_resume i_root_slot i_rec}

unit_table cmb_regfile logic {
  i_tap_req i_tap_write i_tap_addr i_tap_wdata i_apb_req i_apb_write i_apb_addr i_apb_wdata
  i_err_code i_aborted i_fail_vec i_pass_start i_fuse_irq i_rom_mismatch i_cnt i_diag_rsp
  i_repair_rsp i_fuse_rsp i_rom_rsp i_done_pulse
}
unit_table cmb_regfile pin {o_irq o_status}

unit_table cmb_tap_access logic {i_gnt i_ack}

unit_table cmb_apb_slave logic {i_gnt i_ack i_ack_rdata i_ack_err}
unit_table cmb_apb_slave pin {
  i_psel i_penable i_pwrite i_paddr i_pwdata i_pstrb i_pprot o_prdata o_pready o_pslverr
}

unit_table cmb_fabric logic {i_hold_req i_capture_hold i_grp_mask i_run_active}

unit_table cmb_fuse_ctrl logic {i_run_busy i_chain_update i_fuse_at i_fuse_closed}
unit_table cmb_fuse_ctrl pin {
  o_repair_valid o_fuse_addr o_fuse_sense i_fuse_rdata o_fuse_pgm o_fuse_bit
}

unit_table cmb_repair_ctrl logic {
  i_err_code i_pass_start i_ra_valid i_fuse_busy i_chain_busy i_abort i_run_busy i_retest_pass
  i_pass_end i_ra_busy o_ra_valid i_chain_inst i_chain_window i_chain_window_valid
  i_chain_captured i_chain_valid i_chain_rotating o_chain_busy o_prog_qualify i_grp_end
  i_grp_mask i_seq_aborted i_reg_aborted
}

unit_table cmb_chain_ctrl logic {
  i_serial o_cmd i_capture i_use_analysis i_shift i_replace i_update i_inst_write i_window_write
  i_wdata i_fuse_clear i_fuse_capture i_fuse_update i_fuse_open i_fuse_go i_fuse_target
  i_fuse_word i_fuse_subst i_fuse_close o_fuse_word
}

unit_table cmb_chain_tree logic {}

unit_table cmb_reset async {i_rst_n i_por_n}

unit_table cmb_wrapper logic {i_slot i_member i_pop i_pop_send i_cnt_req}
unit_table cmb_wrapper pin {
  o_mem_ce o_mem_we o_mem_addr o_mem_wdata o_mem_wmask o_mem_ecc_bypass i_mem_rdata o_test_mode
  i_fn_ce i_fn_we i_fn_addr i_fn_wdata i_fn_wmask o_fn_rdata o_repair
}

unit_table cmb_rom_ctrl logic {i_run_start i_slot i_run_busy i_done_pulse i_rom_run}
unit_table cmb_rom_ctrl pin {
  o_rom_ce o_rom_addr i_rom_rdata o_rom_test_mode i_fn_rom_ce i_fn_rom_addr o_fn_rom_rdata
}

# PORT DELAYS
set design ""
if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
}
set is_unit [expr {[lsearch -exact $units $design] >= 0}]

proc port_class {design is_unit name} {
  global unit_ports reset_names
  if {!$is_unit} {
    return pin
  }
  foreach class {async pin logic} {
    if {[info exists unit_ports($design,$class)] &&
        [lsearch -exact $unit_ports($design,$class) $name] >= 0} {
      return $class
    }
  }
  if {[lsearch -exact $reset_names $name] >= 0} {
    return logic
  }
  return reg
}

proc constrain_ports {ports clock period class} {
  global share_max share_min_input share_min_output
  set inputs {}
  set outputs {}
  foreach port $ports {
    if {[get_property $port direction] == "input"} {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }
  set max_delay [expr {$period * $share_max($class)}]
  if {[llength $inputs]} {
    set_input_delay -clock $clock -max $max_delay $inputs
    set_input_delay -clock $clock -min [expr {$period * $share_min_input($class)}] $inputs
  }
  if {[llength $outputs]} {
    set_output_delay -clock $clock -max $max_delay $outputs
    set_output_delay -clock $clock -min [expr {$period * $share_min_output($class)}] $outputs
  }
}

# Bits of a bus port are named with their index, which the tables leave out.
array set class_ports {pin {} reg {} logic {} async {}}
set tap_ports {}
foreach port [concat [all_inputs] [all_outputs]] {
  regsub {\[[0-9]+\]$} [get_name $port] {} name
  if {[lsearch -exact $clock_names $name] >= 0} {
    continue
  }
  if {[lsearch -exact $tap_names $name] >= 0} {
    lappend tap_ports $port
  } else {
    lappend class_ports([port_class $design $is_unit $name]) $port
  }
}

foreach class {pin reg logic} {
  constrain_ports $class_ports($class) i_clk $clk_period $class
}
if {[llength $class_ports(async)]} {
  set_false_path -from $class_ports(async)
}
if {$has_tck && [llength $tap_ports]} {
  constrain_ports $tap_ports i_tck $tck_period pin
}

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]
