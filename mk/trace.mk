# kernel traces from Spike commit logs

# tb.mk includes this fragment too, and it sorts first
ifndef TRACE_MK
TRACE_MK := 1

TRACE_KERNELS := csr_spmv bfs linked_list ptr_array hash_chain cond_gather
KERNEL ?= csr_spmv

KERNEL_DIR := dv/tests/cases/kernels
TRACE_DIR := build/traces
TRACE_SCRIPT := dv/scripts/spike_trace.py

RISCV_CC ?= riscv64-unknown-elf-gcc
SPIKE ?= spike
DTC ?= dtc
PYTHON ?= python3

KERNEL_CFLAGS := -O2 -march=rv64gc -mabi=lp64d -mcmodel=medany -ffreestanding -fno-builtin \
  -fno-tree-loop-distribute-patterns -nostdlib -nostartfiles -Wall -Werror
KERNEL_COMMON := $(KERNEL_DIR)/crt0.S $(KERNEL_DIR)/kernel.h $(KERNEL_DIR)/kernel.ld

ifneq ($(filter $(KERNEL),$(TRACE_KERNELS)),$(KERNEL))
$(error KERNEL=$(KERNEL) is not one of: $(TRACE_KERNELS))
endif

.PHONY: trace traces trace-tools
.PRECIOUS: $(TRACE_DIR)/%.elf

trace: $(TRACE_DIR)/$(KERNEL).trace

traces: $(TRACE_KERNELS:%=$(TRACE_DIR)/%.trace)

# Spike builds its device tree with dtc, so dtc is checked with the others
trace-tools:
	@for tool in $(RISCV_CC) $(SPIKE) $(DTC) $(PYTHON); do \
	  command -v $$tool >/dev/null 2>&1 || { \
	    echo "error: $$tool not found (apt: gcc-riscv64-unknown-elf device-tree-compiler, pip: spike)" >&2; \
	    exit 1; }; \
	done

$(TRACE_DIR)/%.elf: $(KERNEL_DIR)/%.c $(KERNEL_COMMON) | trace-tools
	@mkdir -p $(@D)
	$(RISCV_CC) $(KERNEL_CFLAGS) -T $(KERNEL_DIR)/kernel.ld $(KERNEL_DIR)/crt0.S $< -o $@

# the log is large and only an intermediate, so it goes once converted
$(TRACE_DIR)/%.trace: $(TRACE_DIR)/%.elf $(TRACE_SCRIPT) | trace-tools
	$(SPIKE) --isa=rv64gc --log=$(TRACE_DIR)/$*.log --log-commits $<
	$(PYTHON) $(TRACE_SCRIPT) $(TRACE_DIR)/$*.log $@.tmp
	@rm -f $(TRACE_DIR)/$*.log
	@mv $@.tmp $@

endif
