SHELL := /bin/bash
PROJECT_ROOT := $(abspath ..)
TOP ?= ht_top
PNR_SIZE ?= full
PYTHON ?= python3
NUM_CORES ?= 4

# Parents hold their children as hard blocks. Each child is laid out first in its own work folder,
# at the size of its parent, and enters the parent as a LEF abstract and a Liberty model per
# corner. A block holds no blocks itself, so ht_sclcore takes the ranks and the logic of ht_sclnode.
# FLAT=1 takes a parent flat, in a work folder of its own.
BLOCKS_ht_sclnode := ht_sclrank
BLOCKS_ht_sclcore := ht_scllane ht_sclpay ht_sclseq ht_sclline ht_sclrank
BLOCK_UNITS := $(sort $(BLOCKS_ht_sclnode) $(BLOCKS_ht_sclcore))
$(foreach unit,$(BLOCK_UNITS),$(if $(BLOCKS_$(unit)),$(error block $(unit) holds blocks)))
FLAT ?= 0
BLOCKS := $(if $(filter 1,$(FLAT)),,$(BLOCKS_$(TOP)))

# stage that the abstract of a block is written from, 6_final after a passed layout. An earlier
# stage takes the block only that far, for a trial of its parent. Pins are placed from 3_place on.
BLOCK_STAGE ?= 6_final

unit_work = $(PROJECT_ROOT)/build/$(if $(filter ht_top,$(1)),syn,syn_$(1))$(if $(filter full,$(PNR_SIZE)),,_$(PNR_SIZE))
unit_results = $(call unit_work,$(1))/results/asap7/$(1)/base
WORK := $(call unit_work,$(TOP))$(if $(and $(filter 1,$(FLAT)),$(BLOCKS_$(TOP))),_flat)
RESULTS := $(WORK)/results/asap7/$(TOP)/base
ABSTRACTS := $(foreach block,$(BLOCKS),$(call unit_results,$(block))/$(block))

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
	WORK_HOME=$(WORK) PROJECT_ROOT=$(PROJECT_ROOT) TOP=$(TOP) NUM_CORES=$(NUM_CORES) HT_PKG=$(HT_PKG) \
	HT_BLOCKS="$(ABSTRACTS)" HT_BLOCK_UNIT=$(if $(filter $(TOP),$(BLOCK_UNITS)),1,0) HT_SYN_DIR=$(CURDIR)

# name and flop count of every block, read when a recipe runs
BLOCK_FLOPS = $(foreach block,$(BLOCKS),$(block) $$(cat $(call unit_work,$(block))/block_flops.txt))

.PHONY: synth gate-flops pin-die layout stage pnr pnr-check pnr-table power clean flow-home blocks block \
	abstract budget-table FORCE

flow-home:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }

# The flow follows constraint.sdc but not the budget table that it sources. A newer table
# removes the clock period that the flow derives from the SDC, so synthesis runs again.
budget-table:
	@if [ budgets.tcl -nt $(RESULTS)/clock_period.txt ]; then rm -f $(RESULTS)/clock_period.txt; fi

$(WORK)/ht_pkg.sv: $(PROJECT_ROOT)/rtl/ht_pkg.sv $(PROJECT_ROOT)/rtl/ht.f pnr/reduce_pkg.py
	$(PYTHON) pnr/reduce_pkg.py --size $(PNR_SIZE) --out $(HT_PKG) --files $(HT_FILES)

# children first, each to its abstract
blocks:
	@for block in $(BLOCKS); do \
	  $(MAKE) --no-print-directory block TOP=$$block FLAT=0 || exit 1; \
	done

block: flow-home budget-table $(PACKAGE_COPY)
ifeq ($(BLOCK_STAGE),6_final)
	$(MAKE) --no-print-directory pnr
else
	$(ORFS) $(RESULTS)/$(BLOCK_STAGE).odb
endif
	$(MAKE) --no-print-directory abstract

# rewritten only on a change of stage, so that an unchanged abstract leaves its parent up to date
$(WORK)/abstract_stage.txt: FORCE
	@echo $(BLOCK_STAGE) | cmp -s - $@ || echo $(BLOCK_STAGE) > $@

abstract: $(RESULTS)/$(TOP).lef

$(RESULTS)/$(TOP).lef: $(RESULTS)/$(BLOCK_STAGE).odb $(WORK)/abstract_stage.txt
	rm -f $(WORK)/block_flops.txt
	$(ORFS) do-generate_abstract ABSTRACT_SOURCE=$(BLOCK_STAGE)
	@for corner in WC BC; do \
	  test -s $(RESULTS)/$(TOP)_$$corner.lib || { echo "no $(TOP)_$$corner.lib"; exit 1; }; \
	done
	BLOCK_FLOPS=$(WORK)/block_flops.txt $(ORFS) run RUN_SCRIPT=$(CURDIR)/pnr/block_flops.tcl \
	  ABSTRACT_SOURCE=$(BLOCK_STAGE) RUN_LOG_NAME_STEM=block_flops
	@test -s $(WORK)/block_flops.txt || { echo "no flop count of $(TOP)"; exit 1; }

# synthesis, then timing of the netlist before placement at the slow corner
synth: flow-home budget-table $(PACKAGE_COPY) blocks
	$(ORFS) synth
	SYNTH_REPORT=$(WORK)/synth_report.txt SYNTH_PATHS=$(WORK)/synth_paths.txt \
	  SYNTH_GATES=$(WORK)/synth_gates.txt HT_BLOCK_FLOPS="$(BLOCK_FLOPS)" \
	  $(ORFS) run RUN_SCRIPT=$(CURDIR)/synth_timing.tcl RUN_LOG_NAME_STEM=1_3_synth_timing
	@cat $(WORK)/synth_report.txt
	$(MAKE) --no-print-directory gate-flops

# FLOPS of every ht_clkgate against the flops behind its cell, after make synth
gate-flops: $(PACKAGE_COPY)
	$(PYTHON) gate_flops.py --top $(TOP) --files $(HT_FILES) --gates $(WORK)/synth_gates.txt \
	  $(foreach block,$(BLOCKS),--block $(block)) | tee $(WORK)/synth_gate_flops.txt; \
	  exit $${PIPESTATUS[0]}

# die size from the port bits of the netlist, read by config.mk in the steps after synthesis
pin-die: flow-home
	$(ORFS) run RUN_SCRIPT=$(CURDIR)/pnr/pin_die.tcl RUN_LOG_NAME_STEM=1_4_pin_die

# stock flow from synthesis to the final report
layout: flow-home budget-table $(PACKAGE_COPY) blocks
	$(ORFS) synth
	$(MAKE) --no-print-directory pin-die
	$(ORFS) finish

# the stock flow up to one of its stages (STAGE=3_3_place_gp), for a trial of a floorplan. The
# abstracts of the blocks must already be written. A changed die is taken only by stages that
# are removed first, because the flow does not track pin_die.mk.
stage: flow-home budget-table $(PACKAGE_COPY)
	@test -n "$(STAGE)" || { echo "STAGE is not set"; exit 1; }
	$(ORFS) synth
	$(MAKE) --no-print-directory pin-die
	$(ORFS) $(RESULTS)/$(STAGE).odb

# routed nets and slack per corner of the final database, then the pass or fail verdict
pnr-check: flow-home
	PNR_REPORT=$(WORK)/pnr_corners.txt $(ORFS) run RUN_SCRIPT=$(CURDIR)/pnr/corners.tcl \
	  RUN_LOG_NAME_STEM=6_3_corners
	@printf '%s\n' $(foreach block,$(BLOCKS),$(call unit_work,$(block))) | grep . > $(WORK)/blocks.txt \
	  || true
	$(PYTHON) pnr/check_pnr.py --work $(WORK) --design $(TOP) | tee $(WORK)/pnr_check.txt; \
	  exit $${PIPESTATUS[0]}

# one row for every unit whose layout has started, with its verdict
pnr-table:
	$(PYTHON) pnr/check_pnr.py --table $(PROJECT_ROOT)/build

pnr: layout
	$(MAKE) pnr-check

# power of the netlist of make synth with the activity of an rtl simulation, mapped onto the
# outputs of its flops, clock gates and macros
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
