# directed top-level testbench

include mk/refmodel.mk

# one build folder per parameter set
DIRECTED_ROOT ?= $(BUILD)/directed
DIRECTED_BUILD = $(DIRECTED_ROOT)/cw$(COMMIT_WIDTH)_ct$(CT_ENTRIES)_ne$(NODE_ENTRIES)
DIRECTED_BIN = $(DIRECTED_BUILD)/Vcpf_tb_directed
DIRECTED_CHK_F := $(wildcard $(CHK_F))
DIRECTED_TB = \
  dv/tb/cpf_tb_directed_pkg.sv \
  dv/tb/cpf_tb_monitor.sv \
  $(REFMODEL_SV) \
  dv/tb/cpf_tb_directed_core.sv \
  dv/tb/cpf_tb_directed_dtlb.sv \
  dv/tb/cpf_tb_directed_l1.sv \
  dv/tb/cpf_tb_directed_apb.sv \
  dv/tb/cpf_tb_directed.sv

# The build names the C files as $(CURDIR)/$(DIRECTED_C), so only the first
# one is relative.
DIRECTED_C = dv/tb/cpf_tb_directed_regs.c $(abspath $(REFMODEL_SRC))
DIRECTED_DEPS = $(DIRECTED_TB) dv/tb/cpf_tb_directed_regs.c $(REFMODEL_SRC) $(REFMODEL_HDR) \
  dv/tb/cpf_tb_directed_tests.svh dv/tb/cpf_tb_directed_coverage.svh \
  dv/tb/cpf_tb_directed_revision.svh dv/tb/cpf_tb_directed_baseline.svh \
  dv/tb/cpf_tb_directed_mutants.svh dv/tb/cpf_tb_directed_demanded.svh \
  dv/tb/cpf_tb_directed_random.svh dv/tb/cpf_tb_directed_model.svh dv/tb/cpf_tb_rng.svh \
  dv/tb/cpf_tb_directed_shadow.svh \
  dv/tb/cpf_tb_directed_usefulness.svh dv/tb/cpf_tb_directed_hop.svh \
  dv/tb/cpf_tb_directed_lead.svh dv/tb/cpf_tb_directed_table.svh dv/tb/cpf_tb_directed_early.svh \
  sw/include/cpf_regs.h \
  $(RTL_F) $(shell cat $(RTL_F) 2>/dev/null) $(DIRECTED_CHK_F) \
  $(if $(DIRECTED_CHK_F),$(shell cat $(DIRECTED_CHK_F) 2>/dev/null))

# the figures that make test prints beside the trace targets
DIRECTED_LATENCY_LOGS = $(foreach t,demand baseline hop,$(DIRECTED_BUILD)/latency_$(t).log)

DIRECTED_TEST_NAMES := \
  reset_alone reset_mid_traffic first_access_after_reset reset_short_pulse reset_withdraw_edge \
  regs_reset regs_rw \
  latency_demand latency_hop latency_baseline \
  dr1_asid dr2_window_hold dr3_phys_dup dr5_confidence dr7_merged_target dr8_tracker tracker_age_lowered \
  dr10_latency dr12_demotion \
  corner_overwrite corner_self_feeding corner_abort corner_base_change corner_alias \
  flush_ctx_inflight priv_change hop_duplicate dtlb_miss_fault queue_full_ready_low noise \
  decode_classes table_full_set sp_replacement asid_map_full window_at_response \
  late_drop late_held requester_ids requester_throttle shadow_recover extractor_backpressure \
  hop_hash_collision hop_sibling_issued hop_filter_collision hop_after_late \
  dr2_window_second_entry spatial_replay spatial_disabled stride_stale_trigger theta_cov_edge accuracy_l1_used \
  tracker_alloc_overlap tracker_dup_dead_response tracker_miss_held line_buffer_order \
  hop_alias_marked accuracy_stride_used \
  demanded_entry_dropped demanded_friendly_dropped demanded_hop_kept demanded_attach_kept \
  demanded_request_cancel demanded_baseline_kept demanded_probation_kept demanded_one_per_cycle \
  demanded_cancel_flush demanded_cancel_entry_held demanded_recheck_skipped \
  friendly_fault_kept trigger_busy tree_close_edges trigger_spent \
  pinned_late_drop pinned_demanded_cancel pinned_tlb_fault pinned_probation_restore pinned_hop_hash_match \
  pinned_shadow_rise pinned_shadow_window shadow_two_loads shadow_turns_meet pinned_friendly_trigger pinned_slot_replaced \
  pinned_source_allocation \
  stride_buffer_runs stride_useless_reallocated stride_two_breaks stride_distance_zero \
  stride_alias_outlier stride_two_loads stride_probe_return pinned_stride_probe stride_probe_two_loads \
  baseline_degree_zero hop_two_continuations hop_attach_response_cycle \
  friendly_lead_pulled \
  table_dead_set_lockout late_turn_per_entry late_turn_alternate early_turn_per_entry \
  early_owner_inherited early_phase_evictions early_shadow_expiry early_event_allocation

DIRECTED_TESTS += $(addprefix test-,$(DIRECTED_TEST_NAMES))
TEST_BUILDS += $(DIRECTED_BIN)

.PHONY: directed-build directed-latency-logs $(addprefix test-,$(DIRECTED_TEST_NAMES))

directed-build: $(DIRECTED_BIN)

directed-latency-logs:
	@echo $(DIRECTED_LATENCY_LOGS)

# random initial state: unique X values at build time, seeded at run time
$(DIRECTED_BIN): $(DIRECTED_DEPS)
	@mkdir -p $(DIRECTED_BUILD)
	$(VERILATOR) --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  --x-initial unique --x-assign unique --timescale 1ns/1ps \
	  -GCOMMIT_WIDTH=$(COMMIT_WIDTH) -GCT_ENTRIES=$(CT_ENTRIES) -GNODE_ENTRIES=$(NODE_ENTRIES) \
	  -Idv/tb -y rtl -CFLAGS -I$(CURDIR)/sw/include -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -O0 \
	  -f $(RTL_F) $(if $(DIRECTED_CHK_F),-f $(DIRECTED_CHK_F)) $(DIRECTED_TB) \
	  $(CURDIR)/$(DIRECTED_C) --top-module cpf_tb_directed \
	  --Mdir $(DIRECTED_BUILD)/obj -o $(CURDIR)/$(DIRECTED_BIN) > $(DIRECTED_BUILD)/build.log 2>&1 \
	  || { tail -n 40 $(DIRECTED_BUILD)/build.log; exit 1; }

# one result line per test, the figures of the measuring tests in the log
$(addprefix test-,$(DIRECTED_TEST_NAMES)): test-%: $(DIRECTED_BIN)
	@log=$(DIRECTED_BUILD)/$*.log; \
	$(DIRECTED_BIN) +TEST=$* +verilator+rand+reset+2 +verilator+seed+$(SEED) > $$log 2>&1; \
	rc=$$?; \
	grep -E "^$* measured" $$log || true; \
	if [ $$rc -eq 0 ] && grep -qx "$*: PASS" $$log; then \
	  echo "$*: PASS"; \
	elif grep -qE "^$*: FAIL" $$log; then \
	  grep -E "^$*: FAIL" $$log | head -n 1; exit 1; \
	else \
	  echo "$*: FAIL simulation ended without a result (exit $$rc, log $$log)"; exit 1; \
	fi
