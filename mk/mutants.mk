# MUTANTS
MUTANT_JOBS ?= $(JOBS)
MUTANT_ARGS ?=
MUTANT_RUN = MUTANT_VERILATOR=$(VERILATOR) $(PYTHON) dv/mutants/run.py $(MUTANT_ARGS)

# Each unit fragment adds unit:target:testbench variable:run list variable to
# UNIT_SUITES. The copies reuse the objects of these testbenches, so a mutant
# compiles only the generated files its fault changes. The fragments are read
# after this one, hence the second expansion.
MUTANT_TESTBENCHES = $(TB_LINK) $(foreach suite,$(UNIT_SUITES),$($(word 3,$(subst :, ,$(suite)))))

TEST_TARGETS += test-mutants

.PHONY: mutants test-mutants
.SECONDEXPANSION:

# Every row, with clean runs of the unit suites first
mutants: $$(MUTANT_TESTBENCHES)
	+$(MUTANT_RUN) --jobs $(MUTANT_JOBS)

# Every row recorded as killed, against its recorded run first. The rows take
# at most half of the jobs, so the link runs and unit tests keep the rest.
MUTANT_CI_JOBS ?= $(shell echo $$(( ($(JOBS) + 1) / 2 )))

test-mutants: $$(MUTANT_TESTBENCHES)
	+$(MUTANT_RUN) --jobs $(MUTANT_CI_JOBS) --ci
