+define+DLD_TB_PORTS_ONLY
-f rtl/dld_large.f
dv/tb/dld_tb_dram_queue.sv
dv/tb/dld_tb_dram.sv
dv/tb/dld_tb_apb_loader.sv
dv/tb/dld_tb.sv
