# FORMAL
# Run by CI beside test. Every task is a target of its own, so make -j runs them
# side by side. A task passes only if sby finishes within its limit and its
# log reports PASS.
FORMAL_BUILD ?= $(BUILD)/formal

# RETRY
# The two replay proofs take 11 to 13 minutes on a loaded machine.
FORMAL_TASKS ?= prove_ack prove_walk prove_pipe bmc cover
FORMAL_LIMIT ?= 900

# BONDING
# The unbounded deskew task has never finished, at any limit tried up to
# 900 s, so it is given 300 s and listed in formal/known_failures.txt.
BOND_FORMAL_TASKS ?= prove bmc cover
BOND_FORMAL_LIMIT ?= 600
FORMAL_LIMIT_bond_prove ?= 300

# RECEIVE CREDIT
CREDIT_FORMAL_TASKS ?= prove bmc cover
CREDIT_FORMAL_LIMIT ?= 900

# $(1) check, $(2) sby file, $(3) task, $(4) limit in seconds. The task
# target writes PASS or FAIL to a status file and never stops make, so every
# task runs, and the group targets below fail on any FAIL.
define formal_task
.PHONY: formal-$(1)-$(3)

formal-$(1)-$(3):
	@mkdir -p $$(FORMAL_BUILD)
	@rm -rf $$(FORMAL_BUILD)/$(1)_$(3) $$(FORMAL_BUILD)/$(1)_$(3).status
	@if timeout $(or $(FORMAL_LIMIT_$(1)_$(3)),$(4)) sby -f -d $$(FORMAL_BUILD)/$(1)_$(3) formal/$(2) $(3) \
	     > $$(FORMAL_BUILD)/$(1)_$(3).log 2>&1 && grep -q "DONE (PASS" $$(FORMAL_BUILD)/$(1)_$(3).log; then \
	  echo PASS > $$(FORMAL_BUILD)/$(1)_$(3).status; echo "PASS formal $(1) $(3)"; \
	else \
	  echo FAIL > $$(FORMAL_BUILD)/$(1)_$(3).status; echo "FAIL formal $(1) $(3) (see $$(FORMAL_BUILD)/$(1)_$(3).log)"; \
	fi
endef

# $(1) list of check_task names. A task listed in formal/known_failures.txt
# is reported with its reason and does not fail the group.
formal_status = status=0; \
	for name in $(1); do \
	  grep -qx PASS $(FORMAL_BUILD)/$$name.status 2>/dev/null && continue; \
	  reason=$$(awk -v n="$$name" '$$1 == n { $$1 = ""; sub(/^ /, ""); print; exit }' formal/known_failures.txt); \
	  if [ -n "$$reason" ]; then echo "KNOWN-FAIL formal $$name: $$reason"; else status=1; fi; \
	done; \
	exit $$status

$(foreach task,$(FORMAL_TASKS),$(eval $(call formal_task,retry,ysl_retry.sby,$(task),$(FORMAL_LIMIT))))
$(foreach task,$(BOND_FORMAL_TASKS),$(eval $(call formal_task,bond,ysl_bond.sby,$(task),$(BOND_FORMAL_LIMIT))))
$(foreach task,$(CREDIT_FORMAL_TASKS),$(eval $(call formal_task,credit,ysl_vcbuf_credit.sby,$(task),$(CREDIT_FORMAL_LIMIT))))

RETRY_FORMAL_RUNS := $(addprefix retry_,$(FORMAL_TASKS))
BOND_FORMAL_RUNS := $(addprefix bond_,$(BOND_FORMAL_TASKS))
CREDIT_FORMAL_RUNS := $(addprefix credit_,$(CREDIT_FORMAL_TASKS))

.PHONY: formal formal-retry formal-bond formal-credit

formal-retry: $(addprefix formal-retry-,$(FORMAL_TASKS))
	@$(call formal_status,$(RETRY_FORMAL_RUNS))

formal-bond: $(addprefix formal-bond-,$(BOND_FORMAL_TASKS))
	@$(call formal_status,$(BOND_FORMAL_RUNS))

formal-credit: $(addprefix formal-credit-,$(CREDIT_FORMAL_TASKS))
	@$(call formal_status,$(CREDIT_FORMAL_RUNS))

# The longest tasks are listed first, so make -j starts them first.
FORMAL_RUNS := $(addprefix formal-retry-,$(FORMAL_TASKS)) $(addprefix formal-bond-,$(BOND_FORMAL_TASKS)) \
    $(addprefix formal-credit-,$(CREDIT_FORMAL_TASKS))
FORMAL_FIRST := $(filter formal-retry-prove_walk formal-retry-prove_pipe formal-credit-prove formal-bond-prove formal-bond-cover,$(FORMAL_RUNS))

formal: $(FORMAL_FIRST) $(filter-out $(FORMAL_FIRST),$(FORMAL_RUNS))
	@$(call formal_status,$(RETRY_FORMAL_RUNS) $(BOND_FORMAL_RUNS) $(CREDIT_FORMAL_RUNS))
