# line, branch and cover-point coverage of the rtl over every test of make test

COV_BUILD := $(BUILD)/coverage
COV_DATA := $(COV_BUILD)/data
COV_LOGS := $(COV_BUILD)/logs
COV_STATUS := $(COV_BUILD)/status
COV_MERGED := $(COV_BUILD)/merged.dat
COV_ANNOTATE := $(COV_BUILD)/annotate
COV_SCOPE := $(COV_BUILD)/scope.vlt
COV_EXCLUSIONS := dv/coverage_exclusions.txt
COV_REPORT := scripts/coverage_report.py
VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3

# Testbench and checker files are left uninstrumented, but their cover
# statements still count. The instrumented top level has single functions of
# over 15,000 statements that take gcc a quarter of an hour, so they are split.
COV_FLAGS := --coverage-line --coverage-user --output-split-cfuncs 1000 $(COV_SCOPE)

cov_file = +verilator+coverage+file+$(COV_DATA)/$(1).dat

# The fragments this one reuses sort after it, so their variables are not set
# when it is included. The build and run rules are therefore read in a second
# pass, by a sub-make that names this file again after the Makefile.
ifeq ($(COV_FRAGMENT_READ),1)

$(COV_SCOPE): mk/coverage.mk
	@mkdir -p $(@D)
	@printf '%s\n' '`verilator_config' 'coverage_off -file "*dv/*"' > $@

# builds, with the flags of the test fragments plus coverage
COV_EXECUTOR_BIN := $(COV_BUILD)/executor/Vtb_executor
COV_DIRECTED_BIN := $(COV_BUILD)/directed/Vcpf_tb_directed
COV_TB_BIN := $(COV_BUILD)/tb/Vcpf_tb_top

$(COV_EXECUTOR_BIN): $(UNIT_EXECUTOR_RTL) $(UNIT_EXECUTOR_DV) $(COV_SCOPE)
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-initial unique --x-assign unique --top-module tb_executor $(COV_FLAGS) \
	  -Mdir $(@D)/obj -o $(CURDIR)/$@ -j 4 \
	  $(UNIT_EXECUTOR_RTL) $(UNIT_EXECUTOR_DV) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

$(COV_BUILD)/detector/%/Vtb_detector: $(DETECTOR_RTL) $(DETECTOR_DV) $(COV_SCOPE)
	@mkdir -p $(@D)
	$(VERILATOR) $(DETECTOR_VFLAGS) $(COV_FLAGS) --top-module tb_detector --Mdir $(@D)/obj \
	  -GCOMMIT_WIDTH=$(patsubst w%,%,$(word 1,$(subst _, ,$*))) \
	  -GNODE_ENTRIES=$(patsubst n%,%,$(word 2,$(subst _, ,$*))) \
	  $(abspath $(DETECTOR_RTL) $(DETECTOR_DV)) -o $(CURDIR)/$@ > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

$(COV_DIRECTED_BIN): $(DIRECTED_DEPS) $(COV_SCOPE)
	@mkdir -p $(@D)
	$(VERILATOR) --binary --timing --assert -j 4 -Wno-fatal -Wno-lint -Wno-style \
	  --x-initial unique --x-assign unique --timescale 1ns/1ps $(COV_FLAGS) \
	  -GCOMMIT_WIDTH=$(COMMIT_WIDTH) -GCT_ENTRIES=$(CT_ENTRIES) -GNODE_ENTRIES=$(NODE_ENTRIES) \
	  -Idv/tb -y rtl -CFLAGS -I$(CURDIR)/sw/include -CFLAGS -O0 \
	  -f $(RTL_F) $(if $(DIRECTED_CHK_F),-f $(DIRECTED_CHK_F)) $(DIRECTED_TB) \
	  $(CURDIR)/$(DIRECTED_C) --top-module cpf_tb_directed \
	  --Mdir $(@D)/obj -o $(CURDIR)/$@ > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

# the warning check of the trace testbench's own build, since make test can run this one
$(COV_TB_BIN): $(TB_DEPS) $(COV_SCOPE)
	@mkdir -p $(@D)
	$(VERILATOR) $(TB_VFLAGS) $(COV_FLAGS) $(TB_SOURCES) $(TB_MONITOR_C) \
	  --Mdir $(@D)/obj -o $(CURDIR)/$@ > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }
	@! grep -E -A4 '^%Warning[^ ]*: $(TB_DIR)/cpf_tb_(top\.sv|pkg\.sv|monitor\.sv|refmodel\.sv|[a-z]+\.svh)' $(@D)/build.log || \
	  { rm -f $@; exit 1; }

COV_DETECTOR_BINS = $(foreach c,$(DETECTOR_CONFIGS),$(COV_BUILD)/detector/$(c)/Vtb_detector)

.PHONY: coverage-builds
coverage-builds: $(COV_EXECUTOR_BIN) $(COV_DIRECTED_BIN) $(COV_TB_BIN) $(COV_DETECTOR_BINS) traces

# Every run writes its own data file and a status line naming the make test
# target it stands for. A failing run does not stop the others.

define cov_trace_rule
$(COV_STATUS)/trace-$(1)-$(2).txt: $(COV_TB_BIN) $(TRACE_DIR)/$(1).trace
	@mkdir -p $(COV_DATA) $(COV_LOGS) $(COV_STATUS)
	@log=$(COV_LOGS)/trace-$(1)-$(2).log; \
	$(COV_TB_BIN) +trace=$(TRACE_DIR)/$(1).trace +kernel=$(1) +corr=$(call mode_corr,$(2)) \
	  +noise=$(call mode_noise,$(2)) $(TB_RUN_FLAGS) $(call cov_file,trace-$(1)-$(2)) \
	  > $$$$log 2>&1; \
	rc=$$$$?; result=FAIL; \
	[ $$$$rc -eq 0 ] && grep -q '^CPF_RESULT' $$$$log && result=PASS; \
	echo "top_trace-$(1)-$(2) $$$$result" > $$@
endef

define cov_detector_rule
$(COV_STATUS)/detector-$(1)-$(subst :,-,$(2)).txt: $(COV_BUILD)/detector/$(1)/Vtb_detector
	@mkdir -p $(COV_DATA) $(COV_LOGS) $(COV_STATUS)
	@run=detector-$(1)-$(subst :,-,$(2)); log=$(COV_LOGS)/$$$$run.log; \
	name=$(word 1,$(subst :, ,$(2))); seed=$(word 2,$(subst :, ,$(2))); \
	timeout 600 $(COV_BUILD)/detector/$(1)/Vtb_detector +TEST=$$$$name +SEED=$$$$seed \
	  +verilator+rand+reset+2 +verilator+seed+$$$$seed \
	  +verilator+coverage+file+$(COV_DATA)/$$$$run.dat > $$$$log 2>&1; \
	result=FAIL; grep -q "^TEST $$$$name PASS" $$$$log && result=PASS; \
	echo "test-unit_detector $$$$result" > $$@
endef

$(foreach k,$(TRACE_KERNELS),$(foreach m,$(TRACE_MODES),$(eval $(call cov_trace_rule,$(k),$(m)))))
$(foreach c,$(DETECTOR_CONFIGS),$(foreach t,$(DETECTOR_TESTS),$(eval $(call cov_detector_rule,$(c),$(t)))))

$(COV_DIRECTED_RUNS:%=$(COV_STATUS)/%.txt): $(COV_STATUS)/directed-%.txt: $(COV_DIRECTED_BIN)
	@mkdir -p $(COV_DATA) $(COV_LOGS) $(COV_STATUS)
	@log=$(COV_LOGS)/directed-$*.log; \
	$(COV_DIRECTED_BIN) +TEST=$* +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  $(call cov_file,directed-$*) > $$log 2>&1; \
	rc=$$?; result=FAIL; \
	[ $$rc -eq 0 ] && grep -qx "$*: PASS" $$log && result=PASS; \
	echo "test-$* $$result" > $@

$(COV_RANDOM_RUNS:%=$(COV_STATUS)/%.txt): $(COV_STATUS)/random-s%.txt: $(COV_DIRECTED_BIN)
	@mkdir -p $(COV_DATA) $(COV_LOGS) $(COV_STATUS)
	@log=$(COV_LOGS)/random-s$*.log; \
	$(COV_DIRECTED_BIN) +TEST=random +SEED=$* +verilator+rand+reset+2 +verilator+seed+$* \
	  $(RANDOM_ARGS) $(RANDOM_LIST_ARGS) $(call cov_file,random-s$*) > $$log 2>&1; \
	rc=$$?; result=FAIL; \
	[ $$rc -eq 0 ] && grep -qx "random: PASS" $$log && result=PASS; \
	echo "test-random-s$* $$result" > $@

$(COV_STATUS)/executor.txt: $(COV_EXECUTOR_BIN)
	@mkdir -p $(COV_DATA) $(COV_LOGS) $(COV_STATUS)
	@log=$(COV_LOGS)/executor.log; \
	$(COV_EXECUTOR_BIN) +verilator+rand+reset+2 +verilator+seed+$(UNIT_EXECUTOR_SEED) \
	  +seed=$(UNIT_EXECUTOR_SEED) $(call cov_file,executor) > $$log 2>&1; \
	rc=$$?; result=FAIL; \
	[ $$rc -eq 0 ] && grep -q "^unit_executor: " $$log && result=PASS; \
	echo "test-unit_executor $$result" > $@

.PHONY: coverage-runs

# the long trace runs are listed first so that they start first
coverage-runs: $(COV_RUNS:%=$(COV_STATUS)/%.txt)

# With COVERAGE=1, make test runs each of its targets through one of these rules, which
# judge the target as make test does and copy its log to where make test keeps it.

define cov_test_trace_rule
.PHONY: cov-test-top_trace-$(1)-$(2)
cov-test-top_trace-$(1)-$(2): $(COV_STATUS)/trace-$(1)-$(2).txt
	@mkdir -p $(TB_RUN_DIR)
	@cp $(COV_LOGS)/trace-$(1)-$(2).log $(call run_log,$(1),$(2))
	@grep -q ' PASS$$$$' $$< || \
	  { tail -n 30 $(call run_log,$(1),$(2)); echo "top_trace $(1) $(2): FAILED"; exit 1; }
	@grep -h '^CPF_RESULT' $(call run_log,$(1),$(2))
endef

$(foreach k,$(TRACE_KERNELS),$(foreach m,$(TRACE_MODES),$(eval $(call cov_test_trace_rule,$(k),$(m)))))

COV_TEST_DIRECTED = $(DIRECTED_TEST_NAMES:%=cov-test-test-%)

.PHONY: $(COV_TEST_DIRECTED) cov-test-test-unit_detector cov-test-test-unit_executor

$(COV_TEST_DIRECTED): cov-test-test-%: $(COV_STATUS)/directed-%.txt
	@mkdir -p $(DIRECTED_BUILD)
	@log=$(DIRECTED_BUILD)/$*.log; cp $(COV_LOGS)/directed-$*.log $$log; \
	grep -E "^$* measured" $$log || true; \
	if grep -q ' PASS$$' $<; then \
	  echo "$*: PASS"; \
	elif grep -qE "^$*: FAIL" $$log; then \
	  grep -E "^$*: FAIL" $$log | head -n 1; exit 1; \
	else \
	  echo "$*: FAIL simulation ended without a result (log $$log)"; exit 1; \
	fi

cov-test-test-unit_detector: $(COV_DETECTOR_RUNS:%=$(COV_STATUS)/%.txt)
	@fail=0; \
	for status in $^; do \
	  run=$$(basename $$status .txt); \
	  grep -q ' PASS$$' $$status || { fail=$$((fail + 1)); \
	    echo "unit_detector: $$run failed, see $(COV_LOGS)/$$run.log"; }; \
	done; \
	echo "unit_detector: $$(( $(words $^) - fail )) passed, $$fail failed"; \
	test $$fail -eq 0

COV_TEST_RANDOM = $(COV_RANDOM_RUNS:%=cov-test-test-%)

.PHONY: $(COV_TEST_RANDOM)

$(COV_TEST_RANDOM): cov-test-test-random-s%: $(COV_STATUS)/random-s%.txt
	@mkdir -p $(DIRECTED_BUILD)
	@log=$(DIRECTED_BUILD)/random-s$*.log; cp $(COV_LOGS)/random-s$*.log $$log; \
	grep -E "^random measured" $$log || true; \
	if grep -q ' PASS$$' $<; then \
	  echo "random seed $*: PASS"; \
	elif grep -qE "^random: FAIL" $$log; then \
	  echo "random seed $*: $$(grep -E '^random: FAIL' $$log | head -n 1)"; exit 1; \
	else \
	  echo "random seed $*: FAIL simulation ended without a result (log $$log)"; exit 1; \
	fi

# the model self-test covers no RTL, so it runs as in make test
.PHONY: cov-test-test-model_selftest
cov-test-test-model_selftest: test-model_selftest

cov-test-test-unit_executor: $(COV_STATUS)/executor.txt
	@grep -E "^(PASS|FAIL|  )" $(COV_LOGS)/executor.log; \
	grep "^unit_executor: " $(COV_LOGS)/executor.log || echo "unit_executor: 0 passed, 1 failed"; \
	grep -q ' PASS$$' $<

else
COV_FRAGMENT_READ := 1

COV_TRACE_RUNS = $(foreach k,$(TRACE_KERNELS),$(foreach m,$(TRACE_MODES),trace-$(k)-$(m)))
COV_DIRECTED_RUNS = $(DIRECTED_TEST_NAMES:%=directed-%)
COV_DETECTOR_RUNS = $(foreach c,$(DETECTOR_CONFIGS),$(foreach t,$(DETECTOR_TESTS),\
  detector-$(c)-$(subst :,-,$(t))))
COV_RANDOM_RUNS = $(RANDOM_RUNS)
COV_EXECUTOR_RUNS = executor
COV_RUNS = $(COV_TRACE_RUNS) $(COV_DIRECTED_RUNS) $(COV_RANDOM_RUNS) $(COV_DETECTOR_RUNS) \
  $(COV_EXECUTOR_RUNS)

.PHONY: coverage-run coverage-report coverage-test-builds

coverage-test-builds:
	@$(MAKE) --no-print-directory -j$(JOBS) -f $(firstword $(MAKEFILE_LIST)) -f mk/coverage.mk \
	  coverage-builds

coverage-report:
	@shopt -s nullglob; data=($(COV_DATA)/*.dat); \
	if [ $${#data[@]} -eq 0 ]; then echo "coverage: no coverage data"; exit 1; fi; \
	rm -f $(COV_MERGED); rm -rf $(COV_ANNOTATE); \
	$(VERILATOR_COVERAGE) --write $(COV_MERGED) "$${data[@]}" > $(COV_LOGS)/merge.log 2>&1 \
	  || { cat $(COV_LOGS)/merge.log; exit 1; }; \
	$(VERILATOR_COVERAGE) --annotate $(COV_ANNOTATE) $(COV_MERGED) > $(COV_LOGS)/annotate.log 2>&1 \
	  || { cat $(COV_LOGS)/annotate.log; exit 1; }
	@$(PYTHON) $(COV_REPORT) --merged $(COV_MERGED) --data $(COV_DATA) --status $(COV_STATUS) \
	  --exclusions $(COV_EXCLUSIONS) --report $(COV_BUILD)/report.txt $(COV_RUNS)

# COV_REUSE=1 keeps the runs of make test COVERAGE=1, and make runs again only those whose
# build has changed since
coverage-run:
	@start=$$(date +%s); \
	$(if $(filter 1,$(COV_REUSE)),,rm -rf $(COV_DATA) $(COV_STATUS) $(COV_LOGS);) mkdir -p $(COV_LOGS); \
	$(MAKE) --no-print-directory -k -j$(JOBS) -f $(firstword $(MAKEFILE_LIST)) -f mk/coverage.mk \
	  coverage-runs; runs=$$?; \
	echo "coverage: builds and runs took $$(( $$(date +%s) - start )) s"; \
	$(MAKE) --no-print-directory coverage-report; report=$$?; \
	[ $$runs -eq 0 ] && [ $$report -eq 0 ]
endif
