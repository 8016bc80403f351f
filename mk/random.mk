# constrained-random top-level test, run by the directed testbench

# the seeds of make test; make test TEST=random SEED=n runs one seed
# 17, 31, 42 and 55 reach drop crosses of the correlation requesters that the first 16 miss, 108
# roots the block's trees at the later lane of a list kernel while the model's own tree is unsure,
# 112 captures a friendly trigger from an entry that only unsure trees wrote, 106 replaces an
# offset histogram entry that the block keeps, and 109 and 110 look up two entries of one cPC
# that only unsure trees wrote while the block holds one
RANDOM_SEEDS ?= 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16 17 31 42 55 106 108 109 110 112
RANDOM_RUNS := $(addprefix random-s,$(RANDOM_SEEDS))

# The seeds of make test run shorter than a seed run alone, to keep their share of the
# CI time. A plusarg in RANDOM_ARGS comes first on the command line, so it wins.
RANDOM_LIST_ARGS ?= +RANDOM_INSNS=50000

# weights and length as plusargs, for example RANDOM_ARGS="+W_FLUSH=40 +RANDOM_INSNS=200000"
RANDOM_ARGS ?=

DIRECTED_TESTS += $(addprefix test-,$(RANDOM_RUNS))

.PHONY: test-random $(addprefix test-,$(RANDOM_RUNS))

# one result line per seed, with the seed's counts
define random_run
	@log=$(DIRECTED_BUILD)/random-s$(1).log; \
	$(DIRECTED_BIN) +TEST=random +SEED=$(1) +verilator+rand+reset+2 +verilator+seed+$(1) \
	  $(RANDOM_ARGS) $(2) > $$log 2>&1; \
	rc=$$?; \
	grep -E "^random measured" $$log || true; \
	if [ $$rc -eq 0 ] && grep -qx "random: PASS" $$log; then \
	  echo "random seed $(1): PASS"; \
	elif grep -qE "^random: FAIL" $$log; then \
	  echo "random seed $(1): $$(grep -E '^random: FAIL' $$log | head -n 1)"; exit 1; \
	else \
	  echo "random seed $(1): FAIL simulation ended without a result (exit $$rc, log $$log)"; exit 1; \
	fi
endef

$(addprefix test-,$(RANDOM_RUNS)): test-random-s%: $(DIRECTED_BIN)
	$(call random_run,$*,$(RANDOM_LIST_ARGS))

test-random: $(DIRECTED_BIN)
	$(call random_run,$(SEED),)
