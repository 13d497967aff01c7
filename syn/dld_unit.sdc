# ============================================================================
# dld_unit.sdc : clocks and port delays of one unit top
# ============================================================================

# ============================================================================
# Clocks (ps)
# ============================================================================
set core_period  1653
set adc_period   33069

create_clock -name core_clk -period $core_period [get_ports clk]

# Only the front end has the tuner clock, and its crossings are bounded as
# in the constraints of dld_top. Synthesis spells the datapath-only bound
# -ignore_clock_latency.
set adc_ports [get_ports -quiet adc_clk]
if {[llength $adc_ports] > 0} {
  create_clock -name adc_clk -period $adc_period $adc_ports
  set_max_delay $core_period -ignore_clock_latency \
    -from [get_clocks core_clk] -to [get_clocks adc_clk]
  set_max_delay $core_period -ignore_clock_latency \
    -from [get_clocks adc_clk] -to [get_clocks core_clk]
  set_false_path -hold -from [get_clocks core_clk] -to [get_clocks adc_clk]
  set_false_path -hold -from [get_clocks adc_clk] -to [get_clocks core_clk]
}

# ============================================================================
# Port delays
# ============================================================================
# The maximum delay of each core port is its share of the period in the
# timing of dld_top, from the budget file that make writes for the unit
# into the build folder (UNIT_BUDGET_SDC). Ports that dld_top does not time
# take a fifth of the period.
set unit_inputs  {}
foreach port [all_inputs] {
  if {![regexp {^(clk|rst_n|adc_.*)$} [get_full_name $port]]} {
    lappend unit_inputs $port
  }
}
set adc_inputs   [get_ports -quiet -regexp {^adc_(valid|i|q)$}]
set unit_outputs [all_outputs]

set_input_delay  -clock core_clk -min 50  $unit_inputs
set_output_delay -clock core_clk -min 50  $unit_outputs

if {![info exists ::env(UNIT_BUDGET_SDC)] || ![file readable $::env(UNIT_BUDGET_SDC)]} {
  error "dld_unit.sdc: no budget file in UNIT_BUDGET_SDC"
}
set budget_clock       core_clk
set budget_untimed_max 330
source $::env(UNIT_BUDGET_SDC)
set budgeted_ports [expr {[llength $unit_inputs] + [llength $unit_outputs]}]
if {$budget_port_count != $budgeted_ports} {
  error "dld_unit.sdc: $::env(UNIT_BUDGET_SDC) gives $budget_port_count ports, the unit has $budgeted_ports"
}

if {[llength $adc_inputs] > 0} {
  set_input_delay -clock adc_clk -max 6600 $adc_inputs
  set_input_delay -clock adc_clk -min 1000 $adc_inputs
}

# Resets assert asynchronously and are released through the reset
# synchronizer wrapper.
set_false_path -from [get_ports -quiet {rst_n adc_rst_n}]

# ============================================================================
# Port drive and load
# ============================================================================
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $unit_inputs
set_load 4.0 $unit_outputs
