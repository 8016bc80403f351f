SHELL := bash
.DEFAULT_GOAL := help

COMMIT_WIDTH ?= 8
CT_ENTRIES ?= 64
NODE_ENTRIES ?= 16
SEED ?= 1
KERNEL ?= csr_spmv
NOISE ?=
TEST ?=
JOBS ?= $(shell nproc)

BUILD := build
RTL_F := rtl/cpf_top.f
CHK_F := dv/chk/cpf_chk.f
VERILATOR ?= verilator
YOSYS ?= yosys
SLANG ?= slang

KERNELS := csr_spmv bfs linked_list ptr_array hash_chain cond_gather

# Verilator builds share one compiler cache when ccache is installed, so the
# mutant copies recompile only the C++ that their change touched.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR ?= 1
export CCACHE_MAXSIZE ?= 8G
endif

# test fragments append to these
TEST_BUILDS :=
UNIT_TESTS :=
DIRECTED_TESTS :=
TRACE_TESTS :=

include $(sort $(wildcard mk/*.mk))

ALL_TESTS = $(UNIT_TESTS) $(DIRECTED_TESTS) $(TRACE_TESTS)

.PHONY: help test lint elab sweep coverage formal mutants pnr

help:
	@echo "targets: trace test sweep lint elab coverage formal mutants synth gates pnr"

ifeq ($(strip $(TEST)),)
test:
	$(MAKE) --no-print-directory -j$(JOBS) $(if $(filter 1,$(COVERAGE)),coverage-test-builds,$(TEST_BUILDS))
	COVERAGE=$(COVERAGE) scripts/run_tests.sh $(JOBS) $(ALL_TESTS)
else
test:
	$(MAKE) --no-print-directory test-$(TEST)
endif

# lint: default build and the sweep's extreme parameter sets
LINT_SETS := 8,64,16 4,8,8 8,128,32 4,128,8 8,8,32

lint:
	@set -e; for set in $(LINT_SETS); do \
	  IFS=, read cw ct ne <<< "$$set"; \
	  echo "lint: COMMIT_WIDTH=$$cw CT_ENTRIES=$$ct NODE_ENTRIES=$$ne"; \
	  $(VERILATOR) --lint-only -Wall rtl/cpf_lint.vlt -f $(RTL_F) --top-module cpf_top \
	    -GCOMMIT_WIDTH=$$cw -GCT_ENTRIES=$$ct -GNODE_ENTRIES=$$ne; \
	  report=$$($(SLANG) -q --top cpf_top -f $(RTL_F) -Wextra \
	    -G COMMIT_WIDTH=$$cw -G CT_ENTRIES=$$ct -G NODE_ENTRIES=$$ne 2>&1); \
	  if [ -n "$$report" ]; then echo "$$report"; exit 1; fi; \
	done
	@echo "lint: passed"

# fails on a latch, a combinational loop, or an undriven or multiply driven net
ELAB_SCRIPT = read_slang -f $(RTL_F) --top cpf_top; hierarchy -check -top cpf_top; proc; flatten; \
  opt_clean; tee -o $(BUILD)/elab/check.txt check -assert; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; tee -o $(BUILD)/elab/stat.txt stat

elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -p '$(ELAB_SCRIPT)'
	@echo "elab: passed"

formal: formal-run

coverage: coverage-run

sweep: sweep-run

# units laid out one by one, smallest first, each from syn/config.mk and syn/constraint.sdc
PNR_UNITS ?= cpf_arbiter cpf_pf_tracker cpf_regs cpf_spatial cpf_stride_stream cpf_sample_table \
  cpf_source_predictor cpf_chain_executor cpf_prefetch_queue cpf_data_extractor cpf_corr_detector \
  cpf_commit_ingest cpf_corr_table

pnr:
	syn/pnr.sh $(or $(PNR_DIR),$(or $(TMPDIR),/tmp)/cpf-pnr) $(PNR_UNITS)

mutants:
	MUTANT_JOBS=$(or $(MUTANT_JOBS),$(JOBS)) python3 scripts/mutants.py run
