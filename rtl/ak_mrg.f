-f rtl/common.f
rtl/mrg/ak_mrg_oldest.v
rtl/mrg/ak_mrg_link.v
rtl/mrg/ak_mrg.v
