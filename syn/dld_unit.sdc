# ============================================================================
# dld_unit.sdc : clocks and port delays of one unit top
# ============================================================================

# ============================================================================
# Clocks (ps)
# ============================================================================
set core_period  1653
set adc_period   33069

create_clock -name core_clk -period $core_period [get_ports clk]

# Only the front end has the tuner clock, and its crossings are those of the
# full design.
set adc_ports [get_ports -quiet adc_clk]
if {[llength $adc_ports] > 0} {
  create_clock -name adc_clk -period $adc_period $adc_ports
  set_clock_groups -asynchronous -group core_clk -group adc_clk
}

# ============================================================================
# Port delays, a fifth of the period
# ============================================================================
# Every unit port is taken as a register of the neighbouring unit, so the
# delays are those of the top's core ports.
set unit_inputs  [get_ports -quiet -regexp {^(?!clk$|adc_clk$|rst_n$|adc_rst_n$|adc_).*}]
set adc_inputs   [get_ports -quiet -regexp {^adc_(valid|i|q)$}]
set unit_outputs [all_outputs]

set_input_delay  -clock core_clk -max 330 $unit_inputs
set_input_delay  -clock core_clk -min 50  $unit_inputs
set_output_delay -clock core_clk -max 330 $unit_outputs
set_output_delay -clock core_clk -min 50  $unit_outputs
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
