-f rtl/common/common.f
-f rtl/xform/xform.f
