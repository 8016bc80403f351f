# test that judges a mutant of a unit tested at the top level: every directed test
.PHONY: test-mutant_top

test-mutant_top: $(DIRECTED_BIN)
	@fail=0; \
	for name in $(DIRECTED_TEST_NAMES); do \
	  $(MAKE) --no-print-directory test-$$name > /dev/null 2>&1 || { echo "mutant_top: $$name failed"; fail=1; }; \
	done; \
	test $$fail -eq 0
