# Formal proofs. Each task of each formal/<name>.sby is one proof, run in
# build/formal/<name>/<task>. `make formal` runs them all and fails on any
# result other than a pass, an undecided proof or a timeout included.

SBY ?= sby
FORMAL_JOBS ?= $(shell nproc)
FORMAL_OUT := $(ROOT)/build/formal
FORMAL_SBY := $(sort $(wildcard $(ROOT)/formal/*.sby))
FORMAL_NAMES := $(basename $(notdir $(FORMAL_SBY)))

formal_tasks = $(shell cd $(ROOT)/formal && $(SBY) --dumptasks $(1).sby)

define formal_rule
$(FORMAL_OUT)/$(1)/$(2)/result: $(if $(REUSE_RESULTS),,FORCE)
	@rm -rf $(FORMAL_OUT)/$(1)/$(2) && mkdir -p $(FORMAL_OUT)/$(1)
	@cd $(ROOT)/formal && $(SBY) -f -d $(FORMAL_OUT)/$(1)/$(2) $(1).sby $(2) > /dev/null 2>&1; \
	  echo $$$$? > $(FORMAL_OUT)/$(1)/$(2)/sby_exit
	@touch $$@
FORMAL_RESULTS += $(FORMAL_OUT)/$(1)/$(2)/result
endef

$(foreach n,$(FORMAL_NAMES),$(foreach t,$(call formal_tasks,$(n)),$(eval $(call formal_rule,$(n),$(t)))))

.PHONY: formal formal-runs $(addprefix formal-,$(FORMAL_NAMES))

formal:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j$(FORMAL_JOBS) formal-runs || true
	@$(PYTHON) $(ROOT)/formal/summary.py $(FORMAL_OUT) $(FORMAL_NAMES)

formal-runs: $(FORMAL_RESULTS)

# one proof file alone, for example make formal-async_fifo
$(addprefix formal-,$(FORMAL_NAMES)): formal-%:
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j$(FORMAL_JOBS) \
	  $(addprefix $(FORMAL_OUT)/$*/,$(addsuffix /result,$(call formal_tasks,$*))) || true
	@$(PYTHON) $(ROOT)/formal/summary.py $(FORMAL_OUT) $*
