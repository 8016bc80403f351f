UNIT_TESTS += test-unit_detector

DETECTOR_BUILD_DIR := $(BUILD)/detector
DETECTOR_RTL := rtl/cpf_pkg.sv rtl/cpf_detector_fifo.sv rtl/cpf_detector_build.sv \
	rtl/cpf_detector_walk.sv rtl/cpf_corr_detector.sv
DETECTOR_DV := dv/chk/cpf_corr_detector_chk.sv dv/unit/detector/tb_detector.sv \
	dv/unit/detector/detector_model.c
DETECTOR_CONFIGS := w8_n8 w8_n16 w8_n32 w4_n16
DETECTOR_TESTS := overwrite:1 chain:1 trap:1 flush:1 asid:1 burst:1 full:1 invalidate:1 \
	random:1 random:2 random:3 random:4
DETECTOR_VFLAGS := --binary --timing --assert --x-initial unique --x-assign unique -Wno-fatal \
	--build-jobs 4

# configuration names read w<COMMIT_WIDTH>_n<NODE_ENTRIES>
$(DETECTOR_BUILD_DIR)/%/Vtb_detector: $(DETECTOR_RTL) $(DETECTOR_DV) mk/unit_detector.mk
	@mkdir -p $(@D)
	@verilator $(DETECTOR_VFLAGS) --top-module tb_detector --Mdir $(@D)/obj \
	  -GCOMMIT_WIDTH=$(patsubst w%,%,$(word 1,$(subst _, ,$*))) \
	  -GNODE_ENTRIES=$(patsubst n%,%,$(word 2,$(subst _, ,$*))) \
	  $(abspath $(DETECTOR_RTL) $(DETECTOR_DV)) > $(@D)/build.log 2>&1 \
	  || (tail -n 20 $(@D)/build.log; exit 1)
	@cp $(@D)/obj/Vtb_detector $@

.PHONY: test-unit_detector
test-unit_detector:
	@pass=0; fail=0; \
	for config in $(DETECTOR_CONFIGS); do \
	  if $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	      $(DETECTOR_BUILD_DIR)/$$config/Vtb_detector; then \
	    for test in $(DETECTOR_TESTS); do \
	      name=$${test%%:*}; seed=$${test##*:}; \
	      log=$(DETECTOR_BUILD_DIR)/$$config/$$name.$$seed.log; \
	      timeout 600 $(DETECTOR_BUILD_DIR)/$$config/Vtb_detector +TEST=$$name +SEED=$$seed \
	        +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1; \
	      if grep -q "^TEST $$name PASS" $$log; then \
	        pass=$$((pass + 1)); \
	      else \
	        fail=$$((fail + 1)); \
	        echo "unit_detector: $$config $$name seed $$seed failed, see $$log"; \
	      fi; \
	    done; \
	  else \
	    fail=$$((fail + $(words $(DETECTOR_TESTS)))); \
	    echo "unit_detector: $$config did not build"; \
	  fi; \
	done; \
	echo "unit_detector: $$pass passed, $$fail failed"; \
	test $$fail -eq 0
TEST_BUILDS += $(foreach config,$(DETECTOR_CONFIGS),$(DETECTOR_BUILD_DIR)/$(config)/Vtb_detector)
