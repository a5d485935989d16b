# Merger (rtl/mrg/, list rtl/ak_mrg.f)
LINT_UNITS += ak_mrg
ELAB_UNITS += ak_mrg
