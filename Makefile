SHELL  := /bin/bash
NPROC  ?= $(shell nproc)
BUILD  ?= build
SEED   ?= 1
TOP    := mzg_top
RTL_F  := rtl/mzg.f

include tools/tools.mk

# Unit testbenches: dv/unit/NAME/tb.f with top module tb_NAME
UNIT_TESTS := link_rx aligner calib cluster feature recip energy_sums tree sorter framer regfile ram_sp reset_sync \
              regmap

# Top-level tests: dv/top/tb.f, top module tb_top, test chosen by +TEST=NAME
TOP_TESTS  := model_selftest clean_a0 clean_a4 clean_a8 latency swap bad_frames faults_mix slip_before_marker \
              registers reset resync resync_edges orbit_change misplaced_marker mask_unmask early_slip

VERILATOR      ?= verilator
SLANG          ?= slang
PYTHON         ?= python3
VL_LINT_FLAGS  := --lint-only -Wall --top-module $(TOP) rtl/lint_waivers.vlt
# slang waivers: loop indices mix int and int unsigned constants at elaboration only, the
# unused_* sinks exist for Verilator's unused-signal check, and package functions serve
# several units, so one build does not call them all.
SLANG_FLAGS    := -Weverything -Werror -Wno-sign-compare -Wno-sign-conversion -Wno-arith-op-mismatch \
                  -Wno-unused-but-set-variable -Wno-unused-package-subroutine
# The C++ of the benches is compiled without optimization: the builds take minutes at -Os,
# far longer than the short runs they speed up.
VL_SIM_FLAGS   := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O1 --x-assign unique --x-initial unique \
                  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Top-level tests also started from a random state of the block
RANDOM_TOP_TESTS := reset clean_a8

# Concurrent forms of the proved properties, run in the simulator
SVA_TESTS  := model_store sorter regfile

# Proofs with SymbiYosys
FORMAL_UNITS := model_store sorter regfile

# Measurements of the stated targets run as tests too
MEASUREMENTS := met-accuracy agreement coverage

TEST_TARGETS := $(addprefix unit-,$(UNIT_TESTS)) $(addprefix vl-unit-,$(UNIT_TESTS)) \
                $(addprefix top-,$(TOP_TESTS)) $(addprefix vl-top-,$(TOP_TESTS)) \
                $(addprefix top-random-,$(RANDOM_TOP_TESTS)) $(addprefix sva-,$(SVA_TESTS)) $(MEASUREMENTS)

.PHONY: all ci lint test elab coverage clean units vl-units tests-list vl-top-build formal mutants agreement met-accuracy synth pnr \
        netlist-sim
all: lint elab test

ci: lint elab test formal mutants

tests-list:
	@echo $(TEST_TARGETS)

# LINT
lint:
	$(VERILATOR) $(VL_LINT_FLAGS) -f $(RTL_F)
	$(SLANG) --top $(TOP) $(SLANG_FLAGS) -f $(RTL_F)

# ELABORATION FOR SYNTHESIS
elab:
	$(call synth_lint,$(RTL_F),$(TOP))

# TESTS
# The top-level Verilator build is shared by its tests, so it is made once before they run
# side by side; a failed build fails each of them.
test:
	-$(MAKE) --no-print-directory vl-top-build
	BUILD=$(BUILD) dv/run_tests.sh $(TEST_TARGETS)

vl-top-build: $(BUILD)/vl_top/Vtb_top

units: $(addprefix unit-,$(UNIT_TESTS))
vl-units: $(addprefix vl-unit-,$(UNIT_TESTS))

unit-%:
	$(call sim_run,dv/unit/$*/tb.f,tb_$*,$(SEED),)

vl-unit-%:
	@mkdir -p $(BUILD)/vl_$*
	$(VERILATOR) $(VL_SIM_FLAGS) -j $(NPROC) -f dv/unit/$*/tb.f --top-module tb_$* -Mdir $(BUILD)/vl_$* >$(BUILD)/vl_$*/build.log 2>&1 || (tail -n 40 $(BUILD)/vl_$*/build.log; exit 1)
	$(BUILD)/vl_$*/Vtb_$* +verilator+seed+$(SEED)

top-random-%:
	$(call sim_run_random_state,dv/top/tb.f,tb_top,$(SEED),mzg_top) +TEST=$* +SEED=$(SEED)

top-ref-%:
	$(call sim_run,dv/top/tb_ref.f,tb_top,$(SEED),+TEST=$* +SEED=$(SEED))

top-%:
	$(call sim_run,dv/top/tb.f,tb_top,$(SEED),+TEST=$* +SEED=$(SEED))

vl-top-%: $(BUILD)/vl_top/Vtb_top
	$(BUILD)/vl_top/Vtb_top +verilator+seed+$(SEED) +TEST=$* +SEED=$(SEED)

$(BUILD)/vl_top/Vtb_top: $(shell cat $(RTL_F) 2>/dev/null) $(wildcard dv/top/*.sv) $(wildcard dv/top/tests/*.svh) dv/top/tb.f
	@mkdir -p $(BUILD)/vl_top
	$(VERILATOR) $(VL_SIM_FLAGS) -j $(NPROC) -f dv/top/tb.f --top-module tb_top -Mdir $(BUILD)/vl_top >$(BUILD)/vl_top/build.log 2>&1 || (tail -n 40 $(BUILD)/vl_top/build.log; exit 1)

# COVERAGE
coverage:
	bash dv/coverage/run.sh $(BUILD)/coverage

# FORMAL
formal: $(addprefix formal-,$(FORMAL_UNITS))

formal-%:
	@mkdir -p build/formal
	$(PYTHON) dv/formal/strip_assertions.py build/formal/rtl rtl/mzg_$*.sv
	sby -f -d build/formal/$*_prove dv/formal/$*/$*.sby prove
	sby -f -d build/formal/$*_cover dv/formal/$*/$*.sby cover

formal-planted:
	$(PYTHON) dv/formal/planted_faults.py build/formal/planted

sva-%:
	$(call sim_run,dv/formal/$*/tb.f,tb_$*_sva,$(SEED),)

# MEASUREMENTS
met-accuracy:
	@mkdir -p $(BUILD)
	rm -f $(BUILD)/met_accuracy.txt
	$(call sim_run,dv/unit/energy_sums/tb.f,tb_energy_sums,$(SEED),+met_dump=$(BUILD)/met_accuracy.txt)
	$(PYTHON) dv/unit/energy_sums/met_accuracy.py $(BUILD)/met_accuracy.txt

agreement:
	bash dv/agreement/run.sh $(BUILD)/model

mutants:
	MUTANT_BUILD=$(BUILD)/mutants bash dv/mutants/run.sh

mutant-proofs:
	bash dv/mutants/formal/prove.sh m02
	bash dv/mutants/eqy/prove.sh m17

# SYNTHESIS (outside CI)
synth: synth-$(TOP)

synth-%:
	@mkdir -p $(BUILD)/synth
	set -o pipefail; $(call synth_report_run,$(RTL_F),$*,syn/mzg.sdc,$(BUILD)/synth/$*.v) 2>&1 | tee $(BUILD)/synth/$*.log

# PLACE AND ROUTE (outside CI)
# Each unit is synthesized, laid out and checked for equivalence alone, from one flow config and one SDC.
# The file list adds the reduced-size stand-ins of syn/pnr to the RTL.
PNR_F := syn/pnr/units.f
# The tree engine and model store are laid out at 8 of 32 trees (the stand-ins in syn/pnr), because
# the full sizes missed the clock in layout; make pnr-mzg_tree_engine and pnr-mzg_model_store still
# run the full sizes.
PNR_UNITS := mzg_control mzg_sorter mzg_out_framer mzg_link_rx mzg_energy_sums \
             mzg_counters mzg_regfile mzg_aligner mzg_calib mzg_cluster mzg_feature \
             mzg_model_store_reduced mzg_tree_engine_reduced

pnr: $(addprefix pnr-,$(PNR_UNITS))

pnr-%:
	$(call pnr_run,$*,$(BUILD)/pnr/$*)
	$(call eq_run,$*,$(BUILD)/pnr/$*)

# The equivalence check alone, on a layout that make pnr-<unit> left behind
pnr-eq-%:
	$(call eq_run,$*,$(BUILD)/pnr/$*)

# NETLIST SIMULATION (outside CI)
# The whole-block netlist of make synth runs one top-level test, with every register starting unknown.
NETLIST_TEST ?= reset

netlist-sim:
	@test -s $(BUILD)/synth/$(TOP).v || { echo "netlist-sim: no netlist in $(BUILD)/synth, run make synth first"; exit 1; }
	@mkdir -p $(BUILD)/netlist_sim
	set -o pipefail; $(call netlist_sim_run,dv/top/tb_netlist.f,$(BUILD)/synth/$(TOP).v,tb_top,$(SEED),+TEST=$(NETLIST_TEST) +SEED=$(SEED)) 2>&1 | tee $(BUILD)/netlist_sim/$(NETLIST_TEST).log

clean:
	rm -rf $(BUILD)
