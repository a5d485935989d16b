# Trigger unit tests (BUILD=build-l1 keeps them apart)
L1_FILES := -f rtl/ak_sto.f rtl/l1/ak_l1_queue.v rtl/l1/ak_l1_expiry.v rtl/l1/ak_l1_reader.v \
            rtl/l1/ak_l1.v dv/sva/ak_sto_sva.sv dv/sva/ak_l1_sva.sv -Idv/store dv/tb/ak_tb_pkg.sv dv/l1/tb_l1.sv

L1_TESTS := basic random stall open boundary reuse overflow held lost lost_drop ecc mark handover bad_stall \
            bad_stall_long lag lag_range lag_long \
            lag_resync lag_jitter wrap age_long reset resync \
            restart_count restart_twice
TESTS += $(addprefix l1_,$(L1_TESTS))
$(foreach t,$(L1_TESTS),$(eval l1_$(t)_TOP := tb_l1))
$(foreach t,$(L1_TESTS),$(eval l1_$(t)_FILES := $(L1_FILES)))
$(foreach t,$(L1_TESTS),$(eval l1_$(t)_ARGS := +test=$(t)))
