# ============================================================================
# dld_top.sdc : clocks and port delays of dld_top
# ============================================================================

# ============================================================================
# Clocks (ps)
# ============================================================================
set core_period  1653
set adc_period   33069

create_clock -name core_clk -period $core_period [get_ports clk]
create_clock -name adc_clk  -period $adc_period  [get_ports adc_clk]

# The only crossings are those of the front end's sample FIFO: the Gray
# pointers and the overflow toggle into the synchronizer wrapper, the joint
# reset into the synchronizers of both sides, and the FIFO words, which the
# read side selects one synchronizer delay after the write pointer moves.
# Each is bounded to one core period of datapath delay, so the words and the
# pointer bits settle within that delay, and hold is not checked across the
# clocks. A false path or clock group would outrank the bound, so none is
# set. Synthesis and OpenROAD both spell the datapath-only bound
# -ignore_clock_latency.
set_max_delay $core_period -ignore_clock_latency \
  -from [get_clocks adc_clk] -to [get_clocks core_clk]
set_max_delay $core_period -ignore_clock_latency \
  -from [get_clocks core_clk] -to [get_clocks adc_clk]
set_false_path -hold -from [get_clocks adc_clk] -to [get_clocks core_clk]
set_false_path -hold -from [get_clocks core_clk] -to [get_clocks adc_clk]

# ============================================================================
# Port groups
# ============================================================================
set core_inputs  [get_ports {psel penable pwrite paddr pwdata pstrb pprot
                              m_axi_awready m_axi_wready
                              m_axi_bid m_axi_bresp m_axi_bvalid
                              m_axi_arready
                              m_axi_rid m_axi_rdata m_axi_rresp m_axi_rlast
                              m_axi_rvalid ts_ready}]
set adc_inputs   [get_ports {adc_valid adc_i adc_q}]
set core_outputs [all_outputs]

# ============================================================================
# Port delays, a fifth of the period at most
# ============================================================================
set core_in_max   330
set core_in_min   50
set core_out_max  330
set core_out_min  50
set adc_in_max    6600
set adc_in_min    1000
set reset_in_max  330
set reset_in_min  50

set_input_delay  -clock core_clk -max $core_in_max  $core_inputs
set_input_delay  -clock core_clk -min $core_in_min  $core_inputs
set_output_delay -clock core_clk -max $core_out_max $core_outputs
set_output_delay -clock core_clk -min $core_out_min $core_outputs
set_input_delay  -clock adc_clk  -max $adc_in_max   $adc_inputs
set_input_delay  -clock adc_clk  -min $adc_in_min   $adc_inputs
set_input_delay  -clock core_clk -max $reset_in_max [get_ports rst_n]
set_input_delay  -clock core_clk -min $reset_in_min [get_ports rst_n]
set_input_delay  -clock adc_clk  -max $reset_in_max [get_ports adc_rst_n]
set_input_delay  -clock adc_clk  -min $reset_in_min [get_ports adc_rst_n]

# Both resets assert asynchronously and are released through the reset
# synchronizer wrapper, so no path from their ports is timed.
set_false_path -from [get_ports {rst_n adc_rst_n}]

# ============================================================================
# Port drive and load
# ============================================================================
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $core_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $adc_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [get_ports {rst_n adc_rst_n}]
set_load 4.0 $core_outputs
