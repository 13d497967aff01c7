# ============================================================================
# figures.tcl : routed figures of one unit for the layout summary
# ============================================================================

# Runs within a procedure at the end of the final report, with the routed
# design, its extracted parasitics and both corners loaded, so the file
# handle is kept in the global namespace for the procedure below.
set ::figures_file [open $::env(REPORTS_DIR)/figures.txt w]

proc figure {name value} {
  puts $::figures_file [format "%-20s %s" $name $value]
}

# ============================================================================
# Cells and area
# ============================================================================
set block       [ord::get_db_block]
set micron      [$block getDbUnitsPerMicron]
set physical    [find_physical_only_masters]
set cell_count  0
set cell_area   0.0
set macro_count 0
set macro_area  0.0

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area   [expr {double([$master getWidth]) * [$master getHeight] / $micron / $micron}]
  if {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  } elseif {[lsearch -exact $physical [$master getName]] < 0} {
    incr cell_count
    set cell_area [expr {$cell_area + $area}]
  }
}

set core      [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $micron / $micron}]

figure cells        $cell_count
figure cell_area    [format %.1f $cell_area]
figure macros       $macro_count
figure macro_area   [format %.1f $macro_area]
figure core_area    [format %.1f $core_area]
figure utilization  [format %.3f [expr {($cell_area + $macro_area) / $core_area}]]

# ============================================================================
# Routing
# ============================================================================
# A signal net with two pins or more and no wire is unrouted.
set net_count      0
set unrouted_count 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr net_count
  if {[$net getWire] eq "NULL"} {
    incr unrouted_count
  }
}
figure nets          $net_count
figure unrouted_nets $unrouted_count

# The router's last report holds one entry per violation, and an empty
# report none.
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_report]} {
  set handle [open $drc_report r]
  set violations [regexp -all -line {^\s*violation type:} [read $handle]]
  close $handle
  figure drc_violations $violations
}

# ============================================================================
# Timing per corner
# ============================================================================
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [sta::worst_slack_scene $scene $min_max]
    set total [sta::total_negative_slack_scene_cmd $scene $min_max]
    figure ${check}_wns_$corner [format %.1f [sta::time_sta_ui $worst]]
    figure ${check}_tns_$corner [format %.1f [sta::time_sta_ui $total]]
  }
}

close $::figures_file
