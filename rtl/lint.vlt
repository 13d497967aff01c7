`verilator_config
// Package constants are shared by all units; each unit uses only some.
lint_off -rule UNUSEDPARAM -file "*rtl/common/dld_pkg.sv"
// LDPC pipeline tokens carry the whole record to the last stage, which uses part of it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ldpc/dld_ldpc_*.sv" -match "*tok_s4*"
// tdi: queue ready and count outputs are read only by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/tdi/dld_tdi*.sv" -match "*_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tdi/dld_tdi*.sv" -match "*_count'*"
// tdi: one ID per direction, so response IDs carry nothing
lint_off -rule UNUSEDSIGNAL -file "*rtl/tdi/dld_tdi.sv" -match "*m_axi_?id'*"
// tdi: OKAY and EXOKAY are both success, only xRESP[1] is decoded
lint_off -rule UNUSEDSIGNAL -file "*rtl/tdi/dld_tdi_*.sv" -match "*m_axi_?resp'\[0\]*"
// tdi: only the enable of cfg_rx and no frame number of the input are used
lint_off -rule UNUSEDSIGNAL -file "*rtl/tdi/dld_tdi.sv" -match "*'cfg_rx'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tdi/dld_tdi.sv" -match "*'fdi_tdi_data'*"
// The reset synchronizer's last stage is a data flop and also the reset it releases.
lint_off -rule SYNCASYNCNET -file "*rtl/common/dld_rst_sync.sv" -match "*chain*"
