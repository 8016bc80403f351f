# test that judges a mutant of a unit tested at the top level: every directed test that is not
# listed as a known issue, since a test that fails on the unmodified design cannot judge a mutant
MUTANT_KNOWN := $(shell sed -n 's/^test-\([a-z0-9_]*\).*/\1/p' dv/known_issues.txt 2>/dev/null)
MUTANT_DIRECTED := $(filter-out $(MUTANT_KNOWN),$(DIRECTED_TEST_NAMES))

.PHONY: test-mutant_top

test-mutant_top: $(DIRECTED_BIN)
	@fail=0; \
	for name in $(MUTANT_DIRECTED); do \
	  $(MAKE) --no-print-directory test-$$name > /dev/null 2>&1 || { echo "mutant_top: $$name failed"; fail=1; }; \
	done; \
	test $$fail -eq 0
