# Besra-NPU build and test entry points
SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

RTL_FILES := $(shell cat rtl/full.f)
UNIT_TESTS := $(sort $(notdir $(wildcard dv/unit/*)))
TOP_TESTS := $(sort $(notdir $(wildcard dv/top/*)))
LINT_WAIVERS := rtl/lint_waivers.vlt

.PHONY: all lint test elab clean $(addprefix test-,$(UNIT_TESTS) $(TOP_TESTS))

all: lint test elab

# Lint both builds with Verilator and slang
lint:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f rtl/full.f --top-module bnp_top
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f rtl/pnr.f --top-module bnp_top
	$(SLANG) -q --top bnp_top -f rtl/full.f
	$(SLANG) -q --top bnp_top -f rtl/pnr.f

# Every unit and top-level test, with a closing count
test:
	@dv/run_tests $(BUILD) $(UNIT_TESTS:%=dv/unit/%) $(TOP_TESTS:%=dv/top/%)

test-%:
	@dv/run_tests $(BUILD) $(wildcard dv/unit/$* dv/top/$*)

# Whole-design elaboration in Yosys, failing on latches, loops and bad drivers
elab:
	TMPDIR=/tmp $(YOSYS) -q -c syn/elab.tcl

clean:
	rm -rf $(BUILD)
