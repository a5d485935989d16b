-f rtl/common.f
rtl/wr/ak_wr_queue.v
rtl/wr/ak_wr_free.v
rtl/wr/ak_wr_late.v
rtl/wr/ak_wr_desc.v
rtl/wr/ak_wr_cache.v
rtl/wr/ak_wr_log.v
rtl/wr/ak_wr.v
