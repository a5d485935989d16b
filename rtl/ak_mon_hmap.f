-f rtl/common.f
rtl/mon/ak_mon_hmap_bank.v
rtl/mon/ak_mon_hmap.v
