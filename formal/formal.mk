# SymbiYosys proofs (make formal)

FORMAL_PROOFS := $(sort $(wildcard formal/*/*.sby))
FORMAL_BUILD := $(BUILD)/formal
FORMAL_TIMEOUT ?= 600

.PHONY: formal

# One proof, its result line kept whatever the outcome: $(1) name, $(2) .sby file
define formal_proof
$(FORMAL_BUILD)/$(1).result: FORCE
	@mkdir -p $(FORMAL_BUILD)
	@echo "formal: $(1) running"
	@start=$$$$(date +%s); \
	  ( cd $(dir $(2)) && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $(CURDIR)/$(FORMAL_BUILD)/$(1) $(notdir $(2)) ) \
	    > $(FORMAL_BUILD)/$(1).log 2>&1; \
	  status=$$$$?; seconds=$$$$(( $$$$(date +%s) - start )); \
	  result=$$$$(grep -o "DONE ([A-Z]*" $(FORMAL_BUILD)/$(1).log | tail -1 | cut -d'(' -f2); \
	  if [ $$$$status -eq 0 ] && [ "$$$$result" = "PASS" ]; then \
	    echo "PASS: formal_$(1) in $$$$seconds s" > $$@; \
	  else \
	    if [ $$$$status -eq 124 ]; then reason="timeout after $(FORMAL_TIMEOUT) s"; \
	    elif [ "$$$$result" = "FAIL" ]; then reason="counterexample"; \
	    elif [ "$$$$result" = "UNKNOWN" ]; then reason="undecided"; \
	    elif [ -n "$$$$result" ]; then reason="$$$$result"; \
	    else reason="did not run"; fi; \
	    first=$$$$(grep -m1 -o "failed assertion .*\|Unreached cover statement .*" $(FORMAL_BUILD)/$(1).log); \
	    echo "FAIL: formal_$(1) $$$$reason$$$${first:+, $$$$first} (see $(FORMAL_BUILD)/$(1).log)" > $$@; \
	  fi; \
	  cat $$@
endef

formal_name = $(notdir $(patsubst %/,%,$(dir $(1))))_$(basename $(notdir $(1)))
FORMAL_NAMES := $(foreach proof,$(FORMAL_PROOFS),$(call formal_name,$(proof)))
$(foreach proof,$(FORMAL_PROOFS),$(eval $(call formal_proof,$(call formal_name,$(proof)),$(proof))))

.PHONY: FORCE
FORCE:

# Run every proof in parallel, then fail if any did not pass
formal:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/*.result
	@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(FORMAL_NAMES))); true
	@for name in $(FORMAL_NAMES); do \
	  cat $(FORMAL_BUILD)/$$name.result 2>/dev/null || echo "FAIL: formal_$$name left no result"; \
	done > $(FORMAL_BUILD)/formal.log
	@bash dv/summary.sh $(FORMAL_BUILD)/formal.log dv/known_failures.txt
