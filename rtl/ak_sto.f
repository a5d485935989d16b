-f rtl/common.f
rtl/store/ak_sto_arb.v
rtl/store/ak_sto.v
