-f rtl/common.f
rtl/store/ak_zrd_fifo.v
rtl/store/ak_zrd.v
