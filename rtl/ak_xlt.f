-f rtl/common.f
rtl/mid/ak_xlt.v
