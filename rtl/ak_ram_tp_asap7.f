+define+AK_ASAP7
-f rtl/ak_ram_tp_regfile.f
dv/common/ak_ram_tp_asap7.v
