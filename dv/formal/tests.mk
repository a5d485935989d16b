# SymbiYosys proofs, one .sby file each in dv/formal
FORMAL_PROOFS := store_own store_event store_late mrg_flow lrx_fifo mrg_oldest
FORMAL_PROOFS += l1_order l1_cover l1_bound l1_restart l1_restart_cover l1_lost
FORMAL_PROOFS += wr_free_own wr_window
FORMAL_JOBS   ?= 4

.PHONY: formal $(addprefix formal-,$(FORMAL_PROOFS))

formal:
	@mkdir -p $(BUILD)/formal
	@rm -f $(BUILD)/formal/*.result
	@$(MAKE) -k --no-print-directory -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_PROOFS)); \
	dv/formal/summary.sh $(BUILD)/formal $(FORMAL_PROOFS)

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@dv/formal/run_proof.sh $*
