PROJECT_ROOT := $(abspath ..)
WORK := $(PROJECT_ROOT)/build/syn
ORFS = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk \
	WORK_HOME=$(WORK) PROJECT_ROOT=$(PROJECT_ROOT) NUM_CORES=$(shell nproc)

.PHONY: synth

# synthesis and a timing report of the netlist before placement
synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	TMPDIR=/tmp $(ORFS) synth
	TMPDIR=/tmp PROJECT_ROOT=$(PROJECT_ROOT) WORK=$(WORK) PLATFORM_DIR=$(FLOW_HOME)/platforms/asap7 \
	  sta -no_init -exit $(CURDIR)/synth_timing.tcl | tee $(WORK)/synth_timing.rpt
