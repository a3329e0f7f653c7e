# FORMAL
# Not part of test. Every task is a target of its own, so make -j runs them
# side by side. A task passes only if sby finishes within its limit and its
# log reports PASS.
FORMAL_BUILD ?= $(BUILD)/formal

# RETRY
FORMAL_TASKS ?= bmc cover prove
FORMAL_LIMIT ?= 300

# BONDING
BOND_FORMAL_TASKS ?= prove bmc cover
BOND_FORMAL_LIMIT ?= 480

# RECEIVE CREDIT
CREDIT_FORMAL_TASKS ?= prove bmc cover
CREDIT_FORMAL_LIMIT ?= 480

# $(1) unit, $(2) sby file, $(3) task, $(4) limit in seconds
define formal_task
.PHONY: formal-$(1)-$(3)

formal-$(1)-$(3):
	@mkdir -p $$(FORMAL_BUILD)
	@rm -rf $$(FORMAL_BUILD)/$(1)_$(3)
	@if timeout $(4) sby -f -d $$(FORMAL_BUILD)/$(1)_$(3) formal/$(2) $(3) \
	     > $$(FORMAL_BUILD)/$(1)_$(3).log 2>&1 && grep -q "DONE (PASS" $$(FORMAL_BUILD)/$(1)_$(3).log; then \
	  echo "PASS formal $(1) $(3)"; \
	else \
	  echo "FAIL formal $(1) $(3) (see $$(FORMAL_BUILD)/$(1)_$(3).log)"; exit 1; \
	fi
endef

$(foreach task,$(FORMAL_TASKS),$(eval $(call formal_task,retry,ysl_retry.sby,$(task),$(FORMAL_LIMIT))))
$(foreach task,$(BOND_FORMAL_TASKS),$(eval $(call formal_task,bond,ysl_bond.sby,$(task),$(BOND_FORMAL_LIMIT))))
$(foreach task,$(CREDIT_FORMAL_TASKS),$(eval $(call formal_task,credit,ysl_vcbuf_credit.sby,$(task),$(CREDIT_FORMAL_LIMIT))))

.PHONY: formal formal-retry formal-bond formal-credit

formal-retry: $(addprefix formal-retry-,$(FORMAL_TASKS))
formal-bond: $(addprefix formal-bond-,$(BOND_FORMAL_TASKS))
formal-credit: $(addprefix formal-credit-,$(CREDIT_FORMAL_TASKS))
formal: formal-retry formal-bond formal-credit
