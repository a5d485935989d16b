# Translator and centroid units (rtl/mid/): lint and elaboration tops
LINT_UNITS += ak_xlt ak_com
ELAB_UNITS += ak_xlt ak_com
