# Link receiver tests, one testbench run per case
LRX_TESTS := lrx_offsets lrx_back_to_back lrx_idle_gaps lrx_lengths lrx_crc lrx_marker \
             lrx_slip lrx_slip_cases lrx_overflow lrx_enable lrx_ready lrx_resync lrx_resync_idle lrx_reset lrx_random
LRX_FILES := -f rtl/ak_lrx.f dv/sva/ak_lrx_sva.sv dv/sva/ak_lrx_fifo_sva.sv dv/sva/ak_lfsr_sva.sv dv/tb/ak_tb_pkg.sv dv/lrx/tb_ak_lrx.sv

TESTS += $(LRX_TESTS)
$(foreach test,$(LRX_TESTS),$(eval $(test)_TOP := tb_ak_lrx))
$(foreach test,$(LRX_TESTS),$(eval $(test)_FILES := $(LRX_FILES)))
$(foreach test,$(LRX_TESTS),$(eval $(test)_ARGS := +test=$(test)))
