# ============================================================================
# pnr_hook.tcl : laypnr settings kept in the unit's database
# ============================================================================

# Virtual clocks of the port delays follow the unit's clock tree
align_virtual_clocks -follow
