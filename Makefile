SHELL  := /bin/bash
NPROC  ?= $(shell nproc)
BUILD  ?= build
SEED   ?= 1
TOP    := mzg_top
RTL_F  := rtl/mzg.f

include tools/tools.mk

# Unit testbenches: dv/unit/NAME/tb.f with top module tb_NAME
UNIT_TESTS := link_rx aligner calib cluster feature recip energy_sums tree sorter framer regfile ram_sp reset_sync \
              regmap monitor jet pileup model_store

# Top-level tests: dv/top/tb.f, top module tb_top, test chosen by +TEST=NAME
TOP_TESTS  := model_selftest clean_a0 clean_a4 clean_a8 latency swap bad_frames faults_mix slip_before_marker \
              registers reset resync resync_edges orbit_change misplaced_marker mask_unmask early_slip reg_writes \
              retime_depths calib_reads early_sof_unlocked sof_mid_unlocked calib_first_marker mon_spy mon_spy_faults \
              mon_out mon_play mon_play_faults mon_retime mon_reset mon_regs ens_swap ens_joint_entry ens_resync \
              ens_split ens_wp_mask ens_overflow ens_lane1_crc ens_invalid ens_reset jet_flat_below jet_flat_above \
              jet_edges jet_lattice jet_status_cycle jet_compact jet_saturate jet_regs jet_masked jet_lane2_crc jet_spy jet_reset \
              pu_ring_offsets pu_saturated pu_keep pu_bins pu_writes pu_flush_reset pu_latency pu_random \
              ens_cancel_window tmr_field_upsets tmr_field_short tmr_state_upsets tmr_sealed_shadow tmr_double_upset tmr_drain_edge \
              tmr_visit_collide tmr_swap_state tmr_shared_cycle tmr_reset_pass tmr_refused \
              win_fire_status win_wait_states hold_calib_sweep hold_pu_sweep hold_flush_idle \
              rx_acquire_slip rx_acquire_late rx_acquire_dark rx_relock_late rx_orbit_len1 rx_resync_pair \
              verdict_early_word8 swap_flush_entry rx_acquire_flush rx_acquire_mask rx_acquire_resync \
              acquire_after_late acquire_first_frame acquire_relock_skew8 skew_step_marker \
              retime_lower_verdict retime_lower_sweep

VERILATOR      ?= verilator
SLANG          ?= slang
PYTHON         ?= python3
VL_LINT_FLAGS  := --lint-only -Wall --top-module $(TOP) rtl/lint_waivers.vlt
# slang waivers: loop indices mix int and int unsigned constants at elaboration only, the
# unused_* sinks exist for Verilator's unused-signal check, and package functions serve
# several units, so one build does not call them all.
SLANG_FLAGS    := -Weverything -Werror -Wno-sign-compare -Wno-sign-conversion -Wno-arith-op-mismatch \
                  -Wno-unused-but-set-variable -Wno-unused-package-subroutine
# Every bench is built once, with line and branch coverage, and serves both its tests and the
# coverage measurement. --skip-identical leaves an unchanged build alone.
VL_SIM_FLAGS   := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O1 --x-assign unique --x-initial unique \
                  --coverage-line --coverage-user --skip-identical
# Verilator's DFG and reorder passes are left out of the bench builds, because they took most of
# its own step, which runs on one core. Built both ways side by side, the cluster and jet benches
# took 129 and 59 s of CPU instead of 166 and 74 s (make vl-unit-cluster, make vl-unit-jet),
# with the same check counts and the same coverage points hit, and the other unit benches about
# as long as before. The top-level bench took 820 s of CPU instead of 1,046 s (make vl-top-build)
# and six of its tests about 2% longer to run, with the same check counts and coverage points hit.
# -fno-dfg-peephole alone saved less of Verilator's own step. The cluster, pileup and tree
# benches draw their stimulus from generators of their own, so at seed 1 each made the same
# draws both ways and in the simulator, and the same 766, 12,191 and 442,237 checks
# (make vl-unit-cluster, make vl-unit-pileup, make vl-unit-tree and their unit- targets; the
# tree bench in Verilator with the model store of release 1.3). The pileup bench is therefore
# built like the others, in 33 s of Verilator and C++ build and a 5 s run at a load of 14.
VL_PASS_FLAGS  := -fno-dfg -fno-reorder
# The C++ of the unit benches is compiled without optimization: the builds take minutes at -Os,
# far longer than the short runs they speed up.
VL_UNIT_OPT    := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
# The top-level bench gets a faster model because its tests run longest. At -O0 its build took
# about 500 s less CPU (make vl-top-build), but make vl-top-pu_random ran 94 s instead of 14 s
# and make vl-top-ens_swap over three times as long, so its 61 tests would take back far more.
VL_TOP_OPT     := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
# The tree bench spent most of its CPU time in the run, in the four engines' logic. At -O1 its
# run took a fifth of the time at -O0, for about 30 s more of compilation.
VL_OPT_tree    := $(VL_TOP_OPT)
# The model store bench spends its run in the store's three copies. Built both ways side by side,
# its run took 13 s of CPU at -O1 and 66 s at -O0, for 18 s more of compilation (make
# vl-unit-model_store).
VL_OPT_model_store := $(VL_TOP_OPT)
# Benches of the whole block, and the feature bench with its four lanes, compile each unit once
# (dv/mzg_top.vlt)
VL_BLOCK_CONFIG := dv/mzg_top.vlt
VL_CONFIG_regmap := $(VL_BLOCK_CONFIG) dv/unit/regmap/tb_regmap.vlt
VL_CONFIG_cluster := dv/unit/cluster/tb_cluster.vlt
VL_CONFIG_feature := $(VL_BLOCK_CONFIG)
VL_TOP_CONFIG   := $(VL_BLOCK_CONFIG) dv/top/tb_top.vlt
COV_DIR        := $(BUILD)/coverage
# model_selftest checks only the reference model, so its data is not merged
COVERAGE_SKIP  := model_selftest
COVERAGE_RUNS  = $(addprefix unit_,$(UNIT_TESTS)) $(addprefix top_,$(filter-out $(COVERAGE_SKIP),$(TOP_TESTS)))

# Top-level tests also started from a random state of the block
RANDOM_TOP_TESTS := reset clean_a8

# Concurrent forms of the proved properties, run in the simulator
SVA_TESTS  := model_store model_swap sorter regfile aligner crossing monitor jet_merge pileup hold_entry

# Proofs with SymbiYosys
FORMAL_UNITS := model_store model_swap sorter regfile aligner crossing monitor jet_merge pileup hold_entry

# Measurements of the stated targets run as tests too
MEASUREMENTS := met-accuracy agreement agreement-heldout agreement-ens1 agreement-ens1-heldout agreement-ens1-f coverage

TEST_TARGETS := $(addprefix unit-,$(UNIT_TESTS)) $(addprefix vl-unit-,$(UNIT_TESTS)) \
                $(addprefix top-,$(TOP_TESTS)) $(addprefix vl-top-,$(TOP_TESTS)) \
                $(addprefix top-random-,$(RANDOM_TOP_TESTS)) $(addprefix sva-,$(SVA_TESTS)) $(MEASUREMENTS)

.PHONY: all ci ci-checks lint test elab coverage clean units vl-units tests-list vl-top-build formal mutants agreement agreement-heldout formal-crossing-cover \
        agreement-ens1 agreement-ens1-heldout agreement-ens1-f met-accuracy jet-pileup pileup-study synth synth-paths pnr \
        planted-tag netlist-sim
all: lint elab test

# The top-level Verilator build is the longest job, and the top-level tests in Verilator and the
# coverage merge wait for it, so it starts at once beside lint and elaboration. The tests, the
# proofs and the mutants share no build folder, so they run side by side once lint and
# elaboration have passed. The build keeps the normal priority, the tests run below it, and
# the proofs and mutants, which nothing waits for, run below the tests.
ci:
	$(MAKE) --no-print-directory -j 3 --output-sync=target vl-top-build ci-checks

ci-checks: lint elab
	nice -n 5 $(MAKE) --no-print-directory -j 3 --output-sync=target test formal mutants LOW_PRIORITY="nice -n 5"

tests-list:
	@echo $(TEST_TARGETS)

# Memory macros: their simulation models stand in for them in lint, and the elaboration check
# keeps them as black boxes.
MACRO_MODELS := dv/models/fakeram7_2048x39.sv
MACROS       := fakeram7_2048x39

# LINT
lint:
	$(VERILATOR) $(VL_LINT_FLAGS) $(MACRO_MODELS) -f $(RTL_F)
	$(SLANG) --top $(TOP) $(SLANG_FLAGS) $(MACRO_MODELS) -f $(RTL_F)

# ELABORATION FOR SYNTHESIS
elab:
	$(call synth_lint,$(RTL_F),$(TOP),$(MACRO_MODELS),$(MACROS))

# One unit alone, for example elab-mzg_monitor
elab-%:
	$(call synth_lint,$(RTL_F),$*,$(MACRO_MODELS),$(MACROS))

# TESTS
# The top-level Verilator build is shared by its tests. It starts first, with the unit benches,
# whose builds take longest, and a lock keeps the tests that need it waiting until it is done.
# Coverage only merges the data of the Verilator runs, so it starts after every other test.
# The three unit builds and the five simulator tests named first took longest in a timed run.
# The model store bench, added later, starts with those builds, because its own takes over a minute.
LONG_BUILDS = $(filter $(TEST_TARGETS),vl-unit-regmap vl-unit-tree vl-unit-cluster vl-unit-model_store)
LONG_TESTS  = $(filter $(TEST_TARGETS),top-ens_swap top-ens_joint_entry top-ens_resync top-latency top-mon_play)
TEST_ORDER  = vl-top-build $(LONG_BUILDS) $(filter-out $(LONG_BUILDS),$(filter vl-unit-%,$(TEST_TARGETS))) \
              $(LONG_TESTS) $(filter-out $(LONG_TESTS),$(filter top-%,$(TEST_TARGETS))) \
              $(filter-out vl-unit-% top-% coverage,$(TEST_TARGETS))

# One test a core, at most six. A test in the simulator takes more than one core at times, the
# proofs and mutants of make ci run below the tests' priority, and a top-level test holds up to
# 1.5 GB, so six leave room for the proofs within 24 GB.
JOBS ?= $(shell n=$(NPROC); echo $$(( n > 6 ? 6 : n )))

test:
	rm -rf $(COV_DIR)/dat $(COV_DIR)/status $(COV_DIR)/logs
	BUILD=$(BUILD) JOBS=$(JOBS) dv/run_tests.sh $(TEST_ORDER) -- $(filter coverage,$(TEST_TARGETS))

vl-top-build: $(BUILD)/vl_top/Vtb_top

units: $(addprefix unit-,$(UNIT_TESTS))
vl-units: $(addprefix vl-unit-,$(UNIT_TESTS))

# A bench that draws its own stimulus seeds it from +SEED, so both simulators draw the same values
unit-%:
	$(call sim_run,dv/unit/$*/tb.f,tb_$*,$(SEED),+SEED=$(SEED))

vl-unit-%:
	@mkdir -p $(BUILD)/vl_$*
	$(VERILATOR) $(VL_SIM_FLAGS) $(VL_PASS_FLAGS) $(or $(VL_OPT_$*),$(VL_UNIT_OPT)) -j $(NPROC) $(VL_CONFIG_$*) -f dv/unit/$*/tb.f --top-module tb_$* -Mdir $(BUILD)/vl_$* >$(BUILD)/vl_$*/build.log 2>&1 || (tail -n 40 $(BUILD)/vl_$*/build.log; exit 1)
	bash dv/coverage/run_bench.sh $(COV_DIR) unit_$* $(BUILD)/vl_$*/Vtb_$* +verilator+seed+$(SEED) +SEED=$(SEED)

top-random-%:
	$(call sim_run_random_state,dv/top/tb.f,tb_top,$(SEED),mzg_top) +TEST=$* +SEED=$(SEED)

# Plusargs of a single run, for example PLUSARGS=+WRITE_LOG. A Verilator bench run by hand
# without a coverage file name writes coverage.dat into the working folder, so runs go through
# these targets, which keep every output under $(BUILD).
PLUSARGS ?=

top-ref-%:
	$(call sim_run,dv/top/tb_ref.f,tb_top,$(SEED),+TEST=$* +SEED=$(SEED) $(PLUSARGS))

top-%:
	$(call sim_run,dv/top/tb.f,tb_top,$(SEED),+TEST=$* +SEED=$(SEED) $(PLUSARGS))

vl-top-%: $(BUILD)/vl_top/Vtb_top
	bash dv/coverage/run_bench.sh $(COV_DIR) top_$* $(BUILD)/vl_top/Vtb_top +verilator+seed+$(SEED) +TEST=$* +SEED=$(SEED) $(PLUSARGS)

# Tests that find the build missing or old wait on the lock, and then find it made. A failed
# build leaves no binary, so each waiting test tries once more and fails.
$(BUILD)/vl_top/Vtb_top: $(shell cat $(RTL_F) 2>/dev/null) $(wildcard dv/top/*.sv) $(wildcard dv/top/tests/*.svh) dv/top/tb.f $(VL_TOP_CONFIG)
	@mkdir -p $(BUILD)/vl_top
	flock $(BUILD)/vl_top/build.lock bash -c '$(VERILATOR) $(VL_SIM_FLAGS) $(VL_PASS_FLAGS) $(VL_TOP_OPT) -j $(NPROC) $(VL_TOP_CONFIG) -f dv/top/tb.f --top-module tb_top -Mdir $(BUILD)/vl_top >$(BUILD)/vl_top/build.log 2>&1' || (tail -n 40 $(BUILD)/vl_top/build.log; exit 1)

# COVERAGE
# Merges and reports the data the vl-unit-* and vl-top-* runs wrote, and fails when one of
# them is missing or failed.
coverage:
	bash dv/coverage/run.sh $(COV_DIR) $(COVERAGE_RUNS)

# FORMAL
# Proofs run side by side, each with its prove and cover tasks in turn
FORMAL_JOBS ?= 4

# Command prefix of the proofs and mutants, which make ci sets to a lower priority
LOW_PRIORITY ?=

# The proofs run through the test runner, so a proof listed in dv/known_failures.txt is run
# and reported without failing the run. Its logs go to a folder of their own, because the
# tests may run at the same time.
# A proof's wall-clock limit is two hours, the limit of a whole CI run, because at the lower
# priority a two-core machine gives the proofs little time until the tests end (a run there
# stopped the store and crossing proofs at the hour after 188 and 364 s of CPU).
FORMAL_TIMEOUT ?= 7200

formal:
	BUILD=$(BUILD)/proofs JOBS=$(FORMAL_JOBS) TEST_TIMEOUT=$(FORMAL_TIMEOUT) $(LOW_PRIORITY) dv/run_tests.sh $(addprefix formal-,$(FORMAL_UNITS))

# The aligner is checked to a bound only, because its k-induction does not close yet. Its reach
# task fails the target when the assumptions cannot all be met to that bound.
FORMAL_TASKS_aligner := bmc reach

# The crossing proof has a task for each ensemble's properties, one for the joint swap and a
# bounded check of the two lists, run side by side. Its cover tasks (cover, cover_ensemble1, cover_joint) stay out of this
# target: each reached its first covers at step 17 and then ran past 25 minutes without a
# verdict, so make formal-crossing-cover runs them alone, outside CI.
FORMAL_TASKS_crossing  := prove prove_ensemble1 prove_joint bmc_lists
FORMAL_COVERS_crossing := none

# The holding entry is proved at both apply lags, one task each
FORMAL_TASKS_hold_entry  := prove_lag0 prove_lag1
FORMAL_COVERS_hold_entry := cover_lag0 cover_lag1

formal-%:
	@mkdir -p $(BUILD)/formal/$*
	$(PYTHON) dv/formal/prepare.py dv/formal/$*/$*.sby $(BUILD)/formal/$*
	status=0; pids=; \
	for task in $(or $(FORMAL_TASKS_$*),$(or $(FORMAL_CHECK_$*),prove)) $(filter-out none,$(or $(FORMAL_COVERS_$*),cover)); do \
	  sby -f -d $(BUILD)/formal/$*_$$task $(BUILD)/formal/$*/$*.sby $$task & pids="$$pids $$!"; \
	done; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	exit $$status

formal-crossing-cover:
	@mkdir -p $(BUILD)/formal/crossing
	$(PYTHON) dv/formal/prepare.py dv/formal/crossing/crossing.sby $(BUILD)/formal/crossing
	status=0; pids=; \
	for task in cover cover_ensemble1 cover_joint; do \
	  sby -f -d $(BUILD)/formal/crossing_$$task $(BUILD)/formal/crossing/crossing.sby $$task & pids="$$pids $$!"; \
	done; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	exit $$status

formal-planted:
	$(PYTHON) dv/formal/planted_faults.py $(BUILD)/formal/planted

# Deliberate test bugs in copies of the RTL, each run through a top-level test (outside CI)
planted-tag:
	bash dv/top/planted.sh $(BUILD)/planted

sva-%:
	$(call sim_run,dv/formal/$*/tb.f,tb_$*_sva,$(SEED),)

# MEASUREMENTS
met-accuracy:
	@mkdir -p $(BUILD)
	rm -f $(BUILD)/met_accuracy.txt
	$(call sim_run,dv/unit/energy_sums/tb.f,tb_energy_sums,$(SEED),+met_dump=$(BUILD)/met_accuracy.txt)
	$(PYTHON) dv/unit/energy_sums/met_accuracy.py $(BUILD)/met_accuracy.txt

# Cluster, jet and total ET under generated pileup with the offsets zero and from the table, outside CI
PILEUP_TABLE := dv/tests/cases/pileup_offsets.txt
PILEUP_DIR    = $(BUILD)/pileup
PILEUP_RUNS  := zero table zero_jet table_jet
PILEUP_ARGS_zero      :=
PILEUP_ARGS_table     := +PU_OFFSETS
PILEUP_ARGS_zero_jet  := +PU_JET_EN
PILEUP_ARGS_table_jet := +PU_OFFSETS +PU_JET_EN

pileup-study:
	@mkdir -p $(PILEUP_DIR)
	$(PYTHON) dv/pileup/pileup_gen.py table $(PILEUP_DIR)/pileup_offsets.txt
	cmp $(PILEUP_TABLE) $(PILEUP_DIR)/pileup_offsets.txt || { echo "$(PILEUP_TABLE) differs from its generator's output"; exit 1; }
	$(PYTHON) dv/pileup/pileup_gen.py crossings $(PILEUP_TABLE) $(PILEUP_DIR)/towers.txt $(PILEUP_DIR)/truth.txt
	for run in $(PILEUP_RUNS); do $(MAKE) --no-print-directory pileup-run-$$run || exit 1; done
	set -o pipefail; $(PYTHON) dv/pileup/pileup_report.py $(PILEUP_TABLE) $(PILEUP_DIR)/towers.txt $(PILEUP_DIR)/truth.txt \
	  $(foreach run,$(PILEUP_RUNS),$(PILEUP_DIR)/$(run).txt) | tee $(PILEUP_DIR)/report.txt

pileup-run-%:
	$(call sim_run,dv/top/tb.f,tb_top,$(SEED),+TEST=pileup_study +SEED=$(SEED) +PU_CROSSINGS=$(PILEUP_DIR)/towers.txt \
	  +PU_TABLE=$(PILEUP_TABLE) +PU_DUMP=$(PILEUP_DIR)/$*.txt $(PILEUP_ARGS_$*)) >$(PILEUP_DIR)/$*.log 2>&1 \
	  || { tail -n 30 $(PILEUP_DIR)/$*.log; exit 1; }
	@grep -E "^[0-9]+ passed, [0-9]+ failed" $(PILEUP_DIR)/$*.log

# Jet ET under flat and random pileup with subtraction off and on, outside CI
jet-pileup:
	@mkdir -p $(BUILD)
	rm -f $(BUILD)/jet_pileup.txt
	$(call sim_run,dv/unit/jet/tb.f,tb_jet,$(SEED),+pileup_dump=$(BUILD)/jet_pileup.txt)
	$(PYTHON) dv/unit/jet/jet_pileup.py $(BUILD)/jet_pileup.txt

agreement:
	NPROC=$(NPROC) bash dv/agreement/run.sh $(BUILD) main

# Model C and its candidates come from seeds no other run uses
agreement-heldout:
	NPROC=$(NPROC) bash dv/agreement/run.sh $(BUILD) heldout

# Ensemble 1: models D and E on mixed candidates with taus and photons, each set of its own seed
agreement-ens1:
	NPROC=$(NPROC) bash dv/agreement/run.sh $(BUILD) ens1

agreement-ens1-heldout:
	NPROC=$(NPROC) bash dv/agreement/run.sh $(BUILD) ens1-heldout

# Model F and its candidates come from seeds no other run uses
agreement-ens1-f:
	NPROC=$(NPROC) bash dv/agreement/run.sh $(BUILD) ens1-f

# MUTANT_IDS limits the run to some rows, for example MUTANT_IDS="m54 m55"
MUTANT_IDS ?=

mutants:
	MUTANT_BUILD=$(BUILD)/mutants $(LOW_PRIORITY) bash dv/mutants/run.sh $(MUTANT_IDS)

mutant-proofs:
	bash dv/mutants/formal/prove.sh m02
	bash dv/mutants/eqy/prove.sh m17
	EQY_TIMEOUT=1800 bash dv/mutants/eqy/prove.sh m62
	bash dv/mutants/formal/prove.sh m35
	bash dv/mutants/formal/prove.sh m45
	bash dv/mutants/formal/prove.sh m95
	bash dv/mutants/formal/prove.sh m106
	bash dv/mutants/netlist/prove.sh m112
	bash dv/mutants/netlist/prove.sh m132
	bash dv/mutants/formal/prove.sh m134

# SYNTHESIS (outside CI)
synth: synth-$(TOP)

# Flop count of the model store. Every image bit (32,232 a bank, two banks) and each of the 29 store
# state bits has three copies, matched by name below the copy instances, so a store holds at least
# 3 x 64,493 flops in its copies (each copy also registers its own write and injection) and its
# untriplicated rest. The reduced stand-in keeps 8 of 32 trees, 8,112 image bits a bank. The count
# fails when a bit lost a copy or fewer bits than these have all three.
SYNTH_COPY_PATTERNS ?= 'g_copy\[(?P<copy>[0-2])\]\.u_copy[./]'
SYNTH_COPY_MODULE_$(TOP) := mzg_model_store
SYNTH_COPY_BITS_$(TOP) := 64493
SYNTH_COPY_BITS_mzg_model_store := 64493
SYNTH_COPY_BITS_mzg_model_store_reduced := 16253

# Paths through the model outputs of each store into the tree engines, one report a store, and through
# its window response
comma := ,
SYNTH_MODEL_PINS := node_feature_o* node_threshold_o* leaf_o* wp_o* tree_class_o* wp_select_o*
SYNTH_THROUGH_$(TOP) ?= $(foreach e,0 1,$(subst $() ,$(comma),$(addprefix g_ensemble[$(e)].u_model_store/,$(SYNTH_MODEL_PINS))) \
                        g_ensemble[$(e)].u_model_store/rbus_rsp_o*)
SYNTH_THROUGH_mzg_model_store ?= $(subst $() ,$(comma),$(SYNTH_MODEL_PINS)) rbus_rsp_o*

synth-%:
	@mkdir -p $(BUILD)/synth
	set -o pipefail; SYNTH_THROUGH='$(SYNTH_THROUGH_$*)' $(call synth_report_run,$(if $(filter %_reduced,$*),$(PNR_F),$(RTL_F)),$*,syn/mzg.sdc,$(BUILD)/synth/$*.v) 2>&1 | tee $(BUILD)/synth/$*.log
	$(if $(SYNTH_THROUGH_$*),$(call synth_through_check,$(BUILD)/synth/$*.log))
	$(if $(SYNTH_COPY_BITS_$*),set -o pipefail; python3 syn/flop_count.py --netlist $(BUILD)/synth/$*.v \
	  --module $(or $(SYNTH_COPY_MODULE_$*),$*) $(addprefix --lib ,$(ASAP7_SLOW_LIBS)) \
	  $(addprefix --copy ,$(SYNTH_COPY_PATTERNS)) --bits $(SYNTH_COPY_BITS_$*) 2>&1 | tee -a $(BUILD)/synth/$*.log)

# Paths of the whole-block estimate into named endpoints, with and without wires (outside CI), and the
# same paths in a unit's layout. The first endpoints are those of the known issue on the whole-block
# estimate. The last four name the registers of the pileup stages and of the subtraction by pattern, and
# each reports the latest path into its group: the kept-lane sum, the bin, the ring offsets and the
# corrected snapshot.
SYNTH_PATHS_TOP ?= u_energy_sums.u_cordic.partial_q[85]$$_DFF_P_/D u_energy_sums.u_cordic.rot_q[11][70]$$_DFF_P_/D \
                   u_feature.g_lane[2].u_lane.u_recip5.part3_q[76]$$_DFF_P_/D u_calib.s2_product_q[2283]$$_DFF_P_/D \
                   u_pileup.s1_count_q*/D u_pileup.pu_bin_q*/D u_pileup.pu_offset_q*/D u_cluster.corrected_q*/D
SYNTH_PATHS_mzg_energy_sums ?= u_cordic.partial_q[85]$$_DFF_P_/D u_cordic.rot_q[11][70]$$_DFF_P_/D
SYNTH_PATHS_mzg_feature ?= g_lane[2].u_lane.u_recip5.part3_q[76]$$_DFF_P_/D
SYNTH_PATHS_mzg_pileup ?= s1_count_q*/D pu_bin_q*/D pu_offset_q*/D
SYNTH_PATHS_mzg_cluster ?= corrected_q*/D
PNR_PATHS_mzg_energy_sums ?= partial_q[85] rot_q[11][70]
PNR_PATHS_mzg_feature ?= g_lane[2].u_lane.u_recip5.part3_q[76]
# The registers of the new stages whose paths were latest in the whole-block estimate
PNR_PATHS_mzg_pileup ?= s1_count_q[9]$$ pu_bin_q[1]$$ pu_offset_q[64]$$
PNR_PATHS_mzg_cluster ?= corrected_q[1494]$$

synth-paths: synth-paths-$(TOP)

synth-paths-%:
	@mkdir -p $(BUILD)/synth_paths
	set -o pipefail; $(call synth_paths_run,$(RTL_F),$*,syn/mzg.sdc,$(BUILD)/synth_paths/$*.v,$(or $(SYNTH_PATHS_$*),$(SYNTH_PATHS_TOP))) 2>&1 | tee $(BUILD)/synth_paths/$*.log

pnr-paths-%:
	$(call pnr_paths_run,$*,$(BUILD)/pnr/$*,$(PNR_PATHS_$*))

# PLACE AND ROUTE (outside CI)
# Each unit is synthesized, laid out and checked for equivalence alone, from one flow config and one SDC.
# The file list adds the reduced-size stand-ins of syn/pnr to the RTL.
PNR_F := syn/pnr/units.f
# The model store is laid out at 8 of 32 trees (the stand-in in syn/pnr), and make pnr-mzg_model_store
# runs the full size. The tree engine is laid out at full size, and make pnr-mzg_tree_engine_reduced
# still runs its stand-in. The top's own registers and gates between the units belong to no unit and
# are not laid out.
PNR_UNITS := mzg_reset_sync mzg_control mzg_sorter mzg_out_framer mzg_link_rx mzg_energy_sums \
             mzg_counters mzg_regfile mzg_aligner mzg_calib mzg_pileup mzg_cluster mzg_feature \
             mzg_model_store_reduced mzg_tree_engine mzg_monitor mzg_model_swap mzg_jet_finder

pnr: $(addprefix pnr-,$(PNR_UNITS))

pnr-%:
	$(call pnr_run,$*,$(BUILD)/pnr/$*)
	$(call eq_run,$*,$(BUILD)/pnr/$*)

# A layout stopped after synthesis (by the kernel for memory, say) goes on from its last finished step
pnr-resume-%:
	$(call pnr_resume_run,$*,$(BUILD)/pnr/$*)
	$(call eq_run,$*,$(BUILD)/pnr/$*)

# The equivalence check alone, on a layout that make pnr-<unit> left behind
pnr-eq-%:
	$(call eq_run,$*,$(BUILD)/pnr/$*)

# NETLIST SIMULATION (outside CI)
# The whole-block netlist of make synth runs top-level tests, with every register starting unknown.
# The reset test checks the control outputs after reset but writes no pileup register, so
# pu_random also runs: it writes the ring offsets, bin edges, tower threshold and ring mask, and
# the outputs then carry the subtraction, the estimate and the bin of non-zero settings.
# tmr_field_short injects upsets into single copies of the model words of both stores and reads
# the correction count and last record, so the netlist's copies, vote and scrubber are compared.
# The tests run one after the other, because one netlist run takes over 7 GB.
NETLIST_TESTS ?= reset pu_random tmr_field_short

netlist-sim:
	for test in $(NETLIST_TESTS); do $(MAKE) --no-print-directory netlist-sim-$$test || exit 1; done

netlist-sim-%:
	@test -s $(BUILD)/synth/$(TOP).v || { echo "netlist-sim: no netlist in $(BUILD)/synth, run make synth first"; exit 1; }
	@mkdir -p $(BUILD)/netlist_sim
	set -o pipefail; $(call netlist_sim_run,dv/top/tb_netlist.f,$(BUILD)/synth/$(TOP).v,tb_top,$(SEED),+TEST=$* +SEED=$(SEED)) 2>&1 | tee $(BUILD)/netlist_sim/$*.log

clean:
	rm -rf $(BUILD)
