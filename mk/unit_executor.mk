# chain executor unit testbench

UNIT_EXECUTOR_DIR := $(BUILD)/executor
UNIT_EXECUTOR_SEED ?= $(if $(SEED),$(SEED),1)
UNIT_EXECUTOR_RTL := rtl/cpf_pkg.sv rtl/cpf_event_carry.sv rtl/cpf_executor_alu.sv rtl/cpf_executor_start_queue.sv \
  rtl/cpf_executor_context.sv rtl/cpf_chain_executor.sv
UNIT_EXECUTOR_DV := dv/chk/cpf_chain_executor_chk.sv dv/unit/executor/executor_model_pkg.sv \
  dv/unit/executor/tb_executor.sv

UNIT_TESTS += test-unit_executor

.PHONY: test-unit_executor

$(UNIT_EXECUTOR_DIR)/Vtb_executor: $(UNIT_EXECUTOR_RTL) $(UNIT_EXECUTOR_DV)
	@mkdir -p $(UNIT_EXECUTOR_DIR)
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-initial unique --x-assign unique --top-module tb_executor \
	  -Mdir $(UNIT_EXECUTOR_DIR)/obj -o ../Vtb_executor -j 4 \
	  $(UNIT_EXECUTOR_RTL) $(UNIT_EXECUTOR_DV) > $(UNIT_EXECUTOR_DIR)/build.log 2>&1 || \
	  { tail -40 $(UNIT_EXECUTOR_DIR)/build.log; echo "unit_executor: 0 passed, 1 failed"; exit 1; }

# the testbench prints the summary line and exits non-zero on any failure
test-unit_executor: $(UNIT_EXECUTOR_DIR)/Vtb_executor
	@$(UNIT_EXECUTOR_DIR)/Vtb_executor +verilator+rand+reset+2 \
	  +verilator+seed+$(UNIT_EXECUTOR_SEED) +seed=$(UNIT_EXECUTOR_SEED) \
	  > $(UNIT_EXECUTOR_DIR)/run.log 2>&1; status=$$?; \
	  grep -E "^(PASS|FAIL|  )" $(UNIT_EXECUTOR_DIR)/run.log; \
	  grep -E "%Error|Assertion failed" $(UNIT_EXECUTOR_DIR)/run.log | head -20; \
	  if ! grep -q "^unit_executor: " $(UNIT_EXECUTOR_DIR)/run.log; then \
	    echo "unit_executor: 0 passed, 1 failed"; exit 1; fi; \
	  grep "^unit_executor: " $(UNIT_EXECUTOR_DIR)/run.log; exit $$status
