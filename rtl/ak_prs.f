-f rtl/common.f
+incdir+rtl/front
rtl/front/ak_prs.v
