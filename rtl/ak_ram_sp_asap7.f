+define+AK_ASAP7
-f rtl/ak_ram_sp_fakeram.f
dv/common/ak_ram_sp_asap7.v
