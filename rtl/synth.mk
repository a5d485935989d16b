# Synthesis on ASAP7 with the OpenROAD flow and netlist timing, outside CI.
# SYNTH_TOP names another unit with a file list rtl/<unit>.f.
SYNTH_TOP ?= ak_pdc
# SYNTH_PARAMS sets parameters of the top, for example "PAGES 1024 LEVELS 15"
SYNTH_PARAMS ?=

# Units laid out one by one by make pnr
PNR_UNITS := ak_link ak_sto ak_mrg ak_zrd ak_com ak_xlt ak_csr ak_mon ak_l1 ak_wr

.PHONY: synth pnr $(addprefix pnr-,$(PNR_UNITS))

synth:
	@BUILD=$(BUILD) SYNTH_PARAMS='$(SYNTH_PARAMS)' syn/synth.sh $(SYNTH_TOP)

pnr:
	@fail=0; for unit in $(PNR_UNITS); do BUILD=$(BUILD) syn/pnr.sh $$unit || fail=1; done; exit $$fail

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@BUILD=$(BUILD) syn/pnr.sh $*
