# ============================================================================
# top.tcl : timing of dld_top from the routed units
# ============================================================================

# TOP_NETLIST holds the glue of dld_top from synthesis and the routed
# netlist of every unit. Each unit's extracted parasitics are read on its
# own instance, and both corners are timed with propagated clocks.
define_corners WC BC
foreach lib $::env(TOP_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(TOP_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_verilog $::env(TOP_NETLIST)
link_design -hier dld_top
read_sdc $::env(TOP_SDC)

foreach {instance spef} $::env(TOP_SPEFS) {
  if {[llength [get_cells -quiet $instance]] != 1} {
    error "dld_top has no instance $instance"
  }
  read_spef -path $instance $spef
}

# The unit trees hang from the clock port of dld_top without a top-level
# tree, so each unit keeps its own insertion delay.
set_propagated_clock [all_clocks]

# ============================================================================
# Figures per corner
# ============================================================================
set figures [open $::env(TOP_OUT)/figures.txt w]
foreach corner {WC BC} {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [sta::worst_slack_scene $scene $min_max]
    set total [sta::total_negative_slack_scene_cmd $scene $min_max]
    puts $figures [format "%-20s %.1f" ${check}_wns_$corner [sta::time_sta_ui $worst]]
    puts $figures [format "%-20s %.1f" ${check}_tns_$corner [sta::time_sta_ui $total]]
  }
}
close $figures

# ============================================================================
# Paths across unit boundaries
# ============================================================================
# Every unit port but the clocks, so that each path listed leaves or enters
# a unit
set boundary {}
foreach instance [dict keys $::env(TOP_SPEFS)] {
  foreach pin [get_pins $instance/*] {
    if {![get_property $pin is_clock]} {
      lappend boundary $pin
    }
  }
}

foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    report_checks -through $boundary -path_delay $delay -scenes $corner \
      -group_path_count 10 -endpoint_path_count 1 -digits 1 \
      -format end > $::env(TOP_OUT)/boundary_${check}_$corner.rpt
    report_checks -through $boundary -path_delay $delay -scenes $corner \
      -group_path_count 3 -digits 1 -fields {fanout capacitance} \
      >> $::env(TOP_OUT)/boundary_${check}_$corner.rpt
  }
  report_checks -path_delay max -scenes $corner -group_path_count 10 \
    -endpoint_path_count 1 -digits 1 -format end > $::env(TOP_OUT)/worst_$corner.rpt
}
