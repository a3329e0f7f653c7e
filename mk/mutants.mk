# MUTANTS
MUTANT_JOBS ?=
MUTANT_ARGS ?=
MUTANT_RUN = MUTANT_VERILATOR=$(VERILATOR) $(PYTHON) dv/mutants/run.py $(if $(MUTANT_JOBS),--jobs $(MUTANT_JOBS)) $(MUTANT_ARGS)

# Units whose own tests pass, so their killed rows run in CI. The qos and
# mgmt rows stay out because those units have no test of their own yet and
# are checked by make mutants through the top-level test alone. Rows that
# only the top-level test kills stay out too, since each would need its own
# build of the top-level testbench.
MUTANT_CI_UNITS := lane bond txfrm rxchk retry vcbuf

TEST_TARGETS += test-mutants

.PHONY: mutants test-mutants

# Every row against its unit's test and the top-level test
mutants:
	$(MUTANT_RUN)

# Killed rows of the units above, each against the run that killed it
test-mutants:
	$(MUTANT_RUN) --killed-only --own-tests --units "$(MUTANT_CI_UNITS)"
