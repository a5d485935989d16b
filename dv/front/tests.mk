# Front-end unit tests: parser, clusterizer, mask and the link chain
TESTS += front_prs front_clu front_mon_mask

front_prs_TOP   := tb_ak_prs
front_prs_FILES := -f rtl/ak_prs.f dv/sva/ak_pipe_reg_sva.sv dv/sva/ak_prs_sva.sv dv/front/tb_ak_prs.sv

front_clu_TOP   := tb_ak_clu
front_clu_FILES := -f rtl/ak_clu.f dv/sva/ak_pipe_reg_sva.sv dv/sva/ak_clu_sva.sv dv/front/tb_ak_clu.sv

front_mon_mask_TOP   := tb_ak_mon_mask
front_mon_mask_FILES := -f rtl/ak_mon_mask.f +incdir+rtl/front dv/sva/ak_mon_mask_sva.sv dv/front/tb_ak_mon_mask.sv
