-f rtl/common.f
rtl/l1/ak_l1_queue.v
rtl/l1/ak_l1_expiry.v
rtl/l1/ak_l1_reader.v
rtl/l1/ak_l1.v
