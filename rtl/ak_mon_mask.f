-f rtl/common.f
+incdir+rtl/front
rtl/mon/ak_mon_mask.v
