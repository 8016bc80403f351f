# Tests that judge mutants. A test that fails on the unmodified design cannot
# judge a mutant, so the directed tests listed as known issues are left out.
MUTANT_KNOWN := $(shell sed -n 's/^test-\([a-z0-9_]*\).*/\1/p' dv/known_issues.txt 2>/dev/null)
MUTANT_DIRECTED = $(filter-out $(MUTANT_KNOWN),$(DIRECTED_TEST_NAMES))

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
