# Top-level tests: make fragment included by the Makefile

BUILD ?= build
VERILATOR ?= verilator
JOBS ?= $(shell nproc)
REDUCED_PARAMS ?= -GNUM_QUEUES=4 -GRB_SLOTS=64 -GNUM_TAGS=16 -GACC_VECTORS=64 -GCSR_CHUNKS=16

TOP_DIR := $(BUILD)/top
TOP_SOURCES := dv/top/tests.cpp dv/top/random.cpp dv/top/gaps.cpp dv/top/util_sweep.cpp dv/top/harness.cpp \
  dv/top/axi_slave.cpp dv/model/hgm_model.cpp
TOP_HEADERS := $(wildcard dv/top/*.h) dv/model/hgm_model.h sw/hgm_regs.h
TOP_RTL := $(wildcard rtl/*.sv rtl/*/*.sv rtl/*.f)
TOP_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+7

# Functional tests on the full build, in priority order
TOP_FULL_TESTS := fp32_single registers empty_row empty_job fp32_random align_4k index_fault special_values \
  err_gather err_desc err_csr err_write abort_outstanding two_job_faults formats many_queues \
  chip_reset quiesce queue_reset ring_wrap cap_writes random_s1 random_s2 random_s3 write_stall \
  write_fault_isolation quiesce_abort cap_mix reset_storm
# Tests also run on the reduced build, named with a reduced_ prefix
TOP_REDUCED_TESTS := fp32_random abort_outstanding formats many_queues cap_writes random_s1 random_s2 random_s3 \
  random_s9 write_stall write_fault_isolation quiesce_abort cap_mix reset_storm index_wrap
TOP_TARGET_TESTS := target1_util target2_fair target3_isolation target4_latency util_sweep
TOP_TESTS := $(TOP_FULL_TESTS) $(addprefix reduced_,$(TOP_REDUCED_TESTS)) $(TOP_TARGET_TESTS)

.PHONY: top-tests top-build top-selftest $(addprefix top-,$(TOP_TESTS))

# Verilator build of one configuration: $(1) name, $(2) parameters, $(3) C++ defines
define top_build
$(TOP_DIR)/$(1)/Vhgm_top: $(TOP_SOURCES) $(TOP_HEADERS) $(TOP_RTL) dv/top/top.mk
	@mkdir -p $(TOP_DIR)/$(1)
	@echo "top: building the $(1) configuration"
	@$(VERILATOR) --cc --exe --build --assert -Wno-fatal -Wno-lint -Wno-style -j $(JOBS) \
	  --x-assign unique --x-initial unique --top-module hgm_top $(2) \
	  -f rtl/hgm_top.f $(if $(wildcard rtl/hgm_chk.f),-f rtl/hgm_chk.f) \
	  -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/top -I$(CURDIR)/sw $(3)" \
	  -Mdir $(TOP_DIR)/$(1)/obj -o ../Vhgm_top $(TOP_SOURCES) > $(TOP_DIR)/$(1)/build.log 2>&1 \
	  || { tail -30 $(TOP_DIR)/$(1)/build.log; echo "FAIL: top-build-$(1) (see $(TOP_DIR)/$(1)/build.log)"; exit 1; }
endef

$(eval $(call top_build,full,,))
$(eval $(call top_build,reduced,$(REDUCED_PARAMS),-DHGM_REDUCED_BUILD))

top-build: $(TOP_DIR)/full/Vhgm_top $(TOP_DIR)/reduced/Vhgm_top

# Plain C++ self-tests of the model and the memory model
$(TOP_DIR)/selftest/test_model: dv/model/test_model.cpp dv/model/hgm_model.cpp dv/model/hgm_model.h
	@mkdir -p $(@D)
	@g++ -std=c++17 -O2 -o $@ dv/model/test_model.cpp dv/model/hgm_model.cpp

$(TOP_DIR)/selftest/test_axi_memory: dv/top/test_axi_memory.cpp dv/top/axi_slave.cpp $(TOP_HEADERS)
	@mkdir -p $(@D)
	@g++ -std=c++17 -O2 -Idv/model -Idv/top -o $@ dv/top/test_axi_memory.cpp dv/top/axi_slave.cpp

top-selftest: $(TOP_DIR)/selftest/test_model $(TOP_DIR)/selftest/test_axi_memory
	@$(TOP_DIR)/selftest/test_model
	@$(TOP_DIR)/selftest/test_axi_memory

# One test with its progress shown: top-NAME
top_binary = $(if $(filter reduced_%,$(1)),$(TOP_DIR)/reduced/Vhgm_top,$(TOP_DIR)/full/Vhgm_top)
top_name = $(patsubst reduced_%,%,$(1))

$(addprefix top-,$(TOP_TESTS)): top-%: top-build
	@set -o pipefail; $(call top_binary,$*) $(call top_name,$*) $(TOP_RUN_ARGS) 2>&1 | tee $(TOP_DIR)/$*.log; \
	  status=$$?; grep -qE '^(PASS|FAIL): ' $(TOP_DIR)/$*.log || echo "FAIL: $* no result line (exit status $$status)"; \
	  exit $$status

# Every test, in parallel, printing the result and measured-figure lines
top-tests: top-build top-selftest
	@printf '%s\n' $(TOP_TESTS) | xargs -P $(JOBS) -I{} bash -c '\
	  name={}; case $$name in reduced_*) bin=$(TOP_DIR)/reduced/Vhgm_top; test=$${name#reduced_};; \
	  *) bin=$(TOP_DIR)/full/Vhgm_top; test=$$name;; esac; \
	  $$bin $$test $(TOP_RUN_ARGS) > $(TOP_DIR)/$$name.log 2>&1; status=$$?; \
	  grep -E "target [0-9]:|abort time" $(TOP_DIR)/$$name.log | sed "s/^/  /"; \
	  grep -E "^(PASS|FAIL): " $(TOP_DIR)/$$name.log || echo "FAIL: $$name no result line (exit status $$status)"; \
	  exit $$status' || { echo "top-tests: some tests failed, logs in $(TOP_DIR)"; exit 1; }
