set top $::env(LVT_TOP)
set work $::env(LVT_WORK)
set corner $::env(LVT_CORNER)
set platform $::env(FLOW_HOME)/platforms/ihp-sg13g2
set libraries [dict create \
  slow $platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
  fast $platform/lib/sg13g2_stdcell_fast_1p32V_m40C.lib]

# LOAD
# The pre-placement view has no parasitics and no wire load model.
read_liberty [dict get $libraries $corner]
read_verilog $work/netlist.v
link_design $top
read_sdc $::env(LVT_SDC)

# Recovery and removal are left to the layout flow, because the reset tree is unbuffered here.
set sta_recovery_removal_checks_enabled 0

proc slack_of {pin kind} {
  set value [get_property $pin $kind]
  if {[string is double -strict $value] && abs($value) < 1e9} { return $value }
  return ""
}

# A flop loaded with a constant has no path to time.
proc constant {pin} {
  expr {[sta::pin_sim_logic_value $pin] ne "X"}
}

proc path_report {args} {
  report_checks {*}$args -format full -fields {fanout cap slew net} -digits 3
}

# DESIGN TOTALS
puts "corner $corner"
puts "setup_wns [format %.3f [worst_slack -max]]"
puts "setup_tns [format %.3f [total_negative_slack -max]]"
puts "hold_wns [format %.3f [worst_slack -min]]"
puts "hold_tns [format %.3f [total_negative_slack -min]]"

# UNIT OF EVERY ENDPOINT
# An endpoint belongs to the deepest hierarchical instance whose path prefixes its own.
set scopes {}
foreach instance [get_cells -hierarchical *] {
  if {[get_property $instance is_hierarchical]} {
    set module [get_property $instance ref_name]
    lappend scopes [list [get_full_name $instance]/ [regsub {[$].*} $module {}]]
  }
}
set scopes [lsort -decreasing -command {apply {{a b} {
  expr {[string length [lindex $a 0]] - [string length [lindex $b 0]]}
}}} $scopes]

set endpoints [dict create]
foreach pin [all_registers -data_pins] {
  if {[get_property $pin lib_pin_name] ne "D"} continue
  set name [get_full_name $pin]
  set unit $top
  foreach scope $scopes {
    if {[string first [lindex $scope 0] $name] == 0} {
      set unit [lindex $scope 1]
      break
    }
  }
  dict lappend endpoints $unit $pin
}
foreach port [all_outputs] { dict lappend endpoints ports [sta::get_port_pin $port] }

# UNIT SUMMARY
foreach unit [lsort [dict keys $endpoints]] {
  set pins [dict get $endpoints $unit]
  set worst_setup ""
  set worst_hold ""
  set worst_pin ""
  set setup_failing 0
  set hold_failing 0
  set untimed 0
  foreach pin $pins {
    set setup [slack_of $pin slack_max]
    set hold [slack_of $pin slack_min]
    if {($setup eq "" || $hold eq "") && ![constant $pin]} { incr untimed }
    if {$setup ne "" && ($worst_setup eq "" || $setup < $worst_setup)} {
      set worst_setup $setup
      set worst_pin $pin
    }
    if {$hold ne "" && ($worst_hold eq "" || $hold < $worst_hold)} { set worst_hold $hold }
    if {$setup ne "" && $setup < 0} { incr setup_failing }
    if {$hold ne "" && $hold < 0} { incr hold_failing }
  }
  puts "unit $unit endpoints [llength $pins] setup [expr {$worst_setup eq "" ? "none" : $worst_setup}]\
    hold [expr {$worst_hold eq "" ? "none" : $worst_hold}] setup_failing $setup_failing hold_failing $hold_failing untimed $untimed"
  if {$worst_pin ne ""} {
    puts "begin_path unit $unit"
    path_report -path_delay max -to $worst_pin
    puts "end_path"
  }
}

# REGISTER TO REGISTER
puts "begin_path reg2reg"
path_report -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins]
puts "end_path"
puts "end_report"
