# ============================================================================
# top.tcl : timing of dld_top from the routed units
# ============================================================================

# TOP_NETLIST holds the glue of dld_top from synthesis and the routed
# netlist of every unit. Each unit's extracted parasitics are read on its
# own instance, and the corner TOP_CORNER is timed with propagated clocks.
# One run times one corner, because the balancing latencies below differ
# between the corners.
set corner $::env(TOP_CORNER)
define_corners $corner
foreach lib $::env(TOP_LIBS) {
  read_liberty -corner $corner $lib
}
read_verilog $::env(TOP_NETLIST)
link_design -hier dld_top
read_sdc $::env(TOP_SDC)

set instances [dict keys $::env(TOP_SPEFS)]
foreach {instance spef} $::env(TOP_SPEFS) {
  if {[llength [get_cells -quiet $instance]] != 1} {
    error "dld_top has no instance $instance"
  }
  read_spef -path $instance $spef
}
set_propagated_clock [all_clocks]

# ============================================================================
# Balanced unit trees
# ============================================================================
# dld_top has no floorplan, so no top-level tree is built. A top-level tree
# would balance the units as sinks of their own insertion delay, so each
# unit's clock pin gets a clock of its own whose source latency brings the
# mean arrival at the unit's registers to the largest
# unit's. The core clock itself, which clocks the glue registers and times
# the ports of dld_top, gets that largest mean as source latency.
set core_period [get_property [get_clocks core_clk] period]
set register_pins [all_registers -clock_pins]

proc mean_arrival {pins min_max} {
  set sum 0.0
  set count 0
  foreach pin $pins {
    set value [get_property $pin arrival_${min_max}_rise]
    if {[string is double -strict $value] && abs($value) < 1e20} {
      set sum [expr {$sum + $value}]
      incr count
    }
  }
  if {$count == 0} {
    return ""
  }
  expr {$sum / $count}
}

array set unit_pins {}
foreach instance $instances {
  set unit_pins($instance) {}
}
foreach pin $register_pins {
  set instance [lindex [split [get_full_name $pin] /] 0]
  if {[info exists unit_pins($instance)]} {
    lappend unit_pins($instance) $pin
  }
}

set scene [sta::find_scene $corner]
set min_max [expr {$corner eq "BC" ? "min" : "max"}]
set largest 0.0
foreach instance $instances {
  if {[llength $unit_pins($instance)] == 0} {
    error "no register clock pin in $instance"
  }
  set mean [mean_arrival $unit_pins($instance) $min_max]
  if {$mean eq ""} {
    error "no clock arrival in $instance"
  }
  set mean_of($instance) $mean
  set largest [expr {max($largest, $mean)}]
}

set insertion [open $::env(TOP_OUT)/insertion_$corner.txt w]
puts $insertion [format "%-10s %10s %10s" instance mean added]
foreach instance $instances {
  set name core_clk_[string range $instance 2 end]
  create_clock -name $name -period $core_period [get_pins $instance/clk]
  set_propagated_clock [get_clocks $name]
  set added [expr {$largest - $mean_of($instance)}]
  set_clock_latency -source $added [get_clocks $name]
  puts $insertion [format "%-10s %10.1f %10.1f" $instance $mean_of($instance) $added]
}
set_clock_latency -source $largest [get_clocks core_clk]
close $insertion

# The unit clocks take the bound of the tuner crossings from the core clock
set core_clocks [get_clocks core_clk*]
set_max_delay $core_period -ignore_clock_latency -from $core_clocks -to [get_clocks adc_clk]
set_max_delay $core_period -ignore_clock_latency -from [get_clocks adc_clk] -to $core_clocks
set_false_path -hold -from $core_clocks -to [get_clocks adc_clk]
set_false_path -hold -from [get_clocks adc_clk] -to $core_clocks

# ============================================================================
# Figures per corner
# ============================================================================
set figures [open $::env(TOP_OUT)/figures_$corner.txt w]
foreach {check delay} {setup max hold min} {
  set worst [sta::worst_slack_scene $scene $delay]
  set total [sta::total_negative_slack_scene_cmd $scene $delay]
  puts $figures [format "%-20s %.1f" ${check}_wns_$corner [sta::time_sta_ui $worst]]
  puts $figures [format "%-20s %.1f" ${check}_tns_$corner [sta::time_sta_ui $total]]
}
close $figures

# ============================================================================
# Paths across unit boundaries
# ============================================================================
# Every unit port but the clocks, so that each path listed leaves or enters
# a unit
set boundary {}
foreach instance $instances {
  foreach pin [get_pins $instance/*] {
    if {![get_property $pin is_clock]} {
      lappend boundary $pin
    }
  }
}

foreach {check delay} {setup max hold min} {
  report_checks -through $boundary -path_delay $delay \
    -group_path_count 10 -endpoint_path_count 1 -digits 1 \
    -format end > $::env(TOP_OUT)/boundary_${check}_$corner.rpt
  report_checks -through $boundary -path_delay $delay \
    -group_path_count 3 -digits 1 -fields {fanout capacitance} \
    >> $::env(TOP_OUT)/boundary_${check}_$corner.rpt
}
report_checks -path_delay max -group_path_count 10 \
  -endpoint_path_count 1 -digits 1 -format end > $::env(TOP_OUT)/worst_$corner.rpt
report_checks -path_delay min -group_path_count 10 \
  -endpoint_path_count 1 -digits 1 -format end >> $::env(TOP_OUT)/worst_$corner.rpt
