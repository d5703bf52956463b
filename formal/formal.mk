# SymbiYosys proofs (make formal)

FORMAL_PROOFS := $(sort $(wildcard formal/*/*.sby))
FORMAL_BUILD := $(BUILD)/formal
FORMAL_TIMEOUT ?= 600

.PHONY: formal

# Run every proof, report each one, then fail if any did not pass
formal:
	@mkdir -p $(FORMAL_BUILD)
	@failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  dir=$$(dirname $$proof); \
	  name=$$(basename $$(dirname $$proof))_$$(basename $$proof .sby); \
	  work=$(CURDIR)/$(FORMAL_BUILD)/$$name; \
	  echo "formal: $$name running"; \
	  start=$$(date +%s); \
	  ( cd $$dir && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) sby -f -d $$work $$(basename $$proof) ) \
	    > $(FORMAL_BUILD)/$$name.log 2>&1; \
	  status=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  result=$$(grep -o "DONE ([A-Z]*" $(FORMAL_BUILD)/$$name.log | tail -1 | cut -d'(' -f2); \
	  echo "formal: $$name finished in $$seconds s"; \
	  if [ $$status -eq 0 ] && [ "$$result" = "PASS" ]; then \
	    echo "PASS: formal_$$name"; \
	  else \
	    if [ $$status -eq 124 ]; then reason="timeout after $(FORMAL_TIMEOUT) s"; \
	    elif [ "$$result" = "FAIL" ]; then reason="counterexample"; \
	    elif [ "$$result" = "UNKNOWN" ]; then reason="undecided"; \
	    elif [ -n "$$result" ]; then reason="$$result"; \
	    else reason="did not run"; fi; \
	    first=$$(grep -m1 -o "failed assertion .*\|Unreached cover statement .*" $(FORMAL_BUILD)/$$name.log); \
	    echo "FAIL: formal_$$name $$reason$${first:+, $$first} (see $(FORMAL_BUILD)/$$name.log)"; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed
