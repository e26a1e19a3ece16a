SHELL := /bin/bash
BUILD ?= build
PYTHON ?= python3
JOBS ?= $(shell nproc)
VERILATOR ?= verilator

RTL_F := rtl/ht.f
RTL := $(shell cat $(RTL_F))
REF := dv/ref/ht_ref_pkg.sv
TB_F := dv/tb/tb.f
TB := $(filter %.sv,$(shell cat $(TB_F) 2>/dev/null)) $(wildcard dv/tb/*.svh)
CASES := $(wildcard dv/tests/cases/*.case)
RANDOM_SEEDS := 1 2 3
SOAK_SEEDS := 11 12 13
SOAK_JOBS := 6
VECTORS := $(patsubst dv/tests/cases/%.case,$(BUILD)/vectors/%.vec,$(CASES)) \
	$(foreach s,$(RANDOM_SEEDS),$(BUILD)/vectors/random_$(s).vec) \
	$(foreach s,$(SOAK_SEEDS),$(BUILD)/vectors/soak_$(s).vec)
TABLES := $(BUILD)/vectors/tables.txt

# builds: default (cache and adaptive list) and base (neither)
BUILDS := default base
PARAMS_default := -GCACHE_EN=1 -GADAPTIVE_EN=1
PARAMS_base := -GCACHE_EN=0 -GADAPTIVE_EN=0

# The C++ is grouped into a fixed number of files, not one per build job, so the objects do not
# depend on JOBS and a mutant build takes every object its fault leaves unchanged (the flags
# are repeated in dv/mutants/run_mutants.py).
VFLAGS := --binary --timing --assert -Wno-fatal --x-initial unique --x-assign unique \
	-O2 --output-groups 8 --build-jobs $(JOBS) -MAKEFLAGS 'OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1'
UNITS := frozen pmsort sclnode sclcore ccecache ratercv

# units that layout takes at the small package size (syn/pnr/reduce_pkg.py) are also tested there,
# and so is the core, which sums a repetition node in several chunks only below PE 32
SMALL := $(BUILD)/pkg_small
SMALL_UNITS := frozen ratercv sclcore
SMALL_TABLES := $(BUILD)/vectors/tables_small.txt
SMALL_BUILDS := $(foreach u,$(SMALL_UNITS),$(BUILD)/unit_$(u)_small/Vtb)

.PHONY: all lint elab test vectors pytest sim unit builds coverage formal mutants synth pnr pnr-table \
	gates gates-top gates-top-tools xcheck xcheck-tools FORCE power gate-use bler crosscheck clean

all: lint elab test

$(BUILD)/vectors/%.vec: dv/tests/cases/%.case dv/vectors/gen_vectors.py dv/vectors/ht_code.py
	@mkdir -p $(@D)
	$(PYTHON) dv/vectors/gen_vectors.py $< $@

$(BUILD)/vectors/random_%.vec: dv/vectors/gen_vectors.py dv/vectors/ht_code.py
	@mkdir -p $(@D)
	$(PYTHON) dv/vectors/gen_vectors.py --random $* $@

$(BUILD)/vectors/soak_%.vec: dv/vectors/gen_vectors.py dv/vectors/ht_code.py
	@mkdir -p $(@D)
	$(PYTHON) dv/vectors/gen_vectors.py --random $* $@ --jobs $(SOAK_JOBS)

$(TABLES): dv/vectors/dump_tables.py dv/vectors/ht_code.py
	@mkdir -p $(@D)
	$(PYTHON) dv/vectors/dump_tables.py $@

$(SMALL)/ht_pkg.sv: rtl/ht_pkg.sv $(RTL_F) syn/pnr/reduce_pkg.py
	$(PYTHON) syn/pnr/reduce_pkg.py --size small --out $@ --files $(SMALL)/ht.f

$(SMALL_TABLES): dv/vectors/dump_tables.py dv/vectors/ht_code.py $(SMALL)/ht_pkg.sv
	@mkdir -p $(@D)
	$(PYTHON) dv/vectors/dump_tables.py $@ --package $(SMALL)/ht_pkg.sv

vectors: $(VECTORS) $(TABLES) $(SMALL_TABLES)

# lint: verilator and slang on each shipped build
lint:
	@for b in $(BUILDS); do \
	  p=$$( [ $$b = default ] && echo "$(PARAMS_default)" || echo "$(PARAMS_base)" ); \
	  echo "verilator lint, $$b build"; \
	  $(VERILATOR) --lint-only -Wall $$p rtl/ht.vlt -f $(RTL_F) --top-module ht_top || exit 1; \
	  echo "slang, $$b build"; \
	  slang -q --top ht_top $$p -f $(RTL_F) || exit 1; \
	done

# elab: yosys reads the whole design and finds no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	@for b in $(BUILDS); do \
	  p=$$( [ $$b = default ] && echo "-G CACHE_EN=1 -G ADAPTIVE_EN=1" || echo "-G CACHE_EN=0 -G ADAPTIVE_EN=0" ); \
	  echo "yosys elaboration, $$b build"; \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$$b.log -p "read_slang -D SYNTHESIS --top ht_top $$p $(RTL) syn/stubs.sv; \
	    hierarchy -check -top ht_top; proc; flatten; opt_expr -mux_undef; opt_clean; \
	    check -assert -nolatches; write_json $(BUILD)/elab/$$b.json" \
	    || { echo "elab failed, see $(BUILD)/elab/$$b.log"; exit 1; }; \
	  $(PYTHON) dv/check_elab.py $(BUILD)/elab/$$b.json || exit 1; \
	done

pytest:
	$(PYTHON) -m pytest -q dv/vectors

# top-level simulation builds
$(BUILD)/sim_%/Vht_tb: $(RTL) $(REF) $(TB) $(TB_F)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) $(PARAMS_$*) -Mdir $(@D) -f $(RTL_F) $(REF) -f $(TB_F) \
	  --top-module ht_tb -o Vht_tb > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

# unit testbenches
$(BUILD)/unit_%/Vtb: dv/unit/tb_%.sv dv/unit/tb_%.f $(RTL) $(REF)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) -Mdir $(@D) -f $(RTL_F) $(REF) -f dv/unit/tb_$*.f \
	  --top-module tb_$* -o Vtb > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

$(BUILD)/unit_%_small/Vtb: dv/unit/tb_%.sv dv/unit/tb_%.f $(SMALL)/ht_pkg.sv $(RTL) $(REF)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) -Mdir $(@D) -f $(SMALL)/ht.f $(REF) -f dv/unit/tb_$*.f \
	  --top-module tb_$* -o Vtb > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

$(BUILD)/ref_tb/Vtb: dv/ref/tb_ref.sv dv/ref/tb_ref.f $(REF) dv/tb/ht_tb_pkg.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) -Mdir $(@D) -f dv/ref/tb_ref.f --top-module tb_ref -o Vtb \
	  > $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; exit 1; }

$(BUILD)/tests.txt: dv/tests/testlist.txt Makefile
	@mkdir -p $(@D)
	@{ echo "ref.selftest $(BUILD)/ref_tb/Vtb +TEST=ref_selftest +VEC=$(BUILD)/vectors/smoke.vec"; \
	   echo "ref.noise $(BUILD)/ref_tb/Vtb +TEST=ref_noise +VEC=$(BUILD)/vectors/smoke.vec"; \
	   echo "ref.line $(BUILD)/ref_tb/Vtb +TEST=ref_line +VEC=$(BUILD)/vectors/smoke.vec"; \
	   echo "ref.crc_fail $(BUILD)/ref_tb/Vtb +TEST=ref_crc_fail +VEC=$(BUILD)/vectors/smoke.vec"; \
	   echo "ref.neighbour $(BUILD)/ref_tb/Vtb +TEST=ref_neighbour +VEC=$(BUILD)/vectors/neighbour_rnti.vec"; \
	   echo "ref.abort_depth $(BUILD)/ref_tb/Vtb +TEST=ref_abort_depth +VEC=$(BUILD)/vectors/abort_depth.vec"; \
	   for u in $(UNITS); do \
	     echo "unit.$$u $(BUILD)/unit_$$u/Vtb +TABLES=$(TABLES) +verilator+rand+reset+2 +verilator+seed+1"; \
	   done; \
	   for u in $(SMALL_UNITS); do \
	     echo "unit.$${u}_small $(BUILD)/unit_$${u}_small/Vtb +TABLES=$(SMALL_TABLES) +verilator+rand+reset+2 +verilator+seed+1"; \
	   done; \
	   grep -v '^\s*#' dv/tests/testlist.txt | grep -v '^\s*$$' | while read name args; do \
	     for b in $(BUILDS); do \
	       echo "$$b.$$name $(BUILD)/sim_$$b/Vht_tb +TEST=$$name $$args +verilator+rand+reset+2 +verilator+seed+7"; \
	     done; \
	   done; } > $@

sim: vectors $(BUILD)/ref_tb/Vtb $(foreach b,$(BUILDS),$(BUILD)/sim_$(b)/Vht_tb) $(foreach u,$(UNITS),$(BUILD)/unit_$(u)/Vtb) $(SMALL_BUILDS) $(BUILD)/tests.txt
	$(PYTHON) dv/run_tests.py --list $(BUILD)/tests.txt --logs $(BUILD)/logs --jobs $(JOBS)

test: pytest sim

# coverage: the default build with line, branch and user coverage runs the test list, then the
# merged data is held to the line and branch target and the test plan's cover points
COV := $(BUILD)/cov

$(COV)/sim/Vht_tb: $(RTL) $(REF) $(TB) $(TB_F)
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --coverage-line --coverage-user $(PARAMS_default) -Mdir $(@D) \
	  -f $(RTL_F) $(REF) -f $(TB_F) --top-module ht_tb -o Vht_tb > $(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; exit 1; }

# every simulation build, so that CI can compile them all before any stage runs its tests
builds: $(BUILD)/ref_tb/Vtb $(foreach b,$(BUILDS),$(BUILD)/sim_$(b)/Vht_tb) \
	$(foreach u,$(UNITS),$(BUILD)/unit_$(u)/Vtb) $(SMALL_BUILDS) $(COV)/sim/Vht_tb \
	$(foreach b,$(BUILDS),$(BUILD)/xcheck/$(b)/tap/Vht_tb)

coverage: vectors $(COV)/sim/Vht_tb
	@rm -rf $(COV)/data $(COV)/annotated && mkdir -p $(COV)/data
	@grep -v '^\s*#' dv/tests/testlist.txt | grep -v '^\s*$$' | while read name args; do \
	  echo "default.$$name $(COV)/sim/Vht_tb +TEST=$$name $$args +verilator+rand+reset+2 +verilator+seed+7 +verilator+coverage+file+$(COV)/data/$$name.dat"; \
	done > $(COV)/tests.txt
	@status=0; \
	$(PYTHON) dv/run_tests.py --list $(COV)/tests.txt --logs $(COV)/logs --jobs $(JOBS) || status=1; \
	verilator_coverage --write $(COV)/merged.dat $(COV)/data/*.dat || exit 1; \
	verilator_coverage --annotate $(COV)/annotated $(COV)/merged.dat > /dev/null || exit 1; \
	$(PYTHON) dv/cov/cov_report.py $(COV)/merged.dat --missed $(COV)/missed.txt || status=1; \
	exit $$status

# deliberate test bugs, each applied to a copy of rtl/ and run against its catching test
mutants: vectors $(foreach b,$(BUILDS),$(BUILD)/sim_$(b)/Vht_tb) $(foreach u,$(UNITS),$(BUILD)/unit_$(u)/Vtb)
	$(PYTHON) dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --build $(BUILD)/mutants \
	  --objects $(BUILD) --jobs $(JOBS)

# SymbiYosys proofs at reduced sizes and the structural checks of the bus ports
formal:
	$(PYTHON) formal/run_formal.py --build $(BUILD)/formal --jobs $(JOBS)

# outside CI
synth:
	$(MAKE) -C syn synth

# layout of one unit, see syn/config.mk
PNR_TOP ?= ht_bus
PNR_SIZE ?= full
pnr:
	$(MAKE) -C syn pnr TOP=$(PNR_TOP) PNR_SIZE=$(PNR_SIZE)

pnr-table:
	$(MAKE) -C syn pnr-table

# gate level: the ht_bus ports of one top-level test, replayed on the synthesized netlist of
# the laid-out ht_bus. The simulation has no delays, so the netlist before the clock tree is used.
GATES_TEST ?= target36
GATES_DIR := $(BUILD)/gates
GATES_NETLIST ?= $(BUILD)/syn_ht_bus/results/asap7/ht_bus/base/1_2_yosys.v
GATES_TAP := $(GATES_DIR)/$(GATES_TEST).tap
ASAP7_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

$(GATES_DIR)/tap/Vht_tb: $(RTL) $(REF) $(TB) $(TB_F) dv/gates/ht_bus_tap.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) $(PARAMS_default) -Mdir $(@D) -f $(RTL_F) $(REF) -f $(TB_F) \
	  dv/gates/ht_bus_tap.sv --top-module ht_tb -o Vht_tb > $(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; exit 1; }

# the recorded run checks every record against the model and leaves the cycle target to make test
$(GATES_TAP): $(GATES_DIR)/tap/Vht_tb vectors
	@args=$$(awk '$$1 == "$(GATES_TEST)" { $$1 = ""; print }' dv/tests/testlist.txt); \
	test -n "$$(awk '$$1 == "$(GATES_TEST)"' dv/tests/testlist.txt)" \
	  || { echo "$(GATES_TEST) is not in dv/tests/testlist.txt"; exit 1; }; \
	$(GATES_DIR)/tap/Vht_tb +TEST=$(GATES_TEST) $$args +TAP=$@.tmp +NO_CYCLE_TARGET \
	  +verilator+rand+reset+2 +verilator+seed+7 > $(GATES_DIR)/$(GATES_TEST).rtl.log 2>&1; \
	grep -q "^TEST $(GATES_TEST) PASS" $(GATES_DIR)/$(GATES_TEST).rtl.log \
	  || { tail -20 $(GATES_DIR)/$(GATES_TEST).rtl.log; exit 1; }
	mv $@.tmp $@

# from X, control outputs must be known after reset and equal the rtl's; from a random state
# of every flip-flop, every output must equal the rtl's. A flop left unknown by an edge in reset
# is set only where yosys proved that the edge gives it one value from every state, because
# zero-delay gates can keep X where the logic does not.
GATES_SIM = iverilog -g2012 -I dv/gates -s ht_gates_tb dv/gates/ht_gates_tb.sv \
	dv/gates/fakeram7_256x32.v $(GATES_NETLIST) $(ASAP7_MODELS)

gates: $(GATES_TAP)
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -f $(GATES_NETLIST) || { echo "no netlist $(GATES_NETLIST), run make pnr"; exit 1; }
	$(PYTHON) dv/gates/flop_init.py $(GATES_NETLIST) $(GATES_DIR)/flop_init.vh
	$(PYTHON) dv/gates/reset_proof.py $(GATES_NETLIST) $(GATES_DIR)/reset_proof.vh \
	  --liberty $(ASAP7_WC_LIBS) --model dv/gates/fakeram7_256x32.v --jobs $(JOBS)
	$(GATES_SIM) -DRESET_PROOF -I $(GATES_DIR) -o $(GATES_DIR)/sim_x > $(GATES_DIR)/iverilog_x.log 2>&1 \
	  || { tail -30 $(GATES_DIR)/iverilog_x.log; exit 1; }
	$(GATES_SIM) -DFLOP_INIT -I $(GATES_DIR) -o $(GATES_DIR)/sim_init > $(GATES_DIR)/iverilog_init.log 2>&1 \
	  || { tail -30 $(GATES_DIR)/iverilog_init.log; exit 1; }
	vvp -n $(GATES_DIR)/sim_x +TRACE=$(GATES_TAP) +CONTROL_ONLY > $(GATES_DIR)/$(GATES_TEST).x.log 2>&1 & \
	vvp -n $(GATES_DIR)/sim_init +TRACE=$(GATES_TAP) +VCD=$(GATES_DIR)/$(GATES_TEST).vcd \
	  > $(GATES_DIR)/$(GATES_TEST).init.log 2>&1; wait
	@tail -n 3 $(GATES_DIR)/$(GATES_TEST).x.log $(GATES_DIR)/$(GATES_TEST).init.log
	@grep -q "^GATES PASS" $(GATES_DIR)/$(GATES_TEST).x.log && \
	  grep -q "^GATES PASS" $(GATES_DIR)/$(GATES_TEST).init.log

# gate level of the whole block: top-level tests on the netlist of make synth in Verilator, and
# the reset from X in Icarus. Verilator takes no cell library, so yosys flattens the cells into
# plain logic from their Liberty functions; the clock gate and the macros have none and keep
# their models.
GATES_TOP_TESTS ?= smoke
GATES_TOP_DIR := $(BUILD)/gates_top
GATES_TOP_NETLIST ?= $(BUILD)/syn/results/asap7/ht_top/base/1_2_yosys.v
GATES_TOP_MODELS := dv/gates/asap7_icg.sv dv/gates/fakeram7_256x32.v dv/gates/fakeram_256x128.v
ASAP7_WC_LIBS = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_, \
	AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
	SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)

gates-top-tools:
	@test -n "$(FLOW_HOME)" || { echo "gates-top FAIL: FLOW_HOME is not set"; exit 1; }
	@for tool in yosys $(VERILATOR) iverilog vvp; do \
	  command -v $$tool > /dev/null || { echo "gates-top FAIL: $$tool not found"; exit 1; }; \
	done

$(GATES_TOP_NETLIST):
	@echo "gates-top FAIL: no netlist $@, run make synth"; exit 1

$(GATES_TOP_DIR)/ht_top_flat.v: $(GATES_TOP_NETLIST) $(GATES_TOP_MODELS) | gates-top-tools
	@mkdir -p $(@D)
	TMPDIR=/tmp yosys -q -l $(@D)/flatten.log -p "$(foreach lib,$(ASAP7_WC_LIBS),read_liberty \
	  -ignore_miss_func $(lib);) read_verilog -sv -lib $(GATES_TOP_MODELS); \
	  read_verilog $(GATES_TOP_NETLIST); hierarchy -check -top ht_top; flatten; opt_clean -purge; \
	  stat; write_verilog -noattr $@.tmp" > /dev/null \
	  || { tail -20 $(@D)/flatten.log; echo "gates-top FAIL: yosys flattening"; exit 1; }
	mv $@.tmp $@

# Verilator takes about 11 GB on the full netlist, so it exits before the C++ compile starts,
# and the compile runs without optimization to keep each compiler process small.
GATES_TOP_VFLAGS := --cc --exe --main --timing --assert -Wno-fatal --x-initial unique \
	--x-assign unique -O2

$(GATES_TOP_DIR)/sim/Vht_tb: $(GATES_TOP_DIR)/ht_top_flat.v $(GATES_TOP_MODELS) $(RTL_F) $(REF) $(TB) $(TB_F)
	@mkdir -p $(@D)
	$(VERILATOR) $(GATES_TOP_VFLAGS) -DHT_NETLIST -Mdir $(@D) $(filter %_pkg.sv,$(RTL)) $(REF) \
	  -f $(TB_F) $(GATES_TOP_MODELS) $< --top-module ht_tb -o Vht_tb > $(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; echo "gates-top FAIL: verilator build"; exit 1; }
	$(MAKE) -C $(@D) -f Vht_tb.mk -j $(JOBS) OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
	  >> $(@D)/build.log 2>&1 || { tail -30 $(@D)/build.log; echo "gates-top FAIL: C++ build"; exit 1; }

GATES_TOP_RESET = iverilog -g2012 -I dv/gates -s ht_top_reset_tb -o $(GATES_TOP_DIR)/reset_x \
	dv/gates/ht_top_reset_tb.sv dv/gates/fakeram7_256x32.v dv/gates/fakeram_256x128.v \
	$(GATES_TOP_NETLIST) $(ASAP7_MODELS)

gates-top: vectors $(GATES_TOP_DIR)/sim/Vht_tb | gates-top-tools
	@status=0; \
	for test in $(GATES_TOP_TESTS); do \
	  args=$$(awk -v t=$$test '$$1 == t { $$1 = ""; print }' dv/tests/testlist.txt); \
	  log=$(GATES_TOP_DIR)/$$test.log; \
	  if ! grep -q "^$$test\b" dv/tests/testlist.txt; then \
	    echo "gates-top FAIL: $$test is not in dv/tests/testlist.txt"; status=1; continue; \
	  fi; \
	  /usr/bin/time -f "%e s" -o $$log.time $(GATES_TOP_DIR)/sim/Vht_tb +TEST=$$test $$args \
	    +verilator+rand+reset+2 +verilator+seed+7 > $$log 2>&1; \
	  if grep -q "^TEST $$test PASS" $$log; then \
	    echo "gates-top $$test PASS (Verilator, random initial state, $$(cat $$log.time))"; \
	  else \
	    tail -5 $$log; echo "gates-top $$test FAIL, see $$log"; status=1; \
	  fi; \
	done; \
	log=$(GATES_TOP_DIR)/reset_x.log; \
	if $(GATES_TOP_RESET) > $(GATES_TOP_DIR)/iverilog.log 2>&1 && \
	   /usr/bin/time -f "%e s" -o $$log.time vvp -n $(GATES_TOP_DIR)/reset_x > $$log 2>&1 && \
	   grep -q "^RESET PASS" $$log; then \
	  echo "gates-top reset PASS (Icarus, from X, $$(cat $$log.time))"; \
	else \
	  tail -20 $(GATES_TOP_DIR)/iverilog.log $$log 2> /dev/null; \
	  echo "gates-top reset FAIL, see $$log"; status=1; \
	fi; \
	exit $$status

# 4-state check: the ht_top ports of a few top-level tests, recorded from the rtl in Verilator and
# replayed in Icarus on a generic yosys netlist of each build that starts from X. No pass may turn
# an x into a constant, so opt keeps don't-care bits and memory runs with -memx, which also skips
# memory_dff, because that pass drops the x of a table read out of range. dffunmap turns enables
# into multiplexers, because a flop of write_verilog holds its value on an unknown enable. Icarus
# looks up each signal of procedural code by a linear search of its scope, so the flops become
# instances of ht_xcheck_dff; inline, the flat netlist took 5 minutes to compile. Icarus resolves
# a net that has several drivers over its whole width on every change, so splitnets -driver cuts
# each vector at the bounds of its drivers; without it a replay ran six times slower.
# A run is a build and a test, longest first. smoke decodes at N 128, 256 and 512. both_errors
# adds a read error, lost records, job errors, a second job, noise-only candidates ended by the
# metric line and by a CRC abort, and list-8 reruns.
XCHECK_RUNS ?= default/both_errors base/both_errors default/smoke base/smoke
XCHECK_DIR := $(BUILD)/xcheck
XCHECK_MODELS := dv/gates/ht_xcheck_dff.v dv/gates/openroad_clkgate.v dv/gates/fakeram7_256x32.v \
	dv/gates/fakeram_256x128.v
XCHECK_SIMLIB = $(shell yosys-config --datdir 2> /dev/null)/simlib.v
XCHECK_TIMEOUT ?= 600

xcheck-tools:
	@for tool in yosys yosys-config $(VERILATOR) iverilog vvp timeout; do \
	  command -v $$tool > /dev/null || { echo "XCHECK FAIL: $$tool not found"; exit 1; }; \
	done
	@test -f $(XCHECK_SIMLIB) || { echo "XCHECK FAIL: no yosys simlib.v"; exit 1; }

$(XCHECK_DIR)/%/tap/Vht_tb: $(RTL) $(REF) $(TB) $(TB_F) dv/gates/ht_top_tap.sv | xcheck-tools
	@test -n "$(PARAMS_$*)" || { echo "XCHECK FAIL: $* is not a build ($(BUILDS))"; exit 1; }
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) $(PARAMS_$*) -Mdir $(@D) -f $(RTL_F) $(REF) -f $(TB_F) \
	  dv/gates/ht_top_tap.sv --top-module ht_tb -o Vht_tb > $(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; echo "XCHECK FAIL: verilator build of $*"; exit 1; }

# each run takes the recording and the netlist of its own build
$(foreach r,$(XCHECK_RUNS),$(eval $(XCHECK_DIR)/$(r).tap: $(XCHECK_DIR)/$(dir $(r))tap/Vht_tb))
$(foreach r,$(XCHECK_RUNS),$(eval $(XCHECK_DIR)/$(r).log: $(XCHECK_DIR)/$(dir $(r))sim))

# every record of the recorded run is checked against the reference model
$(XCHECK_DIR)/%.tap: $(VECTORS) | xcheck-tools
	@args=$$(awk '$$1 == "$(*F)" { $$1 = ""; print }' dv/tests/testlist.txt); \
	test -n "$$(awk '$$1 == "$(*F)"' dv/tests/testlist.txt)" \
	  || { echo "XCHECK FAIL: $(*F) is not in dv/tests/testlist.txt"; exit 1; }; \
	$(XCHECK_DIR)/$(*D)/tap/Vht_tb +TEST=$(*F) $$args +TAP=$@.tmp \
	  +verilator+rand+reset+2 +verilator+seed+7 > $(XCHECK_DIR)/$*.rtl.log 2>&1; \
	grep -q "^TEST $(*F) PASS" $(XCHECK_DIR)/$*.rtl.log \
	  || { tail -20 $(XCHECK_DIR)/$*.rtl.log; echo "XCHECK FAIL: rtl run of $*"; exit 1; }
	@mv $@.tmp $@

$(XCHECK_DIR)/%/ht_top_generic.v: $(RTL) syn/stubs.sv | xcheck-tools
	@test -n "$(PARAMS_$*)" || { echo "XCHECK FAIL: $* is not a build ($(BUILDS))"; exit 1; }
	@mkdir -p $(@D)
	TMPDIR=/tmp yosys -q -l $(@D)/yosys.log -p "read_slang -D SYNTHESIS --top ht_top \
	  $(subst -G,-G ,$(PARAMS_$*)) $(RTL) syn/stubs.sv; hierarchy -check -top ht_top; proc; \
	  flatten; opt -keepdc -nodffe -nosdff; memory -memx -nomap; memory_map -keepdc; \
	  opt -keepdc -nodffe -nosdff; pmuxtree; dffunmap; opt_clean; splitnets -driver; stat; \
	  rename -wire -suffix _reg t:\$$dff; chtype -map \$$dff ht_xcheck_dff; \
	  write_verilog -noattr $@.tmp" > /dev/null \
	  || { tail -20 $(@D)/yosys.log; echo "XCHECK FAIL: yosys netlist of $*"; exit 1; }
	@mv $@.tmp $@

$(XCHECK_DIR)/%/sim: $(XCHECK_DIR)/%/ht_top_generic.v $(XCHECK_MODELS) dv/gates/ht_top_xcheck_tb.sv \
	dv/gates/ht_gates_ports.vh | xcheck-tools
	iverilog -g2012 -I dv/gates -s ht_top_xcheck_tb -o $@.tmp dv/gates/ht_top_xcheck_tb.sv \
	  $(XCHECK_MODELS) $< $(XCHECK_SIMLIB) > $(@D)/iverilog.log 2>&1 \
	  || { tail -20 $(@D)/iverilog.log; echo "XCHECK FAIL: iverilog of $*"; exit 1; }
	@mv $@.tmp $@

# the replay always runs; its verdict goes to a .result file, which xcheck reads
$(XCHECK_DIR)/%.log: $(XCHECK_DIR)/%.tap FORCE
	@rm -f $(XCHECK_DIR)/$*.result; \
	start=$$(date +%s); \
	timeout $(XCHECK_TIMEOUT) vvp -n $(XCHECK_DIR)/$(*D)/sim +TRACE=$< > $@ 2>&1; \
	code=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$code -eq 124 ]; then \
	  echo "FAIL vvp timed out after $(XCHECK_TIMEOUT) s" > $(XCHECK_DIR)/$*.result; \
	elif grep -q "^XCHECK PASS" $@; then \
	  echo "$$(grep "^XCHECK PASS" $@ | sed 's/^XCHECK //'), $$seconds s" > $(XCHECK_DIR)/$*.result; \
	else \
	  verdict=$$(grep -m 1 "^XCHECK FAIL" $@ | sed 's/^XCHECK //'); \
	  echo "$${verdict:-FAIL vvp exited with $$code and no verdict}, $$seconds s, see $@" \
	    > $(XCHECK_DIR)/$*.result; \
	fi; \
	grep -q "^PASS" $(XCHECK_DIR)/$*.result

FORCE:

.SECONDARY: $(BUILDS:%=$(XCHECK_DIR)/%/ht_top_generic.v)

# one line per run of each build; a run that fails or never reaches its replay fails the target
xcheck: | xcheck-tools
	@rm -f $(XCHECK_RUNS:%=$(XCHECK_DIR)/%.result) $(XCHECK_RUNS:%=$(XCHECK_DIR)/%.log)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(XCHECK_RUNS:%=$(XCHECK_DIR)/%.log); \
	status=0; \
	for run in $(XCHECK_RUNS); do \
	  log=$(XCHECK_DIR)/$$run.log; \
	  if [ -f $$log ]; then \
	    { grep -m 10 "enable of" $$log; \
	      grep "^cycle" $$log | grep -v "enable of" | head -n 10; } | sed "s|^|$$run: |"; \
	  fi; \
	done; \
	for run in $(XCHECK_RUNS); do \
	  result=$(XCHECK_DIR)/$$run.result; \
	  if [ -f $$result ]; then \
	    echo "XCHECK $${run/\// } $$(cat $$result)"; \
	    grep -q "^PASS" $$result || status=1; \
	  else \
	    echo "XCHECK $${run/\// } FAIL: no replay, see the messages above"; status=1; \
	  fi; \
	done; \
	exit $$status

# power of the whole netlist of make synth with the toggle counts of one top-level test, dumped
# from the rtl between its first doorbell and the end of that job
POWER_TEST ?= target36
POWER_DIR := $(BUILD)/power
POWER_SAIF := $(POWER_DIR)/$(POWER_TEST).saif

$(POWER_DIR)/saif/Vht_tb: $(RTL) $(REF) $(TB) $(TB_F) dv/power/ht_saif_window.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --trace-saif --trace-max-array 65536 --trace-max-width 65536 \
	  $(PARAMS_default) -Mdir $(@D) -f $(RTL_F) $(REF) -f $(TB_F) dv/power/ht_saif_window.sv \
	  --top-module ht_tb -o Vht_tb > $(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; exit 1; }

$(POWER_SAIF): $(POWER_DIR)/saif/Vht_tb $(VECTORS)
	@args=$$(awk '$$1 == "$(POWER_TEST)" { $$1 = ""; print }' dv/tests/testlist.txt); \
	test -n "$$(awk '$$1 == "$(POWER_TEST)"' dv/tests/testlist.txt)" \
	  || { echo "$(POWER_TEST) is not in dv/tests/testlist.txt"; exit 1; }; \
	$(POWER_DIR)/saif/Vht_tb +TEST=$(POWER_TEST) $$args +SAIF=$@.tmp +verilator+rand+reset+2 \
	  +verilator+seed+7 > $(POWER_DIR)/$(POWER_TEST).log 2>&1; \
	grep -q "^SAIF close .*, 0 errors$$" $(POWER_DIR)/$(POWER_TEST).log \
	  || { tail -20 $(POWER_DIR)/$(POWER_TEST).log; exit 1; }
	mv $@.tmp $@

power: $(POWER_SAIF)
	$(MAKE) -C syn power POWER_SAIF=$(abspath $(POWER_SAIF)) \
	  POWER_LOG=$(abspath $(POWER_DIR)/$(POWER_TEST).log)

# use of every clock gate over one top-level test: the edges that each gate lets through and those
# in which one of its flops takes a new value, from a VCD of the rtl over the first job and the
# flops that make elab finds behind each gate
GATE_USE_TEST ?= target36
GATE_USE_DIR := $(BUILD)/gate_use
GATE_USE_VCD := $(GATE_USE_DIR)/$(GATE_USE_TEST).vcd

$(GATE_USE_DIR)/vcd/Vht_tb: $(RTL) $(REF) $(TB) $(TB_F) dv/power/ht_saif_window.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(VFLAGS) --trace --trace-max-array 65536 --trace-max-width 65536 \
	  $(PARAMS_default) -Mdir $(@D) -f $(RTL_F) $(REF) -f $(TB_F) dv/power/ht_saif_window.sv \
	  --top-module ht_tb -o Vht_tb > $(@D)/build.log 2>&1 \
	  || { tail -30 $(@D)/build.log; exit 1; }

# the window of make power opens the trace that the build has, here a VCD
$(GATE_USE_VCD): $(GATE_USE_DIR)/vcd/Vht_tb $(VECTORS)
	@args=$$(awk '$$1 == "$(GATE_USE_TEST)" { $$1 = ""; print }' dv/tests/testlist.txt); \
	test -n "$$(awk '$$1 == "$(GATE_USE_TEST)"' dv/tests/testlist.txt)" \
	  || { echo "$(GATE_USE_TEST) is not in dv/tests/testlist.txt"; exit 1; }; \
	$(GATE_USE_DIR)/vcd/Vht_tb +TEST=$(GATE_USE_TEST) $$args +SAIF=$@.tmp +verilator+rand+reset+2 \
	  +verilator+seed+7 > $(GATE_USE_DIR)/$(GATE_USE_TEST).log 2>&1; \
	grep -q "^SAIF close .*, 0 errors$$" $(GATE_USE_DIR)/$(GATE_USE_TEST).log \
	  || { tail -20 $(GATE_USE_DIR)/$(GATE_USE_TEST).log; exit 1; }
	mv $@.tmp $@

gate-use: $(GATE_USE_VCD) elab
	$(PYTHON) dv/power/gate_use.py --json $(BUILD)/elab/default.json --vcd $(GATE_USE_VCD) \
	  > $(GATE_USE_DIR)/$(GATE_USE_TEST).txt || { cat $(GATE_USE_DIR)/$(GATE_USE_TEST).txt; exit 1; }
	@sed -n '/^group/,$$p' $(GATE_USE_DIR)/$(GATE_USE_TEST).txt

SIONNA_VENV := $(BUILD)/vectors/venv

$(SIONNA_VENV)/bin/python:
	$(PYTHON) -m venv $(SIONNA_VENV)
	$(SIONNA_VENV)/bin/pip install -q sionna-no-rt==2.2.0 -r dv/vectors/requirements.txt

# block error rate, neighbour-RNTI and noise figures of the bit-exact model against a
# floating-point CA-SCL decoder
bler:
	$(PYTHON) dv/bler/bler.py --out $(BUILD)/bler --jobs $(JOBS)

crosscheck: $(SIONNA_VENV)/bin/python
	SIONNA_PYTHON=$(abspath $(SIONNA_VENV)/bin/python) $(PYTHON) dv/vectors/compare_sionna.py

clean:
	rm -rf $(BUILD)
