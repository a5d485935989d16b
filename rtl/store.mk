# Event store and zone reader: lint and elaboration tops
LINT_UNITS += ak_sto ak_zrd
ELAB_UNITS += ak_sto ak_zrd
