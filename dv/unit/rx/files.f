-f rtl/common/common.f
-f rtl/frontend/frontend.f
-f rtl/acq/acq.f
dv/unit/rx/dld_rx_tb.sv
