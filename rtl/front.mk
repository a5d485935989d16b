# Front end (ak_prs, ak_clu, the link module ak_link) and the noisy-pixel mask (ak_mon_mask)
AK_FRONT_UNITS := ak_prs ak_clu ak_link ak_mon_mask
LINT_UNITS += $(AK_FRONT_UNITS)
ELAB_UNITS += $(AK_FRONT_UNITS)
