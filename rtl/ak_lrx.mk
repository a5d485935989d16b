# Link receiver: lint and elaboration tops
LINT_UNITS += ak_lrx
ELAB_UNITS += ak_lrx
