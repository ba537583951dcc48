SHELL  := /bin/bash
NPROC  ?= $(shell nproc)
BUILD  ?= build
SEED   ?= 1
TOP    := mzg_top
RTL_F  := rtl/mzg.f

include tools/tools.mk

# Unit testbenches: dv/unit/NAME/tb.f with top module tb_NAME
UNIT_TESTS ?=

# Top-level tests: dv/top/tests/NAME.sv selected by plusarg
TOP_TESTS ?=

VERILATOR      ?= verilator
SLANG          ?= slang
VL_LINT_FLAGS  := --lint-only -Wall --top-module $(TOP) rtl/lint_waivers.vlt
VL_SIM_FLAGS   := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 --x-assign unique --x-initial unique

.PHONY: all lint test elab clean units top-tests
all: lint test elab

# LINT
lint:
	$(VERILATOR) $(VL_LINT_FLAGS) -f $(RTL_F)
	$(SLANG) --top $(TOP) -Weverything -Wno-unused -Wno-implicit-conv -f $(RTL_F)

# ELABORATION FOR SYNTHESIS
elab:
	$(call synth_lint,$(RTL_F),$(TOP))

# UNIT TESTS
units: $(addprefix unit-,$(UNIT_TESTS))

unit-%:
	$(call sim_run,dv/unit/$*/tb.f,tb_$*,$(SEED),)

vl-unit-%:
	@mkdir -p $(BUILD)/vl_$*
	$(VERILATOR) $(VL_SIM_FLAGS) -j $(NPROC) -f dv/unit/$*/tb.f --top-module tb_$* -Mdir $(BUILD)/vl_$* >$(BUILD)/vl_$*/build.log 2>&1 || (tail -n 40 $(BUILD)/vl_$*/build.log; exit 1)
	$(BUILD)/vl_$*/Vtb_$* +verilator+seed+$(SEED)

test: units

clean:
	rm -rf $(BUILD)
