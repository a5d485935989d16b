-f rtl/common.f
rtl/mid/ak_com_div.v
rtl/mid/ak_com.v
