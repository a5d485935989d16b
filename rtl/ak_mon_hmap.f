-f rtl/common.f
rtl/mon/ak_mon_hmap.v
