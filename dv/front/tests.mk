# Front-end unit tests: parser, clusterizer, mask and the link chain
TESTS += front_prs front_clu front_mon_mask

front_prs_TOP   := tb_ak_prs
front_prs_FILES := -f rtl/ak_prs.f dv/sva/ak_pipe_reg_sva.sv dv/sva/ak_prs_sva.sv dv/tb/ak_tb_pkg.sv dv/front/tb_ak_prs.sv

# A link far behind that loses a long run of frames
TESTS += front_prs_backlog
front_prs_backlog_TOP   := tb_ak_prs
front_prs_backlog_FILES := $(front_prs_FILES)
front_prs_backlog_ARGS  := +backlog

# Frames that wait more than 255 crossings, and losses of more than 2,047 frames
TESTS += front_prs_long_wait front_prs_long_loss
front_prs_long_wait_TOP   := tb_ak_prs
front_prs_long_wait_FILES := $(front_prs_FILES)
front_prs_long_wait_ARGS  := +long_wait
front_prs_long_loss_TOP   := tb_ak_prs
front_prs_long_loss_FILES := $(front_prs_FILES)
front_prs_long_loss_ARGS  := +long_loss

front_clu_TOP   := tb_ak_clu
front_clu_FILES := -f rtl/ak_clu.f dv/sva/ak_pipe_reg_sva.sv dv/sva/ak_clu_sva.sv dv/tb/ak_tb_pkg.sv dv/front/tb_ak_clu.sv

# Mask reads of the unit test counted from the stimulus by the reference rule
TESTS += front_clu_reads
front_clu_reads_TOP   := tb_ak_clu
front_clu_reads_FILES := $(front_clu_FILES)
front_clu_reads_ARGS  := +reads

front_mon_mask_TOP   := tb_ak_mon_mask
front_mon_mask_FILES := -f rtl/ak_mon_mask.f +incdir+rtl/front dv/sva/ak_mon_mask_sva.sv dv/tb/ak_tb_pkg.sv dv/front/tb_ak_mon_mask.sv

# Sixteen clusterizers on the mask at the target load, at period 12 and 8
TESTS += front_clu_load front_clu_load_p8

front_clu_load_TOP   := tb_ak_clu_load
front_clu_load_FILES := -f rtl/ak_clu.f rtl/mon/ak_mon_mask.v dv/sva/ak_pipe_reg_sva.sv dv/sva/ak_clu_sva.sv \
                        dv/sva/ak_mon_mask_sva.sv dv/tb/ak_tb_pkg.sv dv/front/tb_ak_clu_load.sv
front_clu_load_p8_TOP   := tb_ak_clu_load
front_clu_load_p8_FILES := $(front_clu_load_FILES)
front_clu_load_p8_ARGS  := +period=8

# Mask reads of every link at the target load, counted from the stimulus by the reference rule
TESTS += front_clu_load_reads
front_clu_load_reads_TOP   := tb_ak_clu_load
front_clu_load_reads_FILES := $(front_clu_load_FILES)
front_clu_load_reads_ARGS  := +reads

# No combinational path through the mask lookup port of ak_clu, ak_link or ak_mon
.PHONY: front-port-paths
ELAB_EXTRA += front-port-paths

front-port-paths:
	@dv/front/port_paths.sh
