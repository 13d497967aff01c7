# ============================================================================
# tdi.sby : deinterleaver ordering and ownership at reduced sizes
# ============================================================================

[tasks]
bmc_b4_stalls bmc b4s
bmc_b4 bmc b4
bmc_b2 bmc b2
cover_b4 cover b4
cover_b2 cover b2

[options]
bmc: mode bmc
cover: mode cover
bmc_b4_stalls: depth 30
bmc_b4: depth 70
bmc_b2: depth 110
cover_b4: depth 64
cover_b2: depth 48

[engines]
# btormc writes the cover traces, because smtbmc had not written the cover_b4
# trace after 30 minutes
bmc: abc bmc3
cover: btor btormc

[script]
b4s: read_slang --top dld_tdi_formal -G BRANCH_COUNT=4 -G M_MAX=3 dld_pkg.sv dld_ram_sp.sv dld_ram_1r1w.sv dld_ram_1r1w_mask.sv dld_fifo.sv dld_tdi_pkg.sv dld_tdi_branches.sv dld_tdi_wr.sv dld_tdi_rd.sv dld_tdi_age.sv dld_tdi_watch.sv dld_tdi_tag.sv dld_tdi_visit.sv dld_tdi_ctrl.sv dld_tdi_buf.sv dld_tdi.sv dld_tdi_formal.sv
b4: read_slang --top dld_tdi_formal -G BRANCH_COUNT=4 -G M_MAX=3 -G FLOW_STALLS=0 dld_pkg.sv dld_ram_sp.sv dld_ram_1r1w.sv dld_ram_1r1w_mask.sv dld_fifo.sv dld_tdi_pkg.sv dld_tdi_branches.sv dld_tdi_wr.sv dld_tdi_rd.sv dld_tdi_age.sv dld_tdi_watch.sv dld_tdi_tag.sv dld_tdi_visit.sv dld_tdi_ctrl.sv dld_tdi_buf.sv dld_tdi.sv dld_tdi_formal.sv
b2: read_slang --top dld_tdi_formal -G BRANCH_COUNT=2 -G M_MAX=9 -G DRAM_DELAYS=0 -G FLOW_STALLS=0 dld_pkg.sv dld_ram_sp.sv dld_ram_1r1w.sv dld_ram_1r1w_mask.sv dld_fifo.sv dld_tdi_pkg.sv dld_tdi_branches.sv dld_tdi_wr.sv dld_tdi_rd.sv dld_tdi_age.sv dld_tdi_watch.sv dld_tdi_tag.sv dld_tdi_visit.sv dld_tdi_ctrl.sv dld_tdi_buf.sv dld_tdi.sv dld_tdi_formal.sv
prep -top dld_tdi_formal

[files]
../../rtl/common/dld_pkg.sv
../../rtl/common/dld_ram_sp.sv
../../rtl/common/dld_ram_1r1w.sv
../../rtl/common/dld_ram_1r1w_mask.sv
../../rtl/common/dld_fifo.sv
../../rtl/tdi/dld_tdi_pkg.sv
../../rtl/tdi/dld_tdi_branches.sv
../../rtl/tdi/dld_tdi_wr.sv
../../rtl/tdi/dld_tdi_rd.sv
../../rtl/tdi/dld_tdi_age.sv
../../rtl/tdi/dld_tdi_watch.sv
../../rtl/tdi/dld_tdi_tag.sv
../../rtl/tdi/dld_tdi_visit.sv
../../rtl/tdi/dld_tdi_ctrl.sv
../../rtl/tdi/dld_tdi_buf.sv
../../rtl/tdi/dld_tdi.sv
dld_tdi_formal.sv
