-f rtl/common/common.f
