# Top-level smoke test, with every unit checker bound
TOP_FILES := -f rtl/ak_pdc.f -Idv/store $(sort $(wildcard dv/sva/*_sva.sv)) dv/top/tb_ak_pdc_smoke.sv

TESTS += top_smoke
top_smoke_TOP := tb_ak_pdc_smoke
top_smoke_FILES := $(TOP_FILES)
top_smoke_ARGS :=
