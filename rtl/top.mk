# Top level and monitor wrapper: lint and elaboration tops
LINT_UNITS += ak_pdc ak_mon
ELAB_UNITS += ak_pdc ak_mon
