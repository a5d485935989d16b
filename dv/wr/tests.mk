# Store writer tests with the real store (BUILD=build-wr keeps them apart)
WR_FILES := -f rtl/ak_wr.f rtl/store/ak_sto_arb.v rtl/store/ak_sto.v dv/sva/ak_sto_sva.sv dv/sva/ak_wr_sva.sv dv/sva/ak_wr_late_sva.sv dv/sva/ak_wr_desc_sva.sv dv/sva/ak_wr_log_sva.sv \
            -Idv/store dv/tb/ak_tb_pkg.sv dv/wr/tb_wr.sv

WR_TESTS := basic rate turns latest late late_burst late_full starve free_wait window1 window30 wrap prog_silent prog_hold tokens tok_burst tok_causes tok_long tok_every log_full full full_busy upset upset_traffic ecc_log quarantine quarantine_unknown reset resync resync_sweep window_lower \
            window_blip resync_wrap resync_wrap_one resync_edge
TESTS += $(addprefix wr_,$(WR_TESTS))
$(foreach t,$(WR_TESTS),$(eval wr_$(t)_TOP := tb_wr))
$(foreach t,$(WR_TESTS),$(eval wr_$(t)_FILES := $(WR_FILES)))
$(foreach t,$(WR_TESTS),$(eval wr_$(t)_ARGS := +test=$(t)))

# Descriptor table unit tests
WR_DESC_FILES := -f rtl/common.f rtl/wr/ak_wr_desc_pipe.v rtl/wr/ak_wr_desc.v dv/sva/ak_wr_desc_sva.sv \
                 -Idv/store dv/tb/ak_tb_pkg.sv dv/wr/tb_wr_desc.sv
WR_DESC_TESTS := basic full same burst scrub scrub_starve upset close_rmw rebuild mark_race close_starve
TESTS += $(addprefix wr_desc_,$(WR_DESC_TESTS))
$(foreach t,$(WR_DESC_TESTS),$(eval wr_desc_$(t)_TOP := tb_wr_desc))
$(foreach t,$(WR_DESC_TESTS),$(eval wr_desc_$(t)_FILES := $(WR_DESC_FILES)))
$(foreach t,$(WR_DESC_TESTS),$(eval wr_desc_$(t)_ARGS := +test=$(t)))

# Page pick and list spread cases of the design review
WR_PICK_TESTS := take_burst pick_full pick_read spread
TESTS += $(addprefix wr_,$(WR_PICK_TESTS))
$(foreach t,$(WR_PICK_TESTS),$(eval wr_$(t)_TOP := tb_wr))
$(foreach t,$(WR_PICK_TESTS),$(eval wr_$(t)_FILES := $(WR_FILES)))
$(foreach t,$(WR_PICK_TESTS),$(eval wr_$(t)_ARGS := +test=$(t)))

# Exhaustive search of the descriptor port rules, against the figures of the shared include file
.PHONY: wr-desc-port-bound
ELAB_EXTRA += wr-desc-port-bound

wr-desc-port-bound:
	@python3 dv/wr/desc_port_bound.py
