# Tests that judge mutants. A test that fails on the unmodified design cannot
# judge a mutant, so the directed tests listed as known issues are left out.
MUTANT_KNOWN := $(shell sed -n 's/^test-\([a-z0-9_]*\).*/\1/p' dv/known_issues.txt 2>/dev/null)

# shortest first, as measured on the default build, so that a killed mutant
# ends at the shortest test that fails
MUTANT_ORDER := \
  regs_reset latency_hop dr1_asid latency_demand regs_rw reset_alone corner_abort \
  corner_overwrite dr12_demotion latency_baseline priv_change asid_map_full corner_alias \
  dr2_window_hold dr3_phys_dup dr7_merged_target first_access_after_reset hop_duplicate \
  reset_mid_traffic corner_base_change flush_ctx_inflight corner_self_feeding \
  window_at_response dtlb_miss_fault dr8_tracker queue_full_ready_low dr10_latency \
  dr5_confidence table_full_set sp_replacement noise decode_classes
MUTANT_DIRECTED = $(filter-out $(MUTANT_KNOWN),$(filter $(DIRECTED_TEST_NAMES),$(MUTANT_ORDER)) \
  $(filter-out $(MUTANT_ORDER),$(DIRECTED_TEST_NAMES)))

.PHONY: test-mutant_top mutant-list

# the directed suite, ended by its first failure
test-mutant_top: $(DIRECTED_BIN)
	@for name in $(MUTANT_DIRECTED); do \
	  $(MAKE) --no-print-directory test-$$name > /dev/null 2>&1 || \
	    { echo "mutant_top: $$name failed"; exit 1; }; \
	done

# one detector unit test at one configuration, test-detector-<config>-<test>-<seed>
# (the detector fragment is read after this one, so its names expand late)
.SECONDEXPANSION:
test-detector-%: $$(DETECTOR_BUILD_DIR)/$$(word 1,$$(subst -, ,$$*))/Vtb_detector
	@config=$(word 1,$(subst -, ,$*)); name=$(word 2,$(subst -, ,$*)); seed=$(word 3,$(subst -, ,$*)); \
	log=$(DETECTOR_BUILD_DIR)/$$config/$$name.$$seed.log; \
	timeout 600 $(DETECTOR_BUILD_DIR)/$$config/Vtb_detector +TEST=$$name +SEED=$$seed \
	  +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1; \
	if grep -q "^TEST $$name PASS" $$log; then echo "detector $$config $$name $$seed: PASS"; \
	else echo "detector $$config $$name $$seed: FAIL, see $$log"; exit 1; fi

# names for scripts/mutants.py
mutant-list:
	@echo $($(LIST))
