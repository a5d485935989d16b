# Netlist checks, outside CI
# The flow writes 1_2_yosys.v, and 1_synth.v only where a flow version keeps one
netlist_of = $(firstword $(wildcard $(addprefix $(BUILD)/synth/results/asap7/$(1)/base/,1_synth.v 1_2_yosys.v)) \
               $(BUILD)/synth/results/asap7/$(1)/base/1_2_yosys.v)
NETLIST ?= $(call netlist_of,ak_pdc)
NETLIST_CSR ?= $(call netlist_of,ak_csr)

.PHONY: netlist netlist-csr

# ak_pdc: reference-model run in Verilator, reset from unknown state and TMR upsets in Icarus
netlist:
	@BUILD=$(BUILD) JOBS=$(JOBS) dv/netlist/run.sh ak_pdc '$(NETLIST)'

# ak_csr alone: reset from unknown state and TMR upsets in Icarus
netlist-csr:
	@BUILD=$(BUILD) dv/netlist/run.sh ak_csr '$(NETLIST_CSR)'
