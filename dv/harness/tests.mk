# Store subsystem harness: writer, store, zone reader and trigger unit at 8 pages
HARNESS_FILES := -f rtl/ak_wr.f rtl/store/ak_sto_arb.v rtl/store/ak_sto.v rtl/store/ak_zrd_fifo.v \
                 rtl/store/ak_zrd.v rtl/l1/ak_l1_queue.v rtl/l1/ak_l1_expiry.v rtl/l1/ak_l1_reader.v \
                 rtl/l1/ak_l1.v dv/sva/ak_wr_sva.sv dv/sva/ak_sto_sva.sv dv/sva/ak_zrd_sva.sv \
                 dv/sva/ak_l1_sva.sv dv/harness/ak_store_harness.v dv/harness/ak_store_harness_sva.sv \
                 dv/harness/tb_store_harness.sv

HARNESS_TESTS := random stall full full_paced overflow window
TESTS += $(addprefix harness_,$(HARNESS_TESTS))
$(foreach t,$(HARNESS_TESTS),$(eval harness_$(t)_TOP := tb_store_harness))
$(foreach t,$(HARNESS_TESTS),$(eval harness_$(t)_FILES := $(HARNESS_FILES)))
$(foreach t,$(HARNESS_TESTS),$(eval harness_$(t)_ARGS := +test=$(t)))
