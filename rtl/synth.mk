# Synthesis on ASAP7 with the OpenROAD flow and netlist timing, outside CI.
# SYNTH_TOP names another unit with a file list rtl/<unit>.f.
SYNTH_TOP ?= ak_pdc

.PHONY: synth

synth:
	@BUILD=$(BUILD) syn/synth.sh $(SYNTH_TOP)
