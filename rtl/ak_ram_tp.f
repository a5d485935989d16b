-f rtl/common.f
