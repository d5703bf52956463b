# Hingham-SpMM build and test

SHELL := /bin/bash
BUILD ?= build
VERILATOR ?= verilator
JOBS ?= $(shell nproc)
export TMPDIR ?= /tmp

REDUCED_PARAMS := -GNUM_QUEUES=4 -GRB_SLOTS=64 -GNUM_TAGS=16 -GACC_VECTORS=64 -GCSR_CHUNKS=16
UNIT_TESTS := $(sort $(notdir $(patsubst %/tb.f,%,$(wildcard dv/unit/*/tb.f))))

.PHONY: all lint lint-verilator lint-slang test elab model unit-tests test-log
.PHONY: $(addprefix unit-,$(UNIT_TESTS))

all: lint test elab

# Lint both builds with Verilator and slang
lint: lint-verilator lint-slang

lint-verilator:
	@echo "lint: verilator full build"
	@$(VERILATOR) --lint-only -Wall -f rtl/hgm_top.f -f rtl/hgm_chk.f --top-module hgm_top
	@echo "lint: verilator reduced build"
	@$(VERILATOR) --lint-only -Wall -f rtl/hgm_top.f -f rtl/hgm_chk.f --top-module hgm_top $(REDUCED_PARAMS)
	@echo "lint: verilator clean"

lint-slang:
	@echo "lint: slang full build"
	@slang -q --top hgm_top -f rtl/hgm_top.f -f rtl/hgm_chk.f
	@echo "lint: slang reduced build"
	@slang -q --top hgm_top -f rtl/hgm_top.f -f rtl/hgm_chk.f $(REDUCED_PARAMS)
	@echo "lint: slang clean"

# Elaborate in Yosys and reject latches, loops, undriven and multiply driven nets
elab:
	@mkdir -p $(BUILD)/elab
	@bash syn/elab.sh full $(BUILD)/elab
	@bash syn/elab.sh reduced $(BUILD)/elab

# Unit testbenches: dv/unit/NAME/tb.f, optional gen.py
$(addprefix unit-,$(UNIT_TESTS)): unit-%:
	@mkdir -p $(BUILD)/unit/$*
	@if [ -f dv/unit/$*/gen.py ]; then python3 dv/unit/$*/gen.py $(BUILD)/unit/$* || { echo "FAIL: $* (vector generation)"; exit 1; }; fi
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  -j $(JOBS) -O2 -CFLAGS -O1 --x-assign unique --x-initial unique \
	  -Mdir $(BUILD)/unit/$*/obj -o sim -f dv/unit/$*/tb.f > $(BUILD)/unit/$*/build.log 2>&1 \
	  || { tail -30 $(BUILD)/unit/$*/build.log; echo "FAIL: $* (build)"; exit 1; }
	@$(BUILD)/unit/$*/obj/sim +verilator+rand+reset+2 +verilator+seed+1 +build_dir=$(BUILD)/unit/$* \
	  || { echo "FAIL: $* (exit status)"; exit 1; }

unit-tests: $(addprefix unit-,$(UNIT_TESTS))

-include dv/top/top.mk
-include dv/ref/ref.mk
-include dv/murphi/model.mk
-include formal/formal.mk

# Every self-checking test, then one summary line. A target that fails without a
# result line of its own is counted as a failure under its own name.
TEST_TARGETS := $(addprefix unit-,$(UNIT_TESTS)) $(if $(TOP_TESTS),top-tests) \
  $(if $(wildcard dv/ref/ref.mk),cross-check) $(if $(wildcard formal/formal.mk),formal) mutants

test:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/test.log
	@for target in $(TEST_TARGETS); do \
	  echo "test: $$target"; \
	  $(MAKE) --no-print-directory $$target > $(BUILD)/test_$$target.log 2>&1; \
	  status=$$?; \
	  cat $(BUILD)/test_$$target.log | tee -a $(BUILD)/test.log | grep -E "^(PASS|FAIL): |^mutants: |target [0-9]:|abort time"; \
	  if [ $$status -ne 0 ] && ! grep -q "^FAIL: " $(BUILD)/test_$$target.log; then \
	    echo "FAIL: $$target (exit status $$status without a result line)" | tee -a $(BUILD)/test.log; \
	  fi; \
	done
	@bash dv/summary.sh $(BUILD)/test.log dv/known_failures.txt

# Full-size synthesis and timing, and the reduced-build layout (outside CI)
FLOW_MAKE = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(CURDIR)/$(BUILD)/flow_$(1) HGM_BUILD=$(1) NUM_CORES=$(JOBS)

.PHONY: synth pnr
synth:
	$(call FLOW_MAKE,full) synth
	bash syn/report_timing.sh $(BUILD)/flow_full full

pnr:
	bash syn/pnr.sh $(CURDIR)/$(BUILD)/pnr $(JOBS)

# Gate-level reset check of the full-size netlist from make synth
.PHONY: gls
gls:
	bash dv/gls/run.sh $(BUILD)/flow_full/results/asap7/hgm_full/base/1_2_yosys.v $(BUILD)/gls

# Planted-fault table against the unit tests
.PHONY: mutants
mutants:
	@bash dv/mutants/run.sh
