# Link front-end chain: receiver, parser, clusterizer and mask
CHAIN_FILES := -f rtl/ak_lrx.f -f rtl/ak_prs.f -f rtl/ak_clu.f -f rtl/ak_mon_mask.f +incdir+rtl/front \
               dv/sva/ak_pipe_reg_sva.sv dv/sva/ak_lrx_sva.sv dv/sva/ak_prs_sva.sv dv/sva/ak_clu_sva.sv \
               dv/sva/ak_mon_mask_sva.sv dv/tb/ak_tb_pkg.sv dv/chain/tb_ak_front_chain.sv

CHAIN_TESTS := chain_ctx_single chain_ctx_group chain_fix_single chain_fix_group chain_ctx_single_p8 \
               chain_fix_group_p8 chain_crc chain_slip chain_ts_slip chain_cut chain_reset chain_random_init \
               chain_adopt_ahead
TESTS += $(CHAIN_TESTS)
$(foreach test,$(CHAIN_TESTS),$(eval $(test)_TOP := tb_ak_front_chain))
$(foreach test,$(CHAIN_TESTS),$(eval $(test)_FILES := $(CHAIN_FILES)))

CHAIN_RANDOM := +crossings=600 +malformed=30000 +range=20000
chain_ctx_single_ARGS    := +test=chain_ctx_single +context=1 +group=0 +offset=0 +seed=11 $(CHAIN_RANDOM)
chain_ctx_group_ARGS     := +test=chain_ctx_group +context=1 +group=1 +offset=13 +seed=12 $(CHAIN_RANDOM)
chain_fix_single_ARGS    := +test=chain_fix_single +context=0 +group=0 +offset=7 +seed=13 $(CHAIN_RANDOM)
chain_fix_group_ARGS     := +test=chain_fix_group +context=0 +group=1 +offset=31 +seed=14 $(CHAIN_RANDOM)
chain_ctx_single_p8_ARGS := +test=chain_ctx_single_p8 +context=1 +group=0 +offset=21 +seed=15 +period=8 \
                            $(CHAIN_RANDOM)
chain_fix_group_p8_ARGS  := +test=chain_fix_group_p8 +context=0 +group=1 +offset=2 +seed=16 +period=8 \
                            $(CHAIN_RANDOM)
chain_crc_ARGS           := +test=chain_crc +context=1 +group=0 +offset=5 +seed=21
chain_slip_ARGS          := +test=chain_slip +context=0 +group=0 +offset=9 +seed=22
chain_ts_slip_ARGS       := +test=chain_ts_slip +context=1 +group=1 +offset=17 +seed=23 +crossings=60
chain_cut_ARGS           := +test=chain_cut +context=0 +group=0 +offset=3 +seed=24
chain_reset_ARGS         := +test=chain_reset +context=0 +group=1 +offset=26 +seed=25 +crossings=200
chain_random_init_ARGS   := +test=chain_random_init +context=1 +group=0 +offset=11 +seed=26 +crossings=200 \
                            +verilator+seed+26
chain_adopt_ahead_ARGS   := +test=chain_adopt_ahead +context=0 +group=0 +offset=4 +seed=27

# Each test writes its stimulus log, for comparing builds
$(foreach test,$(CHAIN_TESTS),$(eval $(test)_ARGS += +stimlog=$(BUILD)/tests/$(test)/stim.log))
