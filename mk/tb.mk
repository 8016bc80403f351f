# trace-driven top-level testbench and the top_trace test

include mk/trace.mk

TB_DIR := dv/tb
TB_ROOT ?= build/tb
TB_SET = cw$(COMMIT_WIDTH)_ct$(CT_ENTRIES)_ne$(NODE_ENTRIES)
TB_BUILD = $(TB_ROOT)/$(TB_SET)
TB_BIN = $(TB_BUILD)/Vcpf_tb_top
TB_SUMMARY := dv/scripts/trace_summary.py

VERILATOR ?= verilator
PYTHON ?= python3
JOBS ?= $(shell nproc)
COMMIT_WIDTH ?= 8
CT_ENTRIES ?= 64
NODE_ENTRIES ?= 16
SEED ?= 1
CORR ?= 1
NOISE ?=
CHK_F ?= dv/chk/cpf_chk.f

TB_RUN_DIR = $(TB_BUILD)/run

# latency logs of the directed tests, for the summary
TOP_TRACE_LATENCY_LOGS ?=

# the port monitor and the reference model are in every run
TB_MONITOR = $(TB_DIR)/cpf_tb_monitor.sv $(REFMODEL_SV)
TB_MONITOR_C = $(abspath $(REFMODEL_SRC))
TB_MONITOR_FLAGS = $(REFMODEL_VFLAGS)
TB_SOURCES = $(TB_DIR)/cpf_tb_pkg.sv $(TB_MONITOR) $(TB_DIR)/cpf_tb_top.sv
TB_DEPS = $(TB_SOURCES) $(wildcard $(TB_DIR)/cpf_tb_*.svh) $(REFMODEL_SRC) $(REFMODEL_HDR) \
  $(shell cat rtl/cpf_top.f 2>/dev/null) $(wildcard $(CHK_F))

# Warnings of the RTL and the checkers do not stop this build, because their
# owners lint them; a warning in this testbench's own files fails it below.
TB_VFLAGS = --binary --timing --assert -O3 --x-assign unique --x-initial unique -Wno-fatal \
  --timescale 1ps/1ps --top-module cpf_tb_top -I$(TB_DIR) --build-jobs $(JOBS) \
  -GCOMMIT_WIDTH=$(COMMIT_WIDTH) -GCT_ENTRIES=$(CT_ENTRIES) -GNODE_ENTRIES=$(NODE_ENTRIES) \
  $(TB_MONITOR_FLAGS) \
  $(wildcard rtl/cpf_lint.vlt) -f rtl/cpf_top.f $(if $(wildcard $(CHK_F)),-f $(CHK_F))

TB_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)

# every kernel with the correlation engine off, on, and on under noise, the
# longest runs first so that parallel jobs end together
TRACE_MODES := off on noise
TRACE_ORDER := linked_list bfs hash_chain ptr_array cond_gather csr_spmv
TOP_TRACE_RUNS := $(foreach k,$(TRACE_ORDER),$(foreach m,$(TRACE_MODES),top_trace-$(k)-$(m)))
TRACE_TESTS += $(TOP_TRACE_RUNS)
TEST_BUILDS += $(TB_BIN) traces

mode_corr = $(if $(filter off,$(1)),0,1)
mode_noise = $(if $(filter noise,$(1)),random_values,none)
run_log = $(TB_RUN_DIR)/$(1)-$(2)-s$(SEED).log

.PHONY: tb test-top_trace top_trace-summary $(TOP_TRACE_RUNS)

tb: $(TB_BIN)

$(TB_BIN): $(TB_DEPS)
	@mkdir -p $(TB_BUILD)
	$(VERILATOR) $(TB_VFLAGS) $(TB_SOURCES) $(TB_MONITOR_C) --Mdir $(TB_BUILD) -o Vcpf_tb_top \
	  > $(TB_BUILD)/build.log 2>&1 || { tail -n 40 $(TB_BUILD)/build.log; exit 1; }
	@! grep -E -A4 '^%Warning[^ ]*: $(TB_DIR)/cpf_tb_(top\.sv|pkg\.sv|monitor\.sv|refmodel\.sv|[a-z]+\.svh)' $(TB_BUILD)/build.log || \
	  { rm -f $@; exit 1; }

# a run fails on a watchdog, an error of the environment, the monitor or the
# reference model, or a missing result line, never on a missed target
define top_trace_run
	@mkdir -p $(TB_RUN_DIR)
	@$(TB_BIN) +trace=$(TRACE_DIR)/$(1).trace +kernel=$(1) +corr=$(call mode_corr,$(2)) \
	  +noise=$(call mode_noise,$(2)) $(TB_RUN_FLAGS) > $(call run_log,$(1),$(2)) 2>&1 || \
	  { tail -n 30 $(call run_log,$(1),$(2)); echo "top_trace $(1) $(2): FAILED"; exit 1; }
	@grep -h '^CPF_RESULT' $(call run_log,$(1),$(2)) || \
	  { echo "top_trace $(1) $(2): no result line"; exit 1; }
endef

$(foreach k,$(TRACE_KERNELS),$(foreach m,$(TRACE_MODES),$(eval \
top_trace-$(k)-$(m): $(TB_BIN) $(TRACE_DIR)/$(k).trace ; $$(call top_trace_run,$(k),$(m)))))

top_trace-summary:
	@$(PYTHON) $(TB_SUMMARY) $(foreach k,$(TRACE_KERNELS),$(foreach m,$(TRACE_MODES),$(call run_log,$(k),$(m)))) \
	  $(if $(strip $(TOP_TRACE_LATENCY_LOGS)),--latency $(TOP_TRACE_LATENCY_LOGS))

# KERNEL on the command line replays that one trace (CORR=0 and
# NOISE=random_values select the mode); without it every run and the summary
ifeq ($(origin KERNEL),command line)
TOP_TRACE_ONE := top_trace-$(KERNEL)-$(if $(filter random_values,$(NOISE)),noise,$(if $(filter 0,$(CORR)),off,on))
test-top_trace: $(TOP_TRACE_ONE)
else
test-top_trace: $(TB_BIN) traces
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(TOP_TRACE_RUNS); runs=$$?; \
	$(MAKE) --no-print-directory top_trace-summary; \
	exit $$runs
endif
