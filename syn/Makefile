SHELL := /bin/bash
PROJECT_ROOT := $(abspath ..)
TOP ?= ht_top
PNR_SIZE ?= full
WORK := $(PROJECT_ROOT)/build/$(if $(filter ht_top,$(TOP)),syn,syn_$(TOP))$(if $(filter full,$(PNR_SIZE)),,_$(PNR_SIZE))
PYTHON ?= python3
NUM_CORES ?= 4

export TMPDIR := /tmp

# units past 40,000 cells are laid out from a copy of the package with reduced sizes
ifeq ($(PNR_SIZE),full)
HT_PKG := $(PROJECT_ROOT)/rtl/ht_pkg.sv
HT_FILES := $(PROJECT_ROOT)/rtl/ht.f
PACKAGE_COPY :=
else
HT_PKG := $(WORK)/ht_pkg.sv
HT_FILES := $(WORK)/ht.f
PACKAGE_COPY := $(HT_PKG)
endif

ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/config.mk \
	WORK_HOME=$(WORK) PROJECT_ROOT=$(PROJECT_ROOT) TOP=$(TOP) NUM_CORES=$(NUM_CORES) HT_PKG=$(HT_PKG)

.PHONY: synth gate-flops layout pnr pnr-check pnr-table power clean flow-home

flow-home:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }

$(WORK)/ht_pkg.sv: $(PROJECT_ROOT)/rtl/ht_pkg.sv $(PROJECT_ROOT)/rtl/ht.f pnr/reduce_pkg.py
	$(PYTHON) pnr/reduce_pkg.py --size $(PNR_SIZE) --out $(HT_PKG) --files $(HT_FILES)

# synthesis, then timing of the netlist before placement at the slow corner
synth: flow-home $(PACKAGE_COPY)
	$(ORFS) synth
	SYNTH_REPORT=$(WORK)/synth_report.txt SYNTH_PATHS=$(WORK)/synth_paths.txt \
	  SYNTH_GATES=$(WORK)/synth_gates.txt \
	  $(ORFS) run RUN_SCRIPT=$(CURDIR)/synth_timing.tcl RUN_LOG_NAME_STEM=1_3_synth_timing
	@cat $(WORK)/synth_report.txt
	$(MAKE) --no-print-directory gate-flops

# FLOPS of every ht_clkgate against the flops behind its cell, after make synth
gate-flops: $(PACKAGE_COPY)
	$(PYTHON) gate_flops.py --top $(TOP) --files $(HT_FILES) \
	  --gates $(WORK)/synth_gates.txt | tee $(WORK)/synth_gate_flops.txt; exit $${PIPESTATUS[0]}

# stock flow from synthesis to the final report
layout: flow-home $(PACKAGE_COPY)
	$(ORFS) finish

# routed nets and slack per corner of the final database, then the pass or fail verdict
pnr-check: flow-home
	PNR_REPORT=$(WORK)/pnr_corners.txt $(ORFS) run RUN_SCRIPT=$(CURDIR)/pnr/corners.tcl \
	  RUN_LOG_NAME_STEM=6_3_corners
	$(PYTHON) pnr/check_pnr.py --work $(WORK) --design $(TOP) | tee $(WORK)/pnr_check.txt; \
	  exit $${PIPESTATUS[0]}

# one row for every unit whose layout has started, with its verdict
pnr-table:
	$(PYTHON) pnr/check_pnr.py --table $(PROJECT_ROOT)/build

pnr: layout
	$(MAKE) pnr-check

# power of the netlist of make synth with the activity of an rtl simulation, mapped onto the
# outputs of its flops, clock gates and macros
RESULTS := $(WORK)/results/asap7/$(TOP)/base
POWER_PERIOD := $(shell awk '$$2 == "clk_period" { print $$3 }' constraint.sdc)
POWER_OUT := $(WORK)/power/$(basename $(notdir $(POWER_SAIF)))

power: flow-home
	@test -f $(RESULTS)/1_synth.odb -a -f $(RESULTS)/1_2_yosys.v \
	  || { echo "no netlist in $(RESULTS), run make synth"; exit 1; }
	@test -f "$(POWER_SAIF)" -a -f "$(POWER_LOG)" \
	  || { echo "no activity file '$(POWER_SAIF)' or log '$(POWER_LOG)'"; exit 1; }
	@mkdir -p $(POWER_OUT)
	$(PYTHON) saif_netlist.py --rtl-saif $(POWER_SAIF) --log $(POWER_LOG) --scope ht_tb/u_dut \
	  --netlist $(RESULTS)/1_2_yosys.v --top $(TOP) --period $(POWER_PERIOD) \
	  --out $(POWER_OUT)/activity.saif --unmatched $(POWER_OUT)/unmatched.txt \
	  | tee $(POWER_OUT)/map.txt; exit $${PIPESTATUS[0]}
	POWER_ACTIVITY=$(POWER_OUT)/activity.saif POWER_SOURCE=$(notdir $(POWER_SAIF)) \
	  POWER_PERIOD=$(POWER_PERIOD) POWER_REPORT=$(POWER_OUT)/report.txt \
	  $(ORFS) run RUN_SCRIPT=$(CURDIR)/power.tcl RUN_LOG_NAME_STEM=1_4_power
	$(PYTHON) power_summary.py --map $(POWER_OUT)/map.txt --report $(POWER_OUT)/report.txt \
	  --period $(POWER_PERIOD) | tee $(POWER_OUT)/summary.txt; exit $${PIPESTATUS[0]}

clean:
	rm -rf $(WORK)
