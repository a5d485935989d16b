-f rtl/common.f
rtl/lrx/ak_lrx_align.v
rtl/lrx/ak_lrx_frame.v
rtl/lrx/ak_lrx_fifo.v
rtl/lrx/ak_lrx.v
