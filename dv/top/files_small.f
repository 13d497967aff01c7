-f rtl/dld_small.f
dv/tb/dld_stream_recorder.sv
dv/tb/dld_change_recorder.sv
dv/tb/dld_tb_dram_queue.sv
dv/tb/dld_tb_dram.sv
dv/tb/dld_tb_apb_loader.sv
dv/tb/dld_tb.sv
dv/tb/dld_tb_bind.sv
dv/checkers/dld_top_cover.sv
dv/checkers/dld_top_cover_bind.sv
