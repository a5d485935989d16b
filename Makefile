# Ackee-PDC build, lint and test

SHELL       := /bin/bash
BUILD       ?= build
JOBS        ?= $(shell nproc)
export TMPDIR := /tmp

# Shipped file lists and their tops, one pair per unit
LINT_UNITS  :=
# Elaboration tops checked by Yosys
ELAB_UNITS  :=
# Tests: each fragment appends names and sets NAME_TOP, NAME_FILES, NAME_ARGS
TESTS       :=
# Murphi models run by make model
MODELS      :=
# Extra elaboration checks (make targets)
ELAB_EXTRA  :=

include $(sort $(wildcard rtl/*.mk))
include $(sort $(wildcard dv/*/tests.mk))
include $(sort $(wildcard dv/*/models.mk))


.PHONY: all lint elab test model clean check $(addprefix lint-,$(LINT_UNITS)) \
        $(addprefix elab-,$(ELAB_UNITS)) $(addprefix test-,$(TESTS))

all: lint elab test

lint: $(addprefix lint-,$(LINT_UNITS))

$(addprefix lint-,$(LINT_UNITS)): lint-%:
	@dv/scripts/lint_unit.sh $* rtl/$*.f

elab: $(addprefix elab-,$(ELAB_UNITS))

$(addprefix elab-,$(ELAB_UNITS)): elab-%:
	@dv/scripts/elab_unit.sh $* rtl/$*.f

test:
	@rm -f $(BUILD)/results/*.result
	@$(MAKE) -k --no-print-directory -j$(JOBS) $(addprefix test-,$(TESTS)); \
	dv/scripts/summary.sh $(BUILD)/results $(TESTS)

$(addprefix test-,$(TESTS)): test-%:
	@dv/scripts/run_test.sh $* '$($*_TOP)' '$($*_FILES)' '$($*_ARGS)'

model:
	@dv/scripts/run_models.sh $(MODELS)

clean:
	rm -rf $(BUILD)

# Everything that CI runs
check:
	@dv/scripts/check.sh

print-%:
	@echo $($*)
