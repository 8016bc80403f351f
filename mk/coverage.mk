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

$(COV_TB_BIN): $(TB_DEPS) $(COV_SCOPE)
	@mkdir -p $(@D)
	$(VERILATOR) $(TB_VFLAGS) $(COV_FLAGS) $(TB_SOURCES) $(TB_MONITOR_C) \
	  --Mdir $(@D)/obj -o $(CURDIR)/$@ > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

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

else
COV_FRAGMENT_READ := 1

COV_TRACE_RUNS = $(foreach k,$(TRACE_KERNELS),$(foreach m,$(TRACE_MODES),trace-$(k)-$(m)))
COV_DIRECTED_RUNS = $(DIRECTED_TEST_NAMES:%=directed-%)
COV_DETECTOR_RUNS = $(foreach c,$(DETECTOR_CONFIGS),$(foreach t,$(DETECTOR_TESTS),\
  detector-$(c)-$(subst :,-,$(t))))
COV_EXECUTOR_RUNS = executor
COV_RUNS = $(COV_TRACE_RUNS) $(COV_DIRECTED_RUNS) $(COV_DETECTOR_RUNS) $(COV_EXECUTOR_RUNS)

.PHONY: coverage-run coverage-report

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

coverage-run:
	@start=$$(date +%s); \
	rm -rf $(COV_DATA) $(COV_STATUS) $(COV_LOGS); mkdir -p $(COV_LOGS); \
	$(MAKE) --no-print-directory -k -j$(JOBS) -f $(firstword $(MAKEFILE_LIST)) -f mk/coverage.mk \
	  coverage-runs; runs=$$?; \
	echo "coverage: builds and runs took $$(( $$(date +%s) - start )) s"; \
	$(MAKE) --no-print-directory coverage-report; report=$$?; \
	[ $$runs -eq 0 ] && [ $$report -eq 0 ]
endif
