# Ackee-PDC build, lint and test

SHELL       := /bin/bash
BUILD       ?= build
JOBS        ?= $(shell nproc)
# Test models count line, branch and cover-point hits (0 builds them plain)
COVERAGE    ?= 1
export COVERAGE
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


.SECONDEXPANSION:
.PHONY: all lint elab test coverage model clean check $(addprefix lint-,$(LINT_UNITS)) \
        $(addprefix elab-,$(ELAB_UNITS)) $(addprefix test-,$(TESTS))

all: lint elab test

lint: $(addprefix lint-,$(LINT_UNITS))

$(addprefix lint-,$(LINT_UNITS)): lint-%:
	@dv/scripts/lint_unit.sh $* rtl/$*.f

elab: $(addprefix elab-,$(ELAB_UNITS))

$(addprefix elab-,$(ELAB_UNITS)): elab-%:
	@dv/scripts/elab_unit.sh $* rtl/$*.f

# Tests that share a top and a file list share one build, a target of its own. Every key is hashed in
# one call, because a shell per test cost every make run over two processor seconds.
define newline


endef
KEY_SPECS := $(shell mktemp)
$(file >$(KEY_SPECS),$(foreach test,$(TESTS),$(test) $($(test)_TOP) $($(test)_FILES) $(COVERAGE)$(newline)))
TEST_KEYS := $(shell python3 dv/scripts/test_keys.py $(KEY_SPECS); rm -f $(KEY_SPECS))
ifneq ($(words $(TEST_KEYS)),$(words $(TESTS)))
$(error test keys: $(words $(TEST_KEYS)) hashed for $(words $(TESTS)) tests)
endif
$(foreach pair,$(TEST_KEYS),$(eval $(subst =,_KEY := ,$(pair))))
$(foreach test,$(TESTS),$(eval KEY_$($(test)_KEY)_TOP := $($(test)_TOP)))
$(foreach test,$(TESTS),$(eval KEY_$($(test)_KEY)_FILES := $($(test)_FILES)))

# Start the long top-level runs first, so they do not end the run alone
LONG_TESTS  := $(filter e2e_% top_%,$(TESTS))
TEST_ORDER  := $(LONG_TESTS) $(filter-out $(LONG_TESTS),$(TESTS))

test:
	@rm -f $(BUILD)/results/*.result
	@$(MAKE) -k --no-print-directory -j$(JOBS) $(addprefix test-,$(TEST_ORDER)); \
	dv/scripts/summary.sh $(BUILD)/results $(TESTS)

$(addprefix test-,$(TESTS)): test-%: build-model-%
	@dv/scripts/run_test.sh $* '$($*_TOP)' '$($*_FILES)' '$($*_ARGS)' '$($*_KEY)'

$(addprefix build-model-,$(TESTS)): build-model-%: $(BUILD)/objs/$$($$*_KEY).built

$(BUILD)/objs/%.built:
	@dv/scripts/build_model.sh $* '$(KEY_$*_TOP)' '$(KEY_$*_FILES)'

# Merge the coverage files of the last test run and check them against the target
coverage:
	@dv/scripts/coverage.sh $(BUILD) $(TESTS)

model:
	@dv/scripts/run_models.sh $(MODELS)

clean:
	rm -rf $(BUILD)

# Everything that CI runs
check:
	@dv/scripts/check.sh

print-%:
	@echo $($*)
