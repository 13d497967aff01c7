# ============================================================================
# synth.tcl : gatesyn run of one build against ASAP7
# ============================================================================

# Arguments: file list, SDC, netlist, thread count and, for a run of one
# unit, the unit top
lassign $argv file_list sdc_file netlist_file thread_count top_module
if {$top_module eq ""} {
  set top_module dld_top
}

# ============================================================================
# File lists
# ============================================================================
set rtl_files   {}
set rtl_defines {}

proc read_file_list {path} {
  global rtl_files rtl_defines
  set handle [open $path r]
  set text [read $handle]
  close $handle
  set words [regsub -all {//[^\n]*} $text ""]
  set index 0
  while {$index < [llength $words]} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      read_file_list [lindex $words $index]
    } elseif {[string match "+define+*" $word]} {
      foreach name [lrange [split $word "+"] 2 end] {
        if {$name ne ""} {
          lappend rtl_defines $name
        }
      }
    } elseif {[string match "+incdir+*" $word] || [string match "-*" $word]} {
      error "file list option $word is not handled"
    } else {
      lappend rtl_files $word
    }
    incr index
  }
}

read_file_list $file_list

# ============================================================================
# ASAP7 libraries, RVT, slow corner
# ============================================================================
set lib_dir "$env(FLOW_HOME)/platforms/asap7/lib/NLDM"
set lib_files [list \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz]
foreach lib $lib_files {
  read_liberty $lib
}

# Same barred cells as the platform's own flow settings
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}

# ============================================================================
# Design
# ============================================================================
# The platform's RAM macros stay black boxes, timed by their own Liberty
# models, and their simulation models are not built. Wrappers of up to 4,096
# bits become flops.
set macro_names {
  fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_256x32
  fakeram7_256x34 fakeram7_128x64 fakeram7_64x21 fakeram7_64x25
  fakeram7_64x28 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
}
foreach name $macro_names {
  read_liberty $lib_dir/$name.lib
}

set read_options [list -top $top_module]
foreach name $macro_names {
  lappend read_options -blackbox $name
}
foreach name $rtl_defines {
  lappend read_options -define $name
}

# A unit built alone takes the parameters that dld_top gives it
if {[info exists env(SYNTH_PARAMETERS)]} {
  foreach setting $env(SYNTH_PARAMETERS) {
    lappend read_options -parameter $setting
  }
}
read_rtl {*}$read_options {*}$rtl_files

set unit_modules {
  dld_frontend dld_acq dld_fring dld_chest dld_hdrrm dld_xform dld_eq
  dld_fdi dld_tdi dld_demap dld_ldpc dld_outer dld_ctrl
}
# Unit tops keep the ports of their RTL, and nothing crosses them, so that
# each laid-out unit can be proved against its own RTL. -in_place still
# builds each unit with the times of the whole design.
if {$top_module eq "dld_top"} {
  set_keep_hierarchy -in_place {*}$unit_modules
}
set_design_rules -same_polarity
set_thread_count $thread_count

# A unit's constraints read its port budgets from the build folder
if {[info exists env(UNIT_BUDGET_SDC)]} {
  read_sdc -read_dir [file dirname $env(UNIT_BUDGET_SDC)] $sdc_file
} else {
  read_sdc $sdc_file
}

# ============================================================================
# Synthesis
# ============================================================================
# A net to eight or more data pins of flops and macros is buffered here, not
# left to layout. The macro pins load about ten times a cell pin, so the
# unbuffered address, mask and table-write nets would otherwise set the
# slack of the report before layout.
# Paths between registers are lengthened by 8% (derate). gatesyn trades all
# time that its layout estimate leaves for area, so without a margin the
# slack of report_checks, which times the netlist before repair, falls on
# either side of zero from run to run. It therefore aims at 95% of the
# period, while the reports below still time the full period with the 8%.
set_layout_estimate -figures {pin_trees 8 derate 0.08 aim 0.95}

# A unit built for layout also writes its inner stages, which guide the
# proof of the routed unit against its RTL and leave the netlist as it is
if {[info exists env(SYNTH_STAGES)]} {
  synthesize -effort medium -stages $env(SYNTH_STAGES)
} else {
  synthesize -effort medium
}

# ============================================================================
# Reports
# ============================================================================
proc section {name} {
  puts "#### section $name"
}

section results
report_results

section area
report_design_area

section cells
report_cell_usage

section worst_core
report_checks -to [get_clocks core_clk] -path_count 1 -digits 1

section worst_adc
report_checks -to [get_clocks adc_clk] -path_count 1 -digits 1

# Every path between the two clocks, the worst first, one line each
section crossings
if {[llength [get_clocks -quiet adc_clk]] > 0} {
  foreach {from to} {adc_clk core_clk core_clk adc_clk} {
    puts "crossings from $from to $to"
    report_checks -from [get_clocks $from] -to [get_clocks $to] \
      -path_count 100000 -format end -digits 1
  }
}

section endpoints
report_checks -path_count 100000 -slack_max 0 -format end -digits 1

section end
write_netlist $netlist_file
