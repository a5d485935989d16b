-f rtl/common.f
+incdir+rtl/front
rtl/lrx/ak_lrx_align.v
rtl/lrx/ak_lrx_frame.v
rtl/lrx/ak_lrx_fifo.v
rtl/lrx/ak_lrx.v
rtl/front/ak_prs.v
rtl/front/ak_clu.v
rtl/front/ak_link.v
