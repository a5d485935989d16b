# SymbiYosys proofs, one .sby file each in dv/formal
FORMAL_PROOFS := lrx_fifo
FORMAL_JOBS   ?= 4

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

formal:
	@mkdir -p $(BUILD)/formal
	@rm -f $(BUILD)/formal/*.result
	@$(MAKE) -k --no-print-directory -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_PROOFS)); \
	dv/formal/summary.sh $(BUILD)/formal $(FORMAL_PROOFS)

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@dv/formal/run_proof.sh $*
