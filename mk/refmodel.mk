# transaction-level reference model and its self-test

# the testbench fragments include this one too
ifndef REFMODEL_MK
REFMODEL_MK := 1

REFMODEL_SRC := dv/model/cpf_model.c dv/model/cpf_model_score.c dv/model/cpf_model_dpi.c
REFMODEL_SV := dv/tb/cpf_tb_refmodel.sv
REFMODEL_HDR := dv/model/cpf_model.h dv/model/cpf_model_state.h sw/include/cpf_regs.h
REFMODEL_VFLAGS := -CFLAGS -I$(CURDIR)/dv/model -CFLAGS -I$(CURDIR)/sw/include -CFLAGS -O2

REFMODEL_BUILD := build/refmodel
REFMODEL_CC ?= gcc
REFMODEL_CFLAGS := -std=c99 -O2 -Wall -Wextra -pedantic -Idv/model -Isw/include

UNIT_TESTS += test-model_selftest

.PHONY: test-model_selftest

$(REFMODEL_BUILD)/model_selftest: dv/model/cpf_model_selftest.c dv/model/cpf_model.c \
    dv/model/cpf_model_score.c $(REFMODEL_HDR)
	@mkdir -p $(@D)
	$(REFMODEL_CC) $(REFMODEL_CFLAGS) dv/model/cpf_model_selftest.c dv/model/cpf_model.c \
	  dv/model/cpf_model_score.c -o $@

test-model_selftest: $(REFMODEL_BUILD)/model_selftest
	@$(REFMODEL_BUILD)/model_selftest

endif
