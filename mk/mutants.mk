# MUTANTS
MUTANT_JOBS ?= $(JOBS)
MUTANT_ARGS ?=
MUTANT_RUN = MUTANT_VERILATOR=$(VERILATOR) $(PYTHON) dv/mutants/run.py $(MUTANT_ARGS)

# Each unit fragment adds unit:target:testbench variable:run list variable to
# UNIT_SUITES. Units whose own test is in UNIT_SUITES, so their killed rows run in CI.
# Rows that only the top-level test kills stay out, since each would need its
# own build of the top-level testbench.
MUTANT_CI_UNITS ?= $(foreach suite,$(UNIT_SUITES),$(firstword $(subst :, ,$(suite))))

TEST_TARGETS += test-mutants

.PHONY: mutants test-mutants

# Every row against its unit's test and the top-level test, the recorded run first
mutants:
	+$(MUTANT_RUN) --jobs $(MUTANT_JOBS)

# Killed rows of the units above, the recorded run first and the others only
# when it does not kill. The rows take at most half of the jobs, so the link
# runs and unit tests keep the rest.
MUTANT_CI_JOBS ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))

test-mutants:
	+$(MUTANT_RUN) --jobs $(MUTANT_CI_JOBS) --killed-only --own-tests --units "$(MUTANT_CI_UNITS)"
