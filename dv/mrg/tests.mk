# Merger unit tests: one testbench, one case per test, each with its own seed
AK_MRG_CASES := hot:11 lag:12 backpressure:13 fe_strobe:14 range:15 enable:16 resync:17 reset:18 \
                rand_init:19 throughput:20 tick_queue:21 mixed:23 idle:24 reset_drain:25 window:26 \
                long_hold:27 restart_stall:28 restart_zero:29 long_stall:30 \
                stall_hold:31 stall_wrap:32 fe_bar:33 token_wait:34 old_order:35 \
                token_flood:36
AK_MRG_FILES := -f rtl/ak_mrg.f dv/sva/ak_mrg_sva.sv dv/sva/ak_mrg_flow_sva.sv dv/sva/ak_lfsr_sva.sv \
                dv/tb/ak_tb_pkg.sv dv/mrg/tb_ak_mrg.sv

ak_mrg_name = mrg_$(word 1,$(subst :, ,$(1)))
ak_mrg_seed = $(word 2,$(subst :, ,$(1)))

TESTS += $(foreach c,$(AK_MRG_CASES),$(call ak_mrg_name,$(c)))
$(foreach c,$(AK_MRG_CASES),$(eval $(call ak_mrg_name,$(c))_TOP := tb_ak_mrg))
$(foreach c,$(AK_MRG_CASES),$(eval $(call ak_mrg_name,$(c))_FILES := $(AK_MRG_FILES)))
$(foreach c,$(AK_MRG_CASES),$(eval $(call ak_mrg_name,$(c))_ARGS := \
  +case=$(word 1,$(subst :, ,$(c))) +seed=$(call ak_mrg_seed,$(c))))
