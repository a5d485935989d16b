# Top-level tests of ak_pdc

# Every test of the testbench shares one build, with backdoor access to the memory words
E2E_BACKDOOR := +define+AK_E2E_BACKDOOR --vpi dv/e2e/ak_e2e_backdoor.vlt dv/e2e/ak_e2e_backdoor.cpp
E2E_FILES := +incdir+dv/e2e -f rtl/ak_pdc.f dv/tb/ak_tb_pkg.sv dv/tb/ak_tb_link.sv dv/tb/ak_tb_timing.sv dv/tb/ak_tb_sink.sv \
             dv/tb/ak_tb_apb.sv dv/tb/ak_tb_logger.sv dv/e2e/ak_e2e_stall.sv dv/e2e/tb_ak_pdc.sv dv/e2e/ak_e2e_desc_scrub.sv \
             $(E2E_BACKDOOR)

E2E_TESTS := e2e_one_link e2e_load e2e_w1 e2e_w30 e2e_p8 e2e_p64 e2e_reset e2e_recovery e2e_wrap e2e_accepts \
             e2e_upsets e2e_resync
TESTS += $(E2E_TESTS)

$(foreach test,$(E2E_TESTS),$(eval $(test)_TOP := tb_ak_pdc))
$(foreach test,$(E2E_TESTS),$(eval $(test)_FILES := $(E2E_FILES)))

E2E_ARGS = +test=$(1) +dir=$(BUILD)/tests/$(1)
e2e_one_link_ARGS := $(call E2E_ARGS,e2e_one_link) +seed=11 +crossings=2000 +no_translator
e2e_load_ARGS := $(call E2E_ARGS,e2e_load) +seed=12 +crossings=20000
e2e_w1_ARGS := $(call E2E_ARGS,e2e_w1) +seed=13 +crossings=3000 +period=64 +window=1 +latency=3
e2e_w30_ARGS := $(call E2E_ARGS,e2e_w30) +seed=14 +crossings=5000 +window=30
e2e_p8_ARGS := $(call E2E_ARGS,e2e_p8) +seed=15 +crossings=20000 +period=8 +window=12 +desc_scrub_passes=4
e2e_p64_ARGS := $(call E2E_ARGS,e2e_p64) +seed=16 +crossings=5000 +period=64
e2e_reset_ARGS := $(call E2E_ARGS,e2e_reset) +seed=17 +crossings=3000
e2e_recovery_ARGS := $(call E2E_ARGS,e2e_recovery) +seed=18 +crossings=20000
e2e_wrap_ARGS := $(call E2E_ARGS,e2e_wrap) +seed=19 +crossings=8400
e2e_accepts_ARGS := $(call E2E_ARGS,e2e_accepts) +seed=20 +crossings=300 +latency=100
e2e_upsets_ARGS := $(call E2E_ARGS,e2e_upsets) +seed=21 +crossings=4000 +upset_path=dut.u_sto.u_bank[B].u_ram.mem
e2e_resync_ARGS := $(call E2E_ARGS,e2e_resync) +seed=22 +crossings=3000

# Front-end, counter, table and reset cases (dv/e2e/ak_e2e_front_cases.svh)
E2E_FRONT_TESTS := top_counters top_malformed top_ts_slip top_cut_frame_end top_cut_crc top_table_swap \
                   top_table_first top_reset_traffic top_masked_links
TESTS += $(E2E_FRONT_TESTS)
$(foreach test,$(E2E_FRONT_TESTS),$(eval $(test)_TOP := tb_ak_pdc))
$(foreach test,$(E2E_FRONT_TESTS),$(eval $(test)_FILES := $(E2E_FILES)))
top_counters_ARGS := $(call E2E_ARGS,top_counters) +seed=31 +crossings=600
top_malformed_ARGS := $(call E2E_ARGS,top_malformed) +seed=32 +crossings=1500
top_ts_slip_ARGS := $(call E2E_ARGS,top_ts_slip) +seed=33 +crossings=1300
top_cut_frame_end_ARGS := $(call E2E_ARGS,top_cut_frame_end) +seed=34 +crossings=800
top_cut_crc_ARGS := $(call E2E_ARGS,top_cut_crc) +seed=35 +crossings=800
top_table_swap_ARGS := $(call E2E_ARGS,top_table_swap) +seed=36 +crossings=1500
top_table_first_ARGS := $(call E2E_ARGS,top_table_first) +seed=37 +crossings=700
top_reset_traffic_ARGS := $(call E2E_ARGS,top_reset_traffic) +seed=38 +crossings=1200
top_masked_links_ARGS := $(call E2E_ARGS,top_masked_links) +seed=39 +crossings=300 +period=24

# Trigger, store and table cases
TRIG_TESTS := top_accept_open top_expiry top_expiry_short top_two_accepts top_overflow top_store_full \
              top_resync_event top_desc_table top_upsets top_expired_read top_starve_banks top_starve_default \
              top_lag_records
TESTS += $(TRIG_TESTS)
$(foreach test,$(TRIG_TESTS),$(eval $(test)_TOP := tb_ak_pdc))
$(foreach test,$(TRIG_TESTS),$(eval $(test)_FILES := $(E2E_FILES)))
top_accept_open_ARGS := $(call E2E_ARGS,top_accept_open) +seed=31 +crossings=120
top_expiry_ARGS := $(call E2E_ARGS,top_expiry) +seed=32 +crossings=1060
top_expiry_short_ARGS := $(call E2E_ARGS,top_expiry_short) +seed=33 +crossings=40 +period=64 +window=2 +latency=4
top_two_accepts_ARGS := $(call E2E_ARGS,top_two_accepts) +seed=34 +crossings=60 +latency=100
top_overflow_ARGS := $(call E2E_ARGS,top_overflow) +seed=35 +crossings=140 +latency=100
top_store_full_ARGS := $(call E2E_ARGS,top_store_full) +seed=36 +crossings=1100 +period=64
top_resync_event_ARGS := $(call E2E_ARGS,top_resync_event) +seed=37 +crossings=200 +period=64
top_desc_table_ARGS := $(call E2E_ARGS,top_desc_table) +seed=38 +crossings=320 +latency=100
top_expired_read_ARGS := $(call E2E_ARGS,top_expired_read) +seed=40 +crossings=60 +latency=100
top_starve_banks_ARGS := $(call E2E_ARGS,top_starve_banks) +seed=47 +crossings=700 +period=64 +latency=100 \
                         +starve=1 +load_percent=400 +accept_rate=300000 +edge_every=20
top_starve_default_ARGS := +test=top_starve_banks +dir=$(BUILD)/tests/top_starve_default +seed=50 +crossings=600 \
                           +period=96 +latency=100 +load_percent=600 +accept_rate=700000 +hold_every=192 \
                           +hold_zone=64 +hold_readout=64 +edge_every=20
top_lag_records_ARGS := $(call E2E_ARGS,top_lag_records) +seed=48 +crossings=500 +period=64 +stall=1300
top_upsets_ARGS := $(call E2E_ARGS,top_upsets) +seed=39 +crossings=60 +latency=100 \
                   +store_path=dut.u_sto.u_bank[B].u_ram.mem +desc_path=dut.u_wr.u_desc.u_ram.mem \
                   +mask_path=dut.u_mon.u_mask.u_bank[B].u_ram.mem +xlt_path=dut.u_xlt.g_copy[C].u_ram.mem

# Reset, resync and link-restart cases, and the mixed random run (dv/e2e/ak_e2e_mixed_cases.svh)
MIXED_TESTS := top_reset_first top_resync_first top_link_restart top_link_midframe top_clear_first top_mixed
TESTS += $(MIXED_TESTS)
$(foreach test,$(MIXED_TESTS),$(eval $(test)_TOP := tb_ak_pdc))
$(foreach test,$(MIXED_TESTS),$(eval $(test)_FILES := $(E2E_FILES)))
top_reset_first_ARGS := $(call E2E_ARGS,top_reset_first) +seed=41 +crossings=500
top_resync_first_ARGS := $(call E2E_ARGS,top_resync_first) +seed=42 +crossings=600
top_link_restart_ARGS := $(call E2E_ARGS,top_link_restart) +seed=43 +crossings=700
top_clear_first_ARGS := $(call E2E_ARGS,top_clear_first) +seed=45 +crossings=600
top_link_midframe_ARGS := $(call E2E_ARGS,top_link_midframe) +seed=46 +crossings=400 +period=24
top_mixed_ARGS := $(call E2E_ARGS,top_mixed) +seed=44 +crossings=5000

# Scrubber and free-list upsets (dv/e2e/ak_e2e_ecc_cases.svh)
ECC_TESTS := top_scrub top_upsets_free top_scrub_drop
TESTS += $(ECC_TESTS)
$(foreach test,$(ECC_TESTS),$(eval $(test)_TOP := tb_ak_pdc))
$(foreach test,$(ECC_TESTS),$(eval $(test)_FILES := $(E2E_FILES)))
ECC_PATHS := +store_path=dut.u_sto.u_bank[B].u_ram.mem +desc_path=dut.u_wr.u_desc.u_ram.mem \
             +mask_path=dut.u_mon.u_mask.u_bank[B].u_ram.mem +xlt_path=dut.u_xlt.g_copy[C].u_ram.mem
top_scrub_ARGS := $(call E2E_ARGS,top_scrub) +seed=41 +crossings=40 +period=48 $(ECC_PATHS)
top_upsets_free_ARGS := $(call E2E_ARGS,top_upsets_free) +seed=42 +crossings=1260 $(ECC_PATHS)
top_scrub_drop_ARGS := $(call E2E_ARGS,top_scrub_drop) +seed=44 +crossings=14000 $(ECC_PATHS)

# Every unit checker of dv/sva bound into one build of the testbench, shared by the runs below. Each
# checker file carries its own bind to its unit, or is a part that a checker instantiates, so the
# list follows the checker files by name.
E2E_SVA_FILES := $(E2E_FILES) -Idv/store $(sort $(wildcard dv/sva/*_sva.sv))
E2E_SVA_TESTS := top_mixed_sva e2e_load_sva e2e_recovery_sva top_starve_banks_sva top_lag_records_sva \
                 top_window_lower_sva
TESTS += $(E2E_SVA_TESTS)
$(foreach test,$(E2E_SVA_TESTS),$(eval $(test)_TOP := tb_ak_pdc))
$(foreach test,$(E2E_SVA_TESTS),$(eval $(test)_FILES := $(E2E_SVA_FILES)))
top_mixed_sva_ARGS := +test=top_mixed +dir=$(BUILD)/tests/top_mixed_sva +seed=44 +crossings=5000
e2e_load_sva_ARGS := +test=e2e_load +dir=$(BUILD)/tests/e2e_load_sva +seed=12 +crossings=2000
e2e_recovery_sva_ARGS := +test=e2e_recovery +dir=$(BUILD)/tests/e2e_recovery_sva +seed=18 +crossings=8000
top_starve_banks_sva_ARGS := +test=top_starve_banks +dir=$(BUILD)/tests/top_starve_banks_sva +seed=47 \
                             +crossings=700 +period=64 +latency=100 +starve=1 +load_percent=400 \
                             +accept_rate=300000 +edge_every=20
top_lag_records_sva_ARGS := +test=top_lag_records +dir=$(BUILD)/tests/top_lag_records_sva +seed=48 \
                            +crossings=500 +period=64 +stall=1300

# Bus, table-readback, writer-lag and backlog cases (dv/e2e/ak_e2e_bus_cases.svh)
BUS_TESTS := top_swap_no_wait top_swap_restart top_xlt_readback top_writer_lag top_link_backlog top_xlt_write_load
TESTS += $(BUS_TESTS)
$(foreach test,$(BUS_TESTS),$(eval $(test)_TOP := tb_ak_pdc))
$(foreach test,$(BUS_TESTS),$(eval $(test)_FILES := $(E2E_FILES)))
top_swap_no_wait_ARGS := $(call E2E_ARGS,top_swap_no_wait) +seed=51 +crossings=200 +period=8
top_xlt_readback_ARGS := $(call E2E_ARGS,top_xlt_readback) +seed=52 +crossings=2200
top_writer_lag_ARGS := $(call E2E_ARGS,top_writer_lag) +seed=53 +crossings=5000 +period=8
top_link_backlog_ARGS := $(call E2E_ARGS,top_link_backlog) +seed=54 +crossings=2800 +period=8
top_swap_restart_ARGS := $(call E2E_ARGS,top_swap_restart) +seed=55 +crossings=200 +period=8 +mark_soon
# The window covers the 960 cycles in which the merger passes a burst, and the latency keeps the bursts within
# the store
top_xlt_write_load_ARGS := $(call E2E_ARGS,top_xlt_write_load) +seed=56 +crossings=400 +period=64 +window=24 \
                          +latency=100

# Stimulus of one seed in two builds: top_mixed in the shared build and in the build with every checker bound
TESTS += top_stim_match
top_stim_match_TOP := tb_stim_match
top_stim_match_FILES := dv/e2e/tb_stim_match.sv
top_stim_match_ARGS := +first=$(BUILD)/tests/top_mixed/stim.log +second=$(BUILD)/tests/top_mixed_sva/stim.log \
                       +first_result=$(BUILD)/results/top_mixed.result +second_result=$(BUILD)/results/top_mixed_sva.result
test-top_stim_match: test-top_mixed test-top_mixed_sva
# Accept-loss and slipped-link cases (dv/e2e/ak_e2e_limit_cases.svh)
LIMIT_TESTS := top_accepts_lost top_slipped_link top_slipped_pair
TESTS += $(LIMIT_TESTS)
$(foreach test,$(LIMIT_TESTS),$(eval $(test)_TOP := tb_ak_pdc))
$(foreach test,$(LIMIT_TESTS),$(eval $(test)_FILES := $(E2E_FILES)))
top_accepts_lost_ARGS := $(call E2E_ARGS,top_accepts_lost) +seed=61 +crossings=500
top_slipped_link_ARGS := $(call E2E_ARGS,top_slipped_link) +seed=62 +crossings=400 +period=64
top_slipped_pair_ARGS := $(call E2E_ARGS,top_slipped_pair) +seed=63 +crossings=400 +period=64

# Writer-lag wrap, WINDOW change and adopt-mode frame-end cases (dv/e2e/ak_e2e_window_cases.svh)
WINDOW_TESTS := top_lag_wrap top_lag_wrap_running top_lag_stall_long top_window_lower top_adopt_reject
TESTS += $(WINDOW_TESTS)
$(foreach test,$(WINDOW_TESTS),$(eval $(test)_TOP := tb_ak_pdc))
$(foreach test,$(WINDOW_TESTS),$(eval $(test)_FILES := $(E2E_FILES)))
top_lag_wrap_ARGS := $(call E2E_ARGS,top_lag_wrap) +seed=71 +crossings=4860 +period=8 +stall=4200
# The case ends the run 1,100 crossings after the return, and the crossings cover the stall, the longest wait
# for the return and that tail
top_lag_wrap_running_ARGS := $(call E2E_ARGS,top_lag_wrap_running) +seed=74 +crossings=51700 +period=8 +stall=4200
# A stall of 65,664 strobes leaves a lag of at least 65,600 crossings, since up to 64 closed crossings wait in the
# zone FIFOs. The strobe runs at period 64 from the release and at period 8 again in the tail, and the crossings
# cover the longest wait for the return at period 64.
top_lag_stall_long_ARGS := $(call E2E_ARGS,top_lag_stall_long) +seed=80 +crossings=157200 +period=8 +stall=65664 \
                           +catch_up_period=64 +tail_period=8
top_window_lower_ARGS := $(call E2E_ARGS,top_window_lower) +seed=72 +crossings=560 +period=16 +drops=8
top_window_lower_sva_ARGS := +test=top_window_lower +dir=$(BUILD)/tests/top_window_lower_sva +seed=72 \
                             +crossings=560 +period=16 +drops=8
top_adopt_reject_ARGS := $(call E2E_ARGS,top_adopt_reject) +seed=73 +crossings=140 +period=24 +window=4

# Zone stalls with every link sending clusters, with every unit checker bound. The stall starts at crossing 4 and
# lasts until the lag is surely past 2,600 or 4,300 crossings, past half and all of the crossing range. The
# crossings cover the longest wait for the return at period 64 and the tail at period 12.
STALL_TESTS := top_stall_traffic_sva top_stall_traffic_wrap_sva
TESTS += $(STALL_TESTS)
$(foreach test,$(STALL_TESTS),$(eval $(test)_TOP := tb_ak_pdc))
$(foreach test,$(STALL_TESTS),$(eval $(test)_FILES := $(E2E_SVA_FILES)))
STALL_ARGS = +test=$(2) +dir=$(BUILD)/tests/$(1) +period=8 +window=4 +latency=1000
top_stall_traffic_sva_ARGS := $(call STALL_ARGS,top_stall_traffic_sva,top_stall_traffic) +seed=82 +crossings=6700 \
                              +lag=2600
top_stall_traffic_wrap_sva_ARGS := $(call STALL_ARGS,top_stall_traffic_wrap_sva,top_stall_traffic_wrap) +seed=83 \
                                   +crossings=10700 +lag=4300

# A translator swap requested during a zone stall of 4,300 strobes from crossing 3, its first crossing ahead of the
# request and the stall then reaching past the crossing range, every link in fixed format and single mode
STALL_SWAP_TESTS := top_stall_swap
TESTS += $(STALL_SWAP_TESTS)
$(foreach test,$(STALL_SWAP_TESTS),$(eval $(test)_TOP := tb_ak_pdc))
$(foreach test,$(STALL_SWAP_TESTS),$(eval $(test)_FILES := $(E2E_FILES)))
top_stall_swap_ARGS := $(call STALL_ARGS,top_stall_swap,top_stall_swap) +seed=84 +crossings=10700 +stall_from=3 \
                       +stall=4300 +rewrite_from=303 +swap_at=885 +swap_first=985

# Resync end markers, strobe periods, chained resyncs and a restart behind an old tick of crossing 0
# (dv/e2e/ak_e2e_resync_cases.svh), one run of the period case per period
RESYNC_PERIODS := 8 9 10 11 12 64
RESYNC_TESTS := top_resync_markers $(foreach period,$(RESYNC_PERIODS),top_resync_periods_p$(period)) \
                top_resync_again top_resync_old_zero top_resync_zero_again top_resync_zero_wrap
TESTS += $(RESYNC_TESTS)
$(foreach test,$(RESYNC_TESTS),$(eval $(test)_TOP := tb_ak_pdc))
$(foreach test,$(RESYNC_TESTS),$(eval $(test)_FILES := $(E2E_FILES)))
top_resync_markers_ARGS := $(call E2E_ARGS,top_resync_markers) +seed=71 +crossings=650
top_resync_again_ARGS := $(call E2E_ARGS,top_resync_again) +seed=78 +crossings=300
top_resync_old_zero_ARGS := $(call E2E_ARGS,top_resync_old_zero) +seed=79 +crossings=4000 +period=8
# The restart cases behind a crossing 0 draw their strobe period and window from the seed
top_resync_zero_again_ARGS := $(call E2E_ARGS,top_resync_zero_again) +seed=80 +crossings=60
top_resync_zero_wrap_ARGS := $(call E2E_ARGS,top_resync_zero_wrap) +seed=81 +crossings=4130
RESYNC_PERIOD_ARGS = +test=top_resync_periods +dir=$(BUILD)/tests/top_resync_periods_p$(1) +crossings=220 +period=$(1)
top_resync_periods_p8_ARGS := $(call RESYNC_PERIOD_ARGS,8) +seed=72
top_resync_periods_p9_ARGS := $(call RESYNC_PERIOD_ARGS,9) +seed=73
top_resync_periods_p10_ARGS := $(call RESYNC_PERIOD_ARGS,10) +seed=74
top_resync_periods_p11_ARGS := $(call RESYNC_PERIOD_ARGS,11) +seed=75
top_resync_periods_p12_ARGS := $(call RESYNC_PERIOD_ARGS,12) +seed=76
top_resync_periods_p64_ARGS := $(call RESYNC_PERIOD_ARGS,64) +seed=77

# Checker cases with every unit checker bound (dv/e2e/ak_e2e_checker_cases.svh), each added to a base test
CHK_TESTS := top_chk_rx_disable_sva top_chk_scrub_lower_sva top_chk_starve_max_sva top_chk_starve_change_sva
TESTS += $(CHK_TESTS)
$(foreach test,$(CHK_TESTS),$(eval $(test)_TOP := tb_ak_pdc))
$(foreach test,$(CHK_TESTS),$(eval $(test)_FILES := $(E2E_SVA_FILES)))
CHK_ARGS = +test=$(2) +chk=$(3) +dir=$(BUILD)/tests/$(1)
top_chk_rx_disable_sva_ARGS := $(call CHK_ARGS,top_chk_rx_disable_sva,e2e_w1,rx_disable) +seed=71 +crossings=300 \
                               +period=64 +window=30 +latency=100 +load_scale=4
top_chk_scrub_lower_sva_ARGS := $(call CHK_ARGS,top_chk_scrub_lower_sva,e2e_one_link,scrub_lower) +seed=72 \
                                +crossings=600
top_chk_starve_max_sva_ARGS := $(call CHK_ARGS,top_chk_starve_max_sva,e2e_w1,starve_max) +seed=75 +crossings=1000 \
                               +period=64 +window=3 +latency=8 +load_scale=4.7
top_chk_starve_change_sva_ARGS := $(call CHK_ARGS,top_chk_starve_change_sva,e2e_w1,starve_change) +seed=74 \
                                  +crossings=1000 +period=64 +window=3 +latency=8 +load_scale=4.7

# Token floods from every link: frames left out so that later markers name e + 3, stops and resumes around
# WINDOW writes, and links slipped for good (dv/e2e/ak_e2e_flood_cases.svh)
FLOOD_TESTS := top_flood_gap top_flood_window top_flood_slipped
TESTS += $(FLOOD_TESTS)
$(foreach test,$(FLOOD_TESTS),$(eval $(test)_TOP := tb_ak_pdc))
$(foreach test,$(FLOOD_TESTS),$(eval $(test)_FILES := $(E2E_FILES)))
top_flood_gap_ARGS := $(call E2E_ARGS,top_flood_gap) +seed=91 +crossings=400
top_flood_window_ARGS := $(call E2E_ARGS,top_flood_window) +seed=92 +crossings=400 +period=16 +rounds=8
top_flood_slipped_ARGS := $(call E2E_ARGS,top_flood_slipped) +seed=93 +crossings=2500 +period=24

# Zone stall of 40 crossings under a slipped token flood, then the outputs ready for good
# (dv/e2e/ak_e2e_flood_cases.svh)
FLOOD_STALL_TESTS := top_flood_stall
TESTS += $(FLOOD_STALL_TESTS)
$(foreach test,$(FLOOD_STALL_TESTS),$(eval $(test)_TOP := tb_ak_pdc))
$(foreach test,$(FLOOD_STALL_TESTS),$(eval $(test)_FILES := $(E2E_FILES)))
top_flood_stall_ARGS := $(call E2E_ARGS,top_flood_stall) +seed=94 +crossings=480 +period=24 +stall_from=100 \
                        +stall=40

# Error log under a flood of tokens of closed crossings, every link 12 crossings late with its markers one crossing
# back (dv/e2e/ak_e2e_flood_cases.svh)
TESTS += top_flood_log
top_flood_log_TOP := tb_ak_pdc
top_flood_log_FILES := $(E2E_FILES)
top_flood_log_ARGS := $(call E2E_ARGS,top_flood_log) +seed=94 +crossings=500 +period=33 +lag=12 +slip_from=20

# A resync in a token flood from every link, then WINDOW lowered and raised twice in the new run
TESTS += top_flood_resync
top_flood_resync_TOP := tb_ak_pdc
top_flood_resync_FILES := $(E2E_FILES)
top_flood_resync_ARGS := $(call E2E_ARGS,top_flood_resync) +seed=94 +crossings=320 +lower_at=24 +lower_step=6 +record_mean=0.25
