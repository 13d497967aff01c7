# ============================================================================
# unit.sdc : clocks and port delays of one unit in layout
# ============================================================================

# ============================================================================
# Clocks (ps)
# ============================================================================
set core_period  1653
set adc_period   33069

create_clock -name core_clk -period $core_period [get_ports clk]

# Port delays are taken from virtual clocks, whose latency the router sets
# to that of the unit's own clock tree after clock tree synthesis. The
# neighbours of a unit in dld_top sit on the same tree, and a port timed
# against the ideal edge at the clock port would get hold padding for the
# whole insertion delay.
create_clock -name core_vclk -period $core_period

# Only the front end has the tuner clock
set adc_clock_ports [get_ports -quiet adc_clk]
if {[llength $adc_clock_ports] > 0} {
  create_clock -name adc_clk -period $adc_period $adc_clock_ports
  create_clock -name adc_vclk -period $adc_period

  # The crossings of the sample FIFO are bounded to one core period of
  # datapath delay, and hold is not checked across the clocks, as in the
  # constraints of dld_top. OpenROAD spells the datapath-only bound
  # -ignore_clock_latency.
  set core_clocks [get_clocks {core_clk core_vclk}]
  set adc_clocks  [get_clocks {adc_clk adc_vclk}]
  set_max_delay $core_period -ignore_clock_latency -from $core_clocks -to $adc_clocks
  set_max_delay $core_period -ignore_clock_latency -from $adc_clocks -to $core_clocks
  set_false_path -hold -from $core_clocks -to $adc_clocks
  set_false_path -hold -from $adc_clocks -to $core_clocks
}

# ============================================================================
# Port groups
# ============================================================================
set core_inputs  {}
set adc_inputs   {}
foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if {[string match "adc_*" $name]} {
    lappend adc_inputs $port
  } else {
    lappend core_inputs $port
  }
}
set core_outputs [all_outputs]

# ============================================================================
# Port delays
# ============================================================================
# The maximum delay of each core port is its share of the period in the
# timing of dld_top, from the budget file that make writes for the unit
# into the build folder (UNIT_BUDGET_SDC). Ports that dld_top does not time
# and the core reset take a fifth of the period, and every minimum delay is
# that of the ports of dld_top.
set core_in_min   50
set core_out_min  50
set untimed_max   330
set reset_in_max  330
set adc_in_max    6600
set adc_in_min    1000

set_input_delay  -clock core_vclk -min $core_in_min  $core_inputs
set_output_delay -clock core_vclk -min $core_out_min $core_outputs
set_input_delay  -clock core_vclk -max $reset_in_max [get_ports rst_n]

if {![info exists ::env(UNIT_BUDGET_SDC)] || ![file readable $::env(UNIT_BUDGET_SDC)]} {
  error "unit.sdc: no budget file in UNIT_BUDGET_SDC"
}
set budget_clock       core_vclk
set budget_untimed_max $untimed_max
source $::env(UNIT_BUDGET_SDC)
set budgeted_ports [expr {[llength $core_inputs] - 1 + [llength $core_outputs]}]
if {$budget_port_count != $budgeted_ports} {
  error "unit.sdc: $::env(UNIT_BUDGET_SDC) gives $budget_port_count ports, the unit has $budgeted_ports"
}

if {[llength $adc_inputs] > 0} {
  set_input_delay -clock adc_vclk -max $adc_in_max $adc_inputs
  set_input_delay -clock adc_vclk -min $adc_in_min $adc_inputs
}

# The tuner reset is asynchronous at the port and released inside the front
# end by the synchronizer wrapper. The core reset of a unit comes from the
# synchronizer of dld_top, so its recovery and removal are timed.
set adc_reset_ports [get_ports -quiet adc_rst_n]
if {[llength $adc_reset_ports] > 0} {
  set_false_path -from $adc_reset_ports
}

# ============================================================================
# Port drive and load
# ============================================================================
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $core_inputs
if {[llength $adc_inputs] > 0} {
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $adc_inputs
}
set_load 4.0 $core_outputs
