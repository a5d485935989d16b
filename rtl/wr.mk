# Store writer: lint and elaboration tops
LINT_UNITS += ak_wr
ELAB_UNITS += ak_wr
