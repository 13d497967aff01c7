+define+DLD_SMALL
+define+DLD_LDPC_LANES=16
-f rtl/common/common.f
-f rtl/frontend/frontend.f
-f rtl/acq/acq.f
-f rtl/fring/fring.f
-f rtl/chest/chest.f
-f rtl/hdrrm/hdrrm.f
-f rtl/xform/xform.f
-f rtl/eq/eq.f
-f rtl/fdi/fdi.f
-f rtl/tdi/tdi.f
-f rtl/demap/demap.f
-f rtl/ldpc/ldpc.f
-f rtl/outer/outer.f
-f rtl/ctrl/ctrl.f
rtl/top/dld_top.sv
