# Control unit and hit map: lint and elaboration tops
LINT_UNITS += ak_csr ak_mon_hmap
ELAB_UNITS += ak_csr ak_mon_hmap
