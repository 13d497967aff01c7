# ============================================================================
# tdi_visit.sby : visit and pointer arithmetic, 52 branches, every M
# ============================================================================

[tasks]
prove_start start
prove_counters counters
prove_held held
prove_pointers pointers

[options]
mode prove
depth 2

[engines]
# boolector ends prove_held about four times sooner than bitwuzla, which is
# the faster on the other tasks
~held: smtbmc bitwuzla
held: smtbmc boolector

[script]
read_slang -DFORMAL --top dld_tdi_visit_formal dld_pkg.sv dld_tdi_pkg.sv dld_tdi_branches.sv dld_tdi_visit.sv dld_tdi_visit_checker.sv dld_tdi_visit_formal.sv
prep -top dld_tdi_visit_formal
flatten
# Each task proves one group of rules and assumes the groups before it,
# which were proved without it
start: chformal -remove c:*a_counters c:*a_internal c:*a_write c:*a_local c:*a_src
start: chformal -remove c:*a_held c:*a_wr_word c:*a_wr_half c:*a_rd_word c:*a_wr_place c:*a_rd_place
counters: chformal -assert2assume c:*a_reference c:*a_start c:*a_start_here
counters: chformal -remove c:*a_held c:*a_wr_word c:*a_wr_half c:*a_rd_word c:*a_wr_place c:*a_rd_place
held: chformal -assert2assume c:*a_reference c:*a_start c:*a_start_here
held: chformal -remove c:*a_counters c:*a_internal c:*a_write c:*a_local c:*a_src
held: chformal -remove c:*a_wr_word c:*a_wr_half c:*a_rd_word c:*a_wr_place c:*a_rd_place
pointers: chformal -assert2assume c:*a_reference c:*a_start c:*a_start_here
pointers: chformal -assert2assume c:*a_counters c:*a_internal c:*a_write c:*a_local c:*a_src
pointers: chformal -assert2assume c:*a_held

[files]
../../rtl/common/dld_pkg.sv
../../rtl/tdi/dld_tdi_pkg.sv
../../rtl/tdi/dld_tdi_branches.sv
../../rtl/tdi/dld_tdi_visit.sv
../../dv/checkers/dld_tdi_visit_checker.sv
dld_tdi_visit_formal.sv
