# Synthesis on ASAP7 with the OpenROAD flow and netlist timing, outside CI.
# SYNTH_TOP names another unit with a file list rtl/<unit>.f.
SYNTH_TOP ?= ak_pdc

# Units laid out one by one by make pnr
PNR_UNITS := ak_zrd ak_com ak_mrg ak_xlt ak_sto ak_l1 ak_link ak_csr ak_wr ak_mon

.PHONY: synth pnr $(addprefix pnr-,$(PNR_UNITS))

synth:
	@BUILD=$(BUILD) syn/synth.sh $(SYNTH_TOP)

pnr:
	@fail=0; for unit in $(PNR_UNITS); do BUILD=$(BUILD) syn/pnr.sh $$unit || fail=1; done; exit $$fail

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@BUILD=$(BUILD) syn/pnr.sh $*
