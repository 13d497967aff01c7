rtl/ctrl/dld_ctrl_pkg.sv
rtl/ctrl/dld_ctrl_apb.sv
rtl/ctrl/dld_ctrl_regs.sv
rtl/ctrl/dld_ctrl_stats.sv
rtl/ctrl/dld_ctrl.sv
