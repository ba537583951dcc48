# Commands of the simulator, the synthesis tool, the router and the equivalence checker.
# The Makefile calls these recipes only; nothing outside tools/ names the tools.

POPPY    ?= poppy
GATESYN  ?= gatesyn
LAYPNR   ?= laypnr
EQCHECK  ?= eqcheck

# Simulation threads of one run. The tests run one a core side by side, and on a loaded machine
# a run on one thread took less CPU time and less wall time than one on the default threads.
POPPY_THREADS ?= 1

# Build threads of one run. With six tests side by side on the loaded machine, two build threads
# took 11% less CPU time than the default threads. Their tests' wall times added up to 23% more
# in a pool shared with the default, and each of their batches ended sooner than the default
# batch before it while the load fell (README.rst).
POPPY_BUILD_THREADS ?= 2

# $(1) file list, $(2) top module, $(3) seed, $(4) extra options
define sim_run
$(POPPY) sim --threads $(POPPY_THREADS) --build-threads $(POPPY_BUILD_THREADS) -f $(1) --top $(2) --seed $(3) $(4)
endef

# $(1) file list, $(2) top, $(3) seed, $(4) module started from a random state
define sim_run_random_state
$(POPPY) sim --threads $(POPPY_THREADS) --build-threads $(POPPY_BUILD_THREADS) -f $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-module $(4)
endef

# $(1) file list, $(2) top, $(3) simulation models of memory macros, read as trusted, $(4) the
# macro names, kept as black boxes
define synth_lint
$(GATESYN) lint --top $(2) --rules chip --no-latches $(addprefix --ours ,$(3)) $(addprefix --blackbox ,$(4)) -f $(1)
endef

# ASAP7 slow-corner libraries of the flow's platform, regular threshold voltage. The slot
# memory macro comes last, because gatesyn takes the time unit from the first --lib.
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS := $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                   $(ASAP7_LIB_DIR)/fakeram7_2048x39.lib

# $(1) file list, $(2) top, $(3) sdc, $(4) netlist out; the log carries the estimate and the worst paths.
# In the whole block the eight tree engines and the two model stores stay modules, each built once for
# all its instances, because the flat build of release 1.1 was stopped twice by the kernel for memory
# on a shared machine.
# The store's copy arrays stay modules too: each is built once for its three instances, and nothing
# passes their ports, so no copy can be merged with another.
SYNTH_KEEP_TOP ?= mzg_tree_engine mzg_model_store mzg_model_copy
# Options of the synthesize step, for example -effort high. The default stays empty: on the whole
# block neither -effort high nor -goal speed met the clock by the layout estimate, and -effort high
# took three times the CPU and about 7.6 GB.
SYNTH_BUILD_OPTIONS ?=
# Each kept module's build is cached beside the netlist, so a run stopped by the kernel for memory
# takes the modules it had finished when make is run again. The installed build has no checkpoints.
define synth_report_run
SYNTH_BUILD_OPTIONS='$(SYNTH_BUILD_OPTIONS)' SYNTH_CACHE=$(dir $(4))cache SYNTH_KEEP="$(if $(filter $(TOP),$(2)),$(SYNTH_KEEP_TOP))" $(GATESYN) tools/synth.tcl $(2) $(1) $(3) $(4) $(NPROC) $(ASAP7_SLOW_LIBS)
endef

# $(1) file list, $(2) top, $(3) sdc, $(4) netlist out, $(5) endpoint pins; paths into those pins with and
# without wires
define synth_paths_run
SYNTH_PATHS='$(5)' SYNTH_KEEP="$(if $(filter $(TOP),$(2)),$(SYNTH_KEEP_TOP))" $(GATESYN) tools/synth_paths.tcl $(2) $(1) $(3) $(4) $(NPROC) $(ASAP7_SLOW_LIBS)
endef

# $(1) file list, $(2) top, $(3) sdc, $(4) netlist out, $(5) extra options
define synth_run
$(GATESYN) --top $(2) $(addprefix --lib ,$(ASAP7_SLOW_LIBS)) --threads $(NPROC) --sdc $(3) --same-polarity -o $(4) $(5) -f $(1)
endef

# Cell models of the ASAP7 platform for netlist simulation, regular threshold voltage
ASAP7_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELL_MODELS = $(sort $(wildcard $(ASAP7_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v)) $(ASAP7_CELL_DIR)/empty.v

# $(1) file list, $(2) netlist, $(3) top, $(4) seed, $(5) extra options. Registers of the netlist start
# unknown, and the cells' timing is off. The build and the simulation keep to NETLIST_THREADS
# threads (one by default), so that a run takes one core of the shared machine.
NETLIST_THREADS ?= 1
define netlist_sim_run
$(POPPY) sim --threads $(NETLIST_THREADS) --build-threads $(NETLIST_THREADS) -f $(1) $(2) $(ASAP7_CELL_MODELS) -nospecify --top $(3) --seed $(4) $(5)
endef

tools-versions:
	@$(POPPY) --version 2>&1 | head -n 1
	@$(GATESYN) --version 2>&1 | head -n 1
	@$(LAYPNR) -version 2>&1 | head -n 1
	@$(EQCHECK) --version 2>&1 | head -n 1

# A missing tool fails the run instead of skipping its step
tools-check:
	@for tool in $(POPPY) $(GATESYN); do \
	  command -v $$tool >/dev/null 2>&1 || { echo "missing tool: $$tool"; exit 1; }; \
	done

# PLACE AND ROUTE
# Layout runs outside CI under the flow scripts in $(FLOW_HOME), one unit at a time. Synthesis for layout
# repeats the flow's don't-use list for asap7 and keeps its stages for the equivalence check.
PNR_CORES ?= 3
PNR_DONT_USE := --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*'

# $(1) unit, $(2) build folder
define pnr_run
rm -rf $(2) && mkdir -p $(2)
set -o pipefail; $(call synth_run,$(PNR_F),$(1),syn/mzg.sdc,$(2)/$(1).v,--stages $(2)/stages $(PNR_DONT_USE)) 2>&1 | tee $(2)/synth.log
NUM_CORES=$(PNR_CORES) LAYPNR=$(LAYPNR) bash tools/pnr.sh $(1) $(2)
endef

# $(1) unit, $(2) build folder of a layout that was stopped; the flow goes on from its last finished step
define pnr_resume_run
NUM_CORES=$(PNR_CORES) LAYPNR=$(LAYPNR) PNR_RESUME=1 bash tools/pnr.sh $(1) $(2)
endef

# $(1) unit, $(2) build folder left by pnr_run, $(3) cell names; the routed paths into those cells at WC
define pnr_paths_run
cd $(2)/flow && PNR_PATH_CELLS='$(3)' make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk DESIGN_NAME=$(1) \
  OPENROAD_EXE=$$(command -v $(LAYPNR)) SYNTH_NETLIST_FILES=$(realpath $(2))/$(1).v NUM_CORES=$(PNR_CORES) \
  run RUN_SCRIPT=$(CURDIR)/syn/pnr/paths.tcl RUN_LOG_NAME_STEM=paths >$(realpath $(2))/paths.log 2>&1 \
  || { tail -n 20 $(realpath $(2))/paths.log; exit 1; }
grep -q '^=== path to' $(2)/flow/logs/asap7/$(1)/base/paths.log || { echo "pnr paths: no path report"; exit 1; }
cat $(2)/flow/logs/asap7/$(1)/base/paths.log
endef

# $(1) unit, $(2) build folder left by pnr_run
define eq_run
GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) SLOW_LIBS="$(ASAP7_SLOW_LIBS)" UNIT_FILES=$(PNR_F) bash tools/eq.sh $(1) $(2)
endef

# $(1) log of synth_report_run; every pattern of SYNTH_THROUGH must have reported an endpoint
define synth_through_check
awk '/^=== paths through /{ if (open && !seen) { print "synth: no path through " pins; bad = 1 } open = 1; seen = 0; pins = $$4; next } \
     /^=== /{ if (open && !seen) { print "synth: no path through " pins; bad = 1 } open = 0 } \
     open && /^Endpoint /{ seen = 1 } \
     END { if (open && !seen) { print "synth: no path through " pins; bad = 1 } exit bad }' $(1)
endef
