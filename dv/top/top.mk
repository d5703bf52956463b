# Top-level tests: make fragment included by the Makefile

BUILD ?= build
VERILATOR ?= verilator
JOBS ?= $(shell nproc)
REDUCED_PARAMS ?= -GNUM_QUEUES=4 -GRB_SLOTS=64 -GNUM_TAGS=16 -GACC_VECTORS=64 -GCSR_CHUNKS=16

TOP_DIR := $(BUILD)/top$(SIM_SUFFIX)
TOP_SOURCES := dv/top/tests.cpp dv/top/random.cpp dv/top/gaps.cpp dv/top/util_sweep.cpp dv/top/corners.cpp dv/top/harness.cpp \
  dv/top/fault_count.cpp dv/top/reset_traffic.cpp dv/top/short_rows.cpp dv/top/id_reuse.cpp dv/top/axi_slave.cpp \
  dv/model/hgm_model.cpp
TOP_SOURCES += dv/top/races.cpp dv/top/races2.cpp dv/top/races4.cpp dv/top/weight_cuts.cpp
TOP_HEADERS := $(wildcard dv/top/*.h) dv/model/hgm_model.h sw/hgm_regs.h
TOP_RTL := $(wildcard rtl/*.sv rtl/*/*.sv rtl/*.f)
TOP_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+7

# Functional tests on the full build, in priority order
TOP_FULL_TESTS := fp32_single registers empty_row empty_job fp32_random align_4k index_fault special_values \
  err_gather err_desc err_csr err_write abort_outstanding two_job_faults formats many_queues \
  chip_reset quiesce queue_reset ring_wrap cap_writes random_s1 random_s2 random_s3 write_stall \
  write_fault_isolation quiesce_abort cap_mix reset_storm desc_checks desc_limits older_fault older_gather_fault \
  reset_abort weight_zero three_slices stray_ids stall_bursts register_stalls register_overlap \
  register_held_b random_stall_s4 random_stall_s5 random_stall_s6 fault_count reset_traffic bf16_short_rows \
  held_ar_abort decerr_reuse repeat_faults
TOP_FULL_TESTS += race_doorbell_wrap race_output_overlap race_cap_grant race_reset_record race_fault_write \
  race_quiesce_abort race_reset_ports race_register_pairs race_several_faults race_disable_fetch \
  race_reset_end race_quiesce_fetch race_weight_acc race_weight_chunks race_reset_fault race_cap_dispatch \
  race_cap_chunks_held
# Tests also run on the reduced build, named with a reduced_ prefix
TOP_REDUCED_TESTS := fp32_random abort_outstanding formats many_queues cap_writes random_s1 random_s2 random_s3 \
  random_s9 write_stall write_fault_isolation quiesce_abort cap_mix reset_storm index_wrap older_fault weight_zero \
  three_slices stray_ids stall_bursts register_stalls register_overlap random_stall_s10 held_ar_abort decerr_reuse \
  repeat_faults
TOP_REDUCED_TESTS += race_doorbell_wrap race_output_overlap race_reset_end race_quiesce_fetch race_weight_acc \
  race_weight_chunks race_reset_fault race_cap_dispatch race_cap_chunks_held
TOP_SOURCES += dv/top/races3.cpp
TOP_FULL_TESTS += race_int_enable_fault race_cap_acc
TOP_REDUCED_TESTS += race_int_enable_fault race_cap_acc
# Chunk cap and accumulator block races, two seeds of each seeded test
TOP_SOURCES += dv/top/races_chunks.cpp
TOP_CHUNK_TESTS := race_cap_chunks_walker race_cap_chunks_walker_s1 race_cap_chunks_walker_s2 \
  race_cap_chunks_held_s1 race_cap_chunks_held_s2 race_cap_chunks_floor race_slice_chunks_s1 race_slice_chunks_s2
TOP_FULL_TESTS += $(TOP_CHUNK_TESTS)
TOP_REDUCED_TESTS += $(TOP_CHUNK_TESTS)
TOP_SOURCES += dv/top/stream_stress.cpp
TOP_FULL_TESTS += stream_lag stream_lag_faults stream_lag_reset stream_short_churn
TOP_REDUCED_TESTS += stream_lag stream_lag_faults stream_lag_reset stream_short_churn
TOP_SOURCES += dv/top/trace_weights.cpp dv/top/trace_strap.cpp dv/top/trace_dims.cpp
TOP_FULL_TESTS += trace_weight_latency trace_weighted_shares trace_instance_strap trace_dim_limits
TOP_REDUCED_TESTS += trace_weight_latency trace_weighted_shares trace_instance_strap trace_dim_limits
# Accumulator shares, read from the arbiter through a bound probe
TOP_SOURCES += dv/top/acc_shares.cpp
TOP_PROBES := dv/top/hgm_acc_probe.sv
TOP_FULL_TESTS += acc_weighted_shares acc_beat_shares
TOP_REDUCED_TESTS += acc_weighted_shares acc_beat_shares
# Accumulator waiters and shares, read from the arbiter through a bound probe
TOP_SOURCES += dv/top/acc_waiters.cpp
TOP_PROBES += dv/top/hgm_waiter_probe.sv
TOP_FULL_TESTS += acc_equal_shares
TOP_REDUCED_TESTS += acc_passed_over acc_claim_bound
# Pause, long-row share and reset-end races, with their own arbiter probe
TOP_SOURCES += dv/top/races_pause.cpp
TOP_PROBES += dv/top/hgm_pause_probe.sv
TOP_FULL_TESTS += race_disable_waiters race_long_row_share race_reset_done_access
TOP_REDUCED_TESTS += race_disable_waiters race_long_row_share race_reset_done_access
# Second faults of one queue, and queue control against descriptor reads and queue resets
TOP_SOURCES += dv/top/races_faults.cpp
TOP_FAULT_TESTS := race_second_fault_pairs race_second_fault_sweep race_disable_desc_read race_quiesce_desc_read \
  race_reset_doorbell race_reset_enable
TOP_FULL_TESTS += $(TOP_FAULT_TESTS)
TOP_REDUCED_TESTS += $(TOP_FAULT_TESTS)
# Beat shares of embedding bags, and the slot limit read from the arbiter through a bound probe
TOP_SOURCES += dv/top/share_bags.cpp
TOP_PROBES += dv/top/hgm_slot_probe.sv
TOP_FULL_TESTS += weighted_shares_bags target2_short_bags target2_short_bags_fp32 weighted_short_bags
TOP_REDUCED_TESTS += weighted_shares_bags weighted_short_bags
# Target 2's short bags at weights 1 to 4, and return-buffer slots shared by weight
TOP_SLOT_SHARE_TESTS := target2_short_bags_weighted slot_share_fast_queue slot_share_fast_pair slot_share_progress \
  slot_share_progress_changes
TOP_FULL_TESTS += $(TOP_SLOT_SHARE_TESTS)
TOP_REDUCED_TESTS += $(TOP_SLOT_SHARE_TESTS)
# Cap floors once the jobs that set them have finished, alone or with a younger job still running
TOP_SOURCES += dv/top/race_cap_floor.cpp
TOP_FULL_TESTS += race_cap_floor_done race_cap_floor_running
TOP_REDUCED_TESTS += race_cap_floor_done race_cap_floor_running
# Queue reset drain to RESET_DONE, with only the reset queue carrying traffic
TOP_SOURCES += dv/top/races_drain.cpp
TOP_FULL_TESTS += race_reset_drain_bound
TOP_REDUCED_TESTS += race_reset_drain_bound
# Abort and queue reset release swept against the faulting queue's traffic, with two busy queues
TOP_SOURCES += dv/top/races_release.cpp
TOP_FULL_TESTS += race_release_sweep race_reset_release_sweep
TOP_REDUCED_TESTS += race_release_sweep race_reset_release_sweep
# Gather credit across job gaps: bursts, target 4, restarts, weight cuts and shares
TOP_SOURCES += dv/top/credit_gaps.cpp
TOP_GAP_TESTS := gap_credit_bursts gap_credit_latency gap_credit_restart gap_credit_weight_cut gap_credit_shares
TOP_FULL_TESTS += $(TOP_GAP_TESTS)
TOP_REDUCED_TESTS += $(TOP_GAP_TESTS)
TOP_TARGET_TESTS := target1_util target2_fair target3_isolation target4_latency util_sweep_short util_sweep_wide
TOP_TESTS := $(TOP_FULL_TESTS) $(addprefix reduced_,$(TOP_REDUCED_TESTS)) $(TOP_TARGET_TESTS)

.PHONY: top-tests top-build top-selftest $(addprefix top-,$(TOP_TESTS))

# Verilator build of one configuration: $(1) name, $(2) parameters, $(3) C++ defines.
# The C++ compile runs under this make's job server. Model code at -Os, which ran
# the top-level tests about 9% faster than -O2 in paired runs with the same
# results and coverage. Start-up code at -O0 because it runs once
define top_build
$(TOP_DIR)/$(1)/Vhgm_top: $(TOP_SOURCES) $(TOP_HEADERS) $(TOP_RTL) $(COVER_SOURCES) $(TOP_COVER_FILES) $(TOP_PROBES) dv/top/top.mk
	@mkdir -p $(TOP_DIR)/$(1)
	@echo "top: building the $(1) configuration"
	@{ $(VERILATOR) --cc --exe $(SIM_FLAGS) $(COVER_FLAGS) --top-module hgm_top $(2) $(SPLIT_FLAGS) \
	     -f rtl/hgm_top.f $(if $(wildcard rtl/hgm_chk.f),-f rtl/hgm_chk.f) \
	     $(COVER_SOURCES) dv/cover/hgm_top_cover.sv $(TOP_PROBES) \
	     -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/top -I$(CURDIR)/sw $(3)" \
	     -Mdir $(TOP_DIR)/$(1)/obj -o ../Vhgm_top $(TOP_SOURCES) dv/cover/hgm_cover_save.cpp \
	   && $$(MAKE) --no-print-directory -C $(TOP_DIR)/$(1)/obj -f Vhgm_top.mk OBJCACHE=$(OBJCACHE) \
	     OPT_FAST=-Os OPT_SLOW=-O0 OPT_GLOBAL=-O2; } > $(TOP_DIR)/$(1)/build.log 2>&1 \
	  || { tail -30 $(TOP_DIR)/$(1)/build.log; echo "FAIL: top-build-$(1) (see $(TOP_DIR)/$(1)/build.log)"; exit 1; }
endef

$(eval $(call top_build,full,,))
$(eval $(call top_build,reduced,$(REDUCED_PARAMS),-DHGM_REDUCED_BUILD))

TOP_BUILDS := $(TOP_DIR)/full/Vhgm_top $(TOP_DIR)/reduced/Vhgm_top $(TOP_DIR)/selftest/test_model \
  $(TOP_DIR)/selftest/test_axi_memory

top-build: $(TOP_DIR)/full/Vhgm_top $(TOP_DIR)/reduced/Vhgm_top

# Plain C++ self-tests of the model and the memory model
$(TOP_DIR)/selftest/test_model: dv/model/test_model.cpp dv/model/hgm_model.cpp dv/model/hgm_model.h
	@mkdir -p $(@D)
	@g++ -std=c++17 -O2 -o $@ dv/model/test_model.cpp dv/model/hgm_model.cpp

$(TOP_DIR)/selftest/test_axi_memory: dv/top/test_axi_memory.cpp dv/top/axi_slave.cpp $(TOP_HEADERS)
	@mkdir -p $(@D)
	@g++ -std=c++17 -O2 -Idv/model -Idv/top -o $@ dv/top/test_axi_memory.cpp dv/top/axi_slave.cpp

$(LOG_DIR)/top-selftest.log: $(TOP_DIR)/selftest/test_model $(TOP_DIR)/selftest/test_axi_memory
	@mkdir -p $(@D)
	@{ $(TOP_DIR)/selftest/test_model && $(TOP_DIR)/selftest/test_axi_memory; } > $@.run 2>&1; status=$$?; \
	  if [ $$status -ne 0 ] && ! grep -q "^FAIL: " $@.run; then echo "FAIL: top_selftest (exit status $$status)" >> $@.run; fi; \
	  mv $@.run $@; grep -E "^(PASS|FAIL): " $@

top-selftest:
	@rm -f $(LOG_DIR)/top-selftest.log
	@$(MAKE) --no-print-directory $(LOG_DIR)/top-selftest.log
	@! grep -q "^FAIL: " $(LOG_DIR)/top-selftest.log

# One top-level run, its result and measured-figure lines kept in the log
top_binary = $(if $(filter reduced_%,$(1)),$(TOP_DIR)/reduced/Vhgm_top,$(TOP_DIR)/full/Vhgm_top)
top_name = $(patsubst reduced_%,%,$(1))

$(LOG_DIR)/top-%.log: $$(call top_binary,$$*)
	@mkdir -p $(@D) $(COV_DIR)
	@start=$$(date +%s); \
	  $(call top_binary,$*) $(call top_name,$*) $(TOP_RUN_ARGS) +verilator+coverage+file+$(COV_DIR)/top-$*.dat \
	  > $@.run 2>&1; status=$$?; \
	  grep -q -E "^(PASS|FAIL): " $@.run || echo "FAIL: $* no result line (exit status $$status)" >> $@.run; \
	  echo "time: top-$* $$(( $$(date +%s) - start )) s" >> $@.run; \
	  mv $@.run $@; grep -E "target [0-9]:|abort time" $@ | sed "s/^/  /"; grep -E "^(PASS|FAIL): " $@

# Long target runs first, so they do not finish last
TOP_LOGS := $(addprefix $(LOG_DIR)/top-,$(addsuffix .log,$(filter target%,$(TOP_TESTS)) $(filter-out target%,$(TOP_TESTS)) selftest))

# One test with its progress shown: top-NAME
$(addprefix top-,$(TOP_TESTS)): top-%: $$(call top_binary,$$*)
	@mkdir -p $(COV_DIR)
	@set -o pipefail; $(call top_binary,$*) $(call top_name,$*) $(TOP_RUN_ARGS) \
	  +verilator+coverage+file+$(COV_DIR)/top-$*.dat 2>&1 | tee $(TOP_DIR)/$*.log; \
	  status=$$?; grep -qE '^(PASS|FAIL): ' $(TOP_DIR)/$*.log || echo "FAIL: $* no result line (exit status $$status)"; \
	  exit $$status

# Every test, in parallel, printing the result and measured-figure lines
top-tests:
	@rm -f $(filter $(LOG_DIR)/top-%,$(TOP_LOGS))
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(TOP_LOGS); \
	  ! cat $(TOP_LOGS) 2>/dev/null | grep -q "^FAIL: " && [ $$(cat $(TOP_LOGS) 2>/dev/null | grep -c "^PASS: ") -gt 0 ] \
	  || { echo "top-tests: some tests failed, logs in $(LOG_DIR)"; exit 1; }
