# parameter sweep of the top-level tests, run outside CI

SWEEP_DIR := $(BUILD)/sweep

# Each parameter is swept around the default with the others at their
# defaults, and the two corners of the lint sets are added, because the full
# cross of 24 sets would take nearly three times as long.
SWEEP_SETS ?= \
  8,64,16 \
  8,8,16 8,32,16 8,128,16 \
  8,64,8 8,64,32 \
  4,64,16 \
  4,8,8 8,128,32

comma := ,
sweep_name = cw$(word 1,$(subst $(comma), ,$(1)))_ct$(word 2,$(subst $(comma), ,$(1)))_ne$(word 3,$(subst $(comma), ,$(1)))
sweep_vars = COMMIT_WIDTH=$(word 1,$(subst $(comma), ,$(1))) \
  CT_ENTRIES=$(word 2,$(subst $(comma), ,$(1))) NODE_ENTRIES=$(word 3,$(subst $(comma), ,$(1)))

SWEEP_NAMES := $(foreach set,$(SWEEP_SETS),$(call sweep_name,$(set)))

# every replay of make test at each set: correlation engine on, off and under noise
SWEEP_TRACE_MODES ?= on off noise
SWEEP_TRACE_RUNS = $(foreach k,$(TRACE_ORDER),$(foreach m,$(SWEEP_TRACE_MODES),top_trace-$(k)-$(m)))

# the first three seeds of the random test of make test
SWEEP_RANDOM_SEEDS ?= $(wordlist 1,3,$(RANDOM_SEEDS))
SWEEP_RANDOM = $(addprefix test-random-s,$(SWEEP_RANDOM_SEEDS))

# tests of one set, each leaving its exit status in the set's folder
SWEEP_SET_DIR = $(SWEEP_DIR)/cw$(COMMIT_WIDTH)_ct$(CT_ENTRIES)_ne$(NODE_ENTRIES)
SWEEP_DIRECTED = $(addprefix test-,$(DIRECTED_TEST_NAMES))
SWEEP_TESTS = $(SWEEP_DIRECTED) $(SWEEP_RANDOM) $(SWEEP_TRACE_RUNS)
SWEEP_RESULTS = $(SWEEP_TESTS:%=$(SWEEP_SET_DIR)/%.rc)
SWEEP_KNOWN := $(shell sed -n 's/^\([a-z0-9_-]*\).*/\1/p' dv/known_issues.txt 2>/dev/null)

.PHONY: sweep-run sweep-set sweep-build $(SWEEP_NAMES:%=sweep-%) $(SWEEP_NAMES:%=sweep-traces-%) \
  $(SWEEP_NAMES:%=sweep-directed-%) $(SWEEP_NAMES:%=sweep-build-%)

# A set passes when every test passes, except those that are listed as known
# issues and also fail at the default set (or the default set was not run).
SWEEP_DEFAULT_DIR = $(SWEEP_DIR)/cw8_ct64_ne16
SWEEP_HEADER = printf '%-15s %-6s %-9s %-9s %-6s %-7s %s\n' set result directed traces known time failing

sweep-run:
	@start=$$(date +%s); rm -rf $(SWEEP_DIR); mkdir -p $(SWEEP_DIR); \
	$(MAKE) --no-print-directory -k -j$(JOBS) $(SWEEP_NAMES:%=sweep-%); \
	passed=0; failed=0; \
	echo; \
	$(SWEEP_HEADER); \
	for name in $(SWEEP_NAMES); do \
	  summary=$(SWEEP_DIR)/$$name/summary; \
	  if [ -f $$summary ]; then cat $$summary; else \
	    printf '%-15s %-6s %s\n' $$name FAIL "no result (see $(SWEEP_DIR)/$$name)"; fi; \
	  if [ "$$(cat $(SWEEP_DIR)/$$name/result 2>/dev/null)" = PASS ]; then \
	    passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo; \
	echo "sweep: run time $$(( $$(date +%s) - start )) s"; \
	echo "sweep: $$passed sets passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Builds of different sets run side by side under the job server, and each
# Verilator build compiles with jobs of its own outside it.
SWEEP_BUILD_JOBS ?= 2

$(foreach set,$(SWEEP_SETS),$(eval sweep-$(call sweep_name,$(set)): ; \
	@$$(MAKE) --no-print-directory JOBS=$(SWEEP_BUILD_JOBS) $(call sweep_vars,$(set)) sweep-set))

# The replay target of a set builds only the trace testbench and runs only the
# trace replays, and its line counts only them.
$(foreach set,$(SWEEP_SETS),$(eval sweep-traces-$(call sweep_name,$(set)): ; \
	@$$(MAKE) --no-print-directory JOBS=$(SWEEP_BUILD_JOBS) $(call sweep_vars,$(set)) \
	  SWEEP_DIRECTED= SWEEP_RANDOM_SEEDS= sweep-set))

# The directed target of a set builds only the directed testbench and runs
# only the directed tests and the random seeds.
$(foreach set,$(SWEEP_SETS),$(eval sweep-directed-$(call sweep_name,$(set)): ; \
	@$$(MAKE) --no-print-directory JOBS=$(SWEEP_BUILD_JOBS) $(call sweep_vars,$(set)) \
	  SWEEP_TRACE_MODES= sweep-set))

# The build target of a set makes the binaries that its set target would
# build and adds the build time to the set's folder, so that the next set can
# be built while the tests of this one run (make sweep-build-<set> followed by
# make -j2 sweep-directed-<set> in the background).
$(foreach set,$(SWEEP_SETS),$(eval sweep-build-$(call sweep_name,$(set)): ; \
	@$$(MAKE) --no-print-directory JOBS=$(SWEEP_BUILD_JOBS) $(call sweep_vars,$(set)) sweep-build))

sweep-build:
	@mkdir -p $(SWEEP_SET_DIR)
	@start=$$(date +%s); \
	if $(MAKE) --no-print-directory $(if $(strip $(SWEEP_DIRECTED) $(SWEEP_RANDOM)),$(DIRECTED_BIN)) $(if $(strip $(SWEEP_TRACE_RUNS)),$(TB_BIN) traces) \
	  >> $(SWEEP_SET_DIR)/build.log 2>&1; \
	then echo $$(( $$(date +%s) - start )) >> $(SWEEP_SET_DIR)/build.time; \
	else echo "sweep: build failed, log $(SWEEP_SET_DIR)/build.log"; exit 1; fi

# The builds come first, so that parallel runs never build one binary twice.
# A test whose exit status is already in the set's folder is not run again, so
# the directed tests and the trace runs of a set can be run one after the
# other. The time column adds up the seconds of every build and test of the
# set, in whichever run they were made.
sweep-set:
	@mkdir -p $(SWEEP_SET_DIR)
	@built=1; \
	if $(MAKE) --no-print-directory sweep-build; \
	then $(MAKE) --no-print-directory -k $(SWEEP_RESULTS) > $(SWEEP_SET_DIR)/make.log 2>&1; \
	else built=0; fi; \
	directed_pass=0; directed_run=0; trace_pass=0; trace_run=0; known=0; failing=""; \
	for test in $(SWEEP_TESTS); do \
	  case $$test in test-*) kind=directed;; *) kind=trace;; esac; \
	  rc=$$(cat $(SWEEP_SET_DIR)/$$test.rc 2>/dev/null); \
	  default_rc=$$(cat $(SWEEP_DEFAULT_DIR)/$$test.rc 2>/dev/null); \
	  eval "$${kind}_run=\$$(($${kind}_run + 1))"; \
	  if [ "$$rc" = 0 ]; then \
	    eval "$${kind}_pass=\$$(($${kind}_pass + 1))"; \
	  elif [ $$built = 1 ] && [ -n "$$rc" ] && [ "$$default_rc" != 0 ] && \
	    printf '%s\n' $(SWEEP_KNOWN) | grep -qx -- "$$test"; then \
	    known=$$((known + 1)); failing="$$failing $${test#test-}(known)"; \
	  else \
	    failing="$$failing $${test#test-}$$([ -z "$$rc" ] && echo '(not run)')"; \
	  fi; \
	done; \
	if [ $$built = 1 ] && [ $$((directed_pass + trace_pass + known)) -eq $$((directed_run + trace_run)) ]; \
	then result=PASS; else result=FAIL; fi; \
	echo $$result > $(SWEEP_SET_DIR)/result; \
	seconds=$$(cat $(SWEEP_SET_DIR)/*.time 2>/dev/null | awk '{ sum += $$1 } END { print sum + 0 }'); \
	printf '%-15s %-6s %-9s %-9s %-6s %-7s %s\n' cw$(COMMIT_WIDTH)_ct$(CT_ENTRIES)_ne$(NODE_ENTRIES) $$result \
	  "$$directed_pass/$$directed_run" "$$trace_pass/$$trace_run" $$known "$${seconds:-0}" \
	  "$${failing# }" | tee $(SWEEP_SET_DIR)/summary

$(SWEEP_SET_DIR)/%.rc:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory $* > $(SWEEP_SET_DIR)/$*.log 2>&1; rc=$$?; \
	echo $$(( $$(date +%s) - start )) > $(SWEEP_SET_DIR)/$*.time; echo $$rc > $@
