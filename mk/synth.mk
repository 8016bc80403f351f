# synthesis of the whole design and the gate-level checks of its netlist

SYNTH_WORK = $(or $(SYNTH_DIR),$(or $(TMPDIR),/tmp)/cpf-synth)

.PHONY: synth gates boundary

synth:
	syn/synth.sh $(SYNTH_WORK)

# the netlist of the last make synth in SYNTH_WORK, at the default parameters
gates:
	VERILATOR=$(VERILATOR) syn/gates.sh $(SYNTH_WORK) $(BUILD)/gates

# the unit boundary table of the layouts, from the netlist of the last make synth in SYNTH_WORK
boundary:
	syn/unit_boundary.py $(SYNTH_WORK) syn/unit_boundary.tsv
