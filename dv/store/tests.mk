# Event store and zone reader tests (BUILD=build-store keeps them apart)
STORE_STO_FILES := -f rtl/ak_sto.f dv/sva/ak_sto_sva.sv -Idv/store dv/tb/ak_tb_pkg.sv dv/store/tb_sto.sv
STORE_ZRD_FILES := -f rtl/ak_sto.f rtl/store/ak_zrd_fifo.v rtl/store/ak_zrd.v dv/sva/ak_sto_sva.sv \
                   dv/sva/ak_zrd_sva.sv -Idv/store dv/tb/ak_tb_pkg.sv dv/store/tb_zrd.sv

TESTS += store_sto_arb store_sto_ecc store_sto_scrub store_sto_scrub_rate store_sto_starve
store_sto_arb_TOP := tb_sto
store_sto_arb_FILES := $(STORE_STO_FILES)
store_sto_arb_ARGS := +test=arb
store_sto_ecc_TOP := tb_sto
store_sto_ecc_FILES := $(STORE_STO_FILES)
store_sto_ecc_ARGS := +test=ecc
store_sto_scrub_TOP := tb_sto
store_sto_scrub_FILES := $(STORE_STO_FILES)
store_sto_scrub_ARGS := +test=scrub
store_sto_scrub_rate_TOP := tb_sto
store_sto_scrub_rate_FILES := $(STORE_STO_FILES)
store_sto_scrub_rate_ARGS := +test=scrub_rate
store_sto_starve_TOP := tb_sto
store_sto_starve_FILES := $(STORE_STO_FILES)
store_sto_starve_ARGS := +test=starve

TESTS += store_zrd_walk store_zrd_rate store_zrd_badlink store_zrd_reset store_zrd_resync \
         store_zrd_resync_strobes store_zrd_restart
store_zrd_walk_TOP := tb_zrd
store_zrd_walk_FILES := $(STORE_ZRD_FILES)
store_zrd_walk_ARGS := +test=walk
store_zrd_rate_TOP := tb_zrd
store_zrd_rate_FILES := $(STORE_ZRD_FILES)
store_zrd_rate_ARGS := +test=rate
store_zrd_badlink_TOP := tb_zrd
store_zrd_badlink_FILES := $(STORE_ZRD_FILES)
store_zrd_badlink_ARGS := +test=badlink
store_zrd_reset_TOP := tb_zrd
store_zrd_reset_FILES := $(STORE_ZRD_FILES)
store_zrd_reset_ARGS := +test=reset
store_zrd_resync_TOP := tb_zrd
store_zrd_resync_FILES := $(STORE_ZRD_FILES)
store_zrd_resync_ARGS := +test=resync
store_zrd_resync_strobes_TOP := tb_zrd
store_zrd_resync_strobes_FILES := $(STORE_ZRD_FILES)
store_zrd_resync_strobes_ARGS := +test=resync_strobes
store_zrd_restart_TOP := tb_zrd
store_zrd_restart_FILES := $(STORE_ZRD_FILES)
store_zrd_restart_ARGS := +test=restart
