PROJECT_ROOT := $(abspath ..)
TOP ?= ht_top
WORK := $(PROJECT_ROOT)/build/$(if $(filter ht_top,$(TOP)),syn,syn_$(TOP))

export TMPDIR := /tmp

ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk \
	WORK_HOME=$(WORK) PROJECT_ROOT=$(PROJECT_ROOT) TOP=$(TOP) NUM_CORES=4

.PHONY: synth clean

# synthesis, then timing of the netlist before placement at the slow corner
synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(ORFS) synth
	SYNTH_REPORT=$(WORK)/synth_report.txt SYNTH_PATHS=$(WORK)/synth_paths.txt \
	  $(ORFS) run RUN_SCRIPT=$(CURDIR)/synth_timing.tcl RUN_LOG_NAME_STEM=1_3_synth_timing
	@cat $(WORK)/synth_report.txt

clean:
	rm -rf $(WORK)
