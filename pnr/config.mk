# ============================================================================
# config.mk : layout of one unit on ASAP7
# ============================================================================

# PNR_UNIT names the unit (ctrl, fring, ...), PNR_NETLIST its synthesized
# netlist, PNR_DIR this folder and PNR_LEF_DIR the folder of the macro views
# written by macro_lef.py. All four are given by make.
export PLATFORM         = asap7
export DESIGN_NAME      = dld_$(PNR_UNIT)
export DESIGN_NICKNAME  = $(PNR_UNIT)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES       = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_DIR)/unit.sdc

# ============================================================================
# Corners
# ============================================================================
# The fast library holds a third, unconditional group for A to Y and B to Y
# of XOR2 and XNOR2, which the slow one lacks, and the timer passes it by
# with a warning at every step. Both conditional groups stay timed at BC,
# and every entry of the dropped tables equals one of theirs, so no hold
# path loses its arc or its least delay.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Macros
# ============================================================================
PNR_RAMS      = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 \
                fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
                fakeram7_64x21 fakeram7_64x25 fakeram7_64x28
PNR_REGFILES  = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
PNR_MACROS    = $(PNR_RAMS) $(PNR_REGFILES)

# The register files' M4 obstruction stops 0.1 um short of the pin edge,
# which leaves the pins 0.024 um from the ends of their own VDD and VSS
# stripes. Those stripes are wide metal, which keeps every other M4 shape
# 0.072 um away, so no via or wire on such a pin is clean and the router
# left its violations there. PNR_LEF_DIR holds copies of their LEF views
# whose M4 obstruction covers the whole macro, as that of the RAMs does, so
# that the router reaches their pins from the edge as it reaches those of
# the RAMs.
export ADDITIONAL_LEFS  = $(foreach m,$(PNR_RAMS),$(PLATFORM_DIR)/lef/$(m).lef) \
                          $(foreach m,$(PNR_REGFILES),$(PNR_LEF_DIR)/$(m).lef)
export ADDITIONAL_LIBS  = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# ============================================================================
# Floorplan per unit
# ============================================================================
# Utilization counts the macros, so the units built mostly of macros get a
# lower figure to leave room for their halos and the channels between them.
PNR_UTILIZATION         = 45
PNR_DENSITY             = 0.60
fring_UTILIZATION       = 30
fdi_UTILIZATION         = 30
tdi_UTILIZATION         = 35
ldpc_UTILIZATION        = 30
hdrrm_UTILIZATION       = 35
chest_UTILIZATION       = 35

export CORE_UTILIZATION  = $(or $($(PNR_UNIT)_UTILIZATION),$(PNR_UTILIZATION))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = $(or $($(PNR_UNIT)_DENSITY),$(PNR_DENSITY))

# ============================================================================
# Timing repair
# ============================================================================
# Hold is repaired with a small margin because the routed parasitics differ
# from the global-route estimate that the repair sees.
export HOLD_SLACK_MARGIN  = 10
export TNS_END_PERCENT    = 100

# ============================================================================
# Reports
# ============================================================================
# The figures of the summary are written by a hook at the end of the final
# report. The IR drop analysis is left out, since no figure of it is used.
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/figures.tcl
export PWR_NETS_VOLTAGES     =
export GND_NETS_VOLTAGES     =
