# Store subsystem harness: writer, store, zone reader and trigger unit at 8 pages
HARNESS_FILES := -f rtl/ak_wr.f -f rtl/ak_sto.f -f rtl/ak_zrd.f -f rtl/ak_l1.f dv/sva/ak_wr_sva.sv dv/sva/ak_wr_late_sva.sv dv/sva/ak_wr_desc_sva.sv \
                 dv/sva/ak_sto_sva.sv dv/sva/ak_zrd_sva.sv dv/sva/ak_l1_sva.sv \
                 dv/harness/ak_store_harness.v dv/harness/ak_store_harness_sva.sv \
                 dv/harness/tb_store_harness.sv

HARNESS_TESTS := random stall full full_paced overflow window
TESTS += $(addprefix harness_,$(HARNESS_TESTS))
$(foreach t,$(HARNESS_TESTS),$(eval harness_$(t)_TOP := tb_store_harness))
$(foreach t,$(HARNESS_TESTS),$(eval harness_$(t)_FILES := $(HARNESS_FILES)))
$(foreach t,$(HARNESS_TESTS),$(eval harness_$(t)_ARGS := +test=$(t)))

# The overflow case again with the trigger queue of the store proofs
TESTS += harness_overflow_q4
harness_overflow_q4_TOP := tb_store_harness
harness_overflow_q4_FILES := $(HARNESS_FILES) -GL1_QUEUE_DEPTH=4
harness_overflow_q4_ARGS := +test=overflow
