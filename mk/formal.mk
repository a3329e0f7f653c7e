# FORMAL
# Not part of test. Each task has five minutes, and a task that does not finish fails.
FORMAL_BUILD ?= $(BUILD)/formal
FORMAL_TASKS ?= prove_ack prove_walk prove_pipe bmc cover

.PHONY: formal

formal:
	@mkdir -p $(FORMAL_BUILD)
	@status=0; \
	for task in $(FORMAL_TASKS); do \
	  rm -rf $(FORMAL_BUILD)/$$task; \
	  if timeout 300 sby -f -d $(FORMAL_BUILD)/$$task formal/ysl_retry.sby $$task > $(FORMAL_BUILD)/$$task.log 2>&1 \
	     && grep -q "DONE (PASS" $(FORMAL_BUILD)/$$task.log; then \
	    echo "PASS formal retry $$task"; \
	  else \
	    echo "FAIL formal retry $$task (see $(FORMAL_BUILD)/$$task.log)"; status=1; \
	  fi; \
	done; \
	exit $$status

# BONDING
# The two proofs of deskew order need more than five minutes, so the bonding
# tasks have fifteen each. A task that does not finish within it fails.
BOND_FORMAL_TASKS ?= prove_order prove_break bmc cover
BOND_FORMAL_LIMIT ?= 900

.PHONY: formal-bond

formal: formal-bond

formal-bond:
	@mkdir -p $(FORMAL_BUILD)
	@status=0; \
	for task in $(BOND_FORMAL_TASKS); do \
	  rm -rf $(FORMAL_BUILD)/bond_$$task; \
	  if timeout $(BOND_FORMAL_LIMIT) sby -f -d $(FORMAL_BUILD)/bond_$$task formal/ysl_bond.sby $$task \
	     > $(FORMAL_BUILD)/bond_$$task.log 2>&1 && grep -q "DONE (PASS" $(FORMAL_BUILD)/bond_$$task.log; then \
	    echo "PASS formal bond $$task"; \
	  else \
	    echo "FAIL formal bond $$task (see $(FORMAL_BUILD)/bond_$$task.log)"; status=1; \
	  fi; \
	done; \
	exit $$status
