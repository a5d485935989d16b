-f rtl/common.f
+incdir+rtl/front
rtl/mon/ak_mon_mask.v
rtl/mon/ak_mon_hmap_bank.v
rtl/mon/ak_mon_hmap.v
rtl/mon/ak_mon.v
