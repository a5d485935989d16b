# Trigger unit: lint and elaboration tops
LINT_UNITS += ak_l1
ELAB_UNITS += ak_l1
