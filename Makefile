# Besra-NPU build and test entry points
SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

RTL_FILES := $(shell cat rtl/full.f)
UNIT_TESTS := $(sort $(notdir $(wildcard dv/unit/*)))
TOP_TESTS := $(sort $(notdir $(patsubst %/,%,$(wildcard dv/top/*/))))
LINT_WAIVERS := rtl/lint_waivers.vlt

.PHONY: all lint test elab clean ci $(addprefix test-,$(UNIT_TESTS) $(TOP_TESTS))

all: lint test elab

# CI: lint and elaboration side by side, then the proofs beside the coverage run and,
# after it, the mutant table. The proofs run at normal priority, because their limits
# are wall-clock limits, one at a time on up to three cores and on half the cores of a
# larger machine. Coverage and mutants are niced, so they take the cores that the proofs
# leave. Every step runs, and any failed step fails ci.
CI_FORMAL_JOBS := $(shell cores=$$(nproc); echo $$(( cores > 3 ? cores / 2 : 1 )))

ci:
	@status=0; mkdir -p $(BUILD); \
	$(MAKE) --no-print-directory -j 2 lint elab || { echo "ci: lint or elab failed"; status=1; }; \
	$(MAKE) --no-print-directory formal-ci FORMAL_JOBS=$(CI_FORMAL_JOBS) >$(BUILD)/formal-ci.log 2>&1 & proofs=$$!; \
	TEST_JOBS=$${TEST_JOBS:-$$(nproc)} nice -n 10 $(MAKE) --no-print-directory coverage || \
	  { echo "ci: coverage failed"; status=1; }; \
	MUTANT_PROOF_SIZES=pnr nice -n 10 $(MAKE) --no-print-directory mutants || { echo "ci: mutants failed"; status=1; }; \
	wait $$proofs; proved=$$?; cat $(BUILD)/formal-ci.log; \
	[ $$proved = 0 ] || { echo "ci: formal-ci failed"; status=1; }; \
	exit $$status

# Lint both builds with Verilator and slang
lint:
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f rtl/full.f --top-module bnp_top
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f rtl/pnr.f --top-module bnp_top
	$(SLANG) -q --top bnp_top -f rtl/full.f
	$(SLANG) -q --top bnp_top -f rtl/pnr.f

# Every unit test but the full-size twin of a pnr-size one, and every top-level test but
# the long ones, with a closing count. The full-size twins and the long top-level tests
# run under test-full, outside CI.
UNIT_FULL = $(foreach t,$(UNIT_TESTS),$(if $(filter $(t)_pnr,$(UNIT_TESTS)),$(t)))
UNIT_CI = $(filter-out $(UNIT_FULL),$(UNIT_TESTS))

test:
	@dv/run_tests $(BUILD) $(UNIT_CI:%=dv/unit/%) $(TOP_TESTS:%=dv/top/%)

.PHONY: test-full
test-full:
	@dv/run_tests $(BUILD) $(UNIT_FULL:%=dv/unit/%) $(LONG_TESTS:%=dv/top/%)

# A static pattern rule, because make does not search pattern rules for phony targets
$(addprefix test-,$(UNIT_TESTS) $(TOP_TESTS)): test-%:
	@dv/run_tests $(BUILD) $(wildcard dv/unit/$* dv/top/$*)

# Whole-design elaboration in Yosys, failing on latches, loops and bad drivers. Each build
# is its own Yosys run, so that make -j runs them side by side.
ELAB_BUILDS := full pnr

.PHONY: $(ELAB_BUILDS:%=elab-%)
elab: $(ELAB_BUILDS:%=elab-%)

$(ELAB_BUILDS:%=elab-%): elab-%:
	TMPDIR=/tmp ELAB_BUILD=$* $(YOSYS) -q -c syn/elab.tcl

clean:
	rm -rf $(BUILD)

# Synthesis and layout on ASAP7 with the OpenROAD flow in $FLOW_HOME
FLOW_CORES ?= 4
FLOW_MAKE = TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile NUM_CORES=$(FLOW_CORES)
SYNTH_WORK = $(abspath $(BUILD)/synth)
PNR_WORK = $(abspath $(BUILD)/pnr)

.PHONY: synth pnr

# Full size, synthesis and timing only, then the figures of syn/report
SYNTH_FLOW = $(FLOW_MAKE) DESIGN_CONFIG=$(CURDIR)/syn/config_synth.mk WORK_HOME=$(SYNTH_WORK)

# A variable of the flow's config, as a shell command substitution: $(call flow_var,FLOW,NAME)
flow_var = $$($(1) -s print-$(2) | sed -n 's/^$(2): //p')

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(SYNTH_FLOW) synth
	@set -o pipefail; \
	libs=$(call flow_var,$(SYNTH_FLOW),LIB_FILES) || exit 1; \
	syn/report $(SYNTH_WORK) bnp_full $$libs

# The earliest change at a unit input against the minimum input delay of the
# constraints, timed in OpenSTA at the fast corner
.PHONY: min-launch
min-launch:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	sta -no_init -exit syn/min_launch.tcl

# Layout of each unit at the proof size through routing, one after another, each with
# the figures of syn/report at both corners. PNR_UNITS picks the units, and make
# pnr-<unit> runs one. The weight decoder, activation and DMA units place the
# abstracts of their blocks (wdec_unpack, wdec_queue, act_lane, dma_wfeed and
# dma_wrport), so each block is laid out before them and writes its abstract after
# its last stage.
# The flow does not rerun a stage when a file of syn/ changes, so make pnr-<unit>
# starts from an empty work folder. PNR_KEEP=1 keeps the folder, to resume a run that
# stopped part way. make pnr-report-<unit> reads the finished layout again. When every
# check passes, both write signoff.txt in the unit's work folder with the figures, the
# commit and the changed files under rtl and syn. A parent takes a block only with a
# stamp at least as new as the block's abstract.
PNR_UNITS ?= opbuf state contain mac host_if sched job_fetch cell \
  wdec_unpack wdec_queue wdec act_lane act dma_wfeed dma_wrport dma
PNR_BLOCKS := act_lane dma_wfeed dma_wrport wdec_unpack wdec_queue
ALL_PNR_UNITS := host_if job_fetch sched dma contain wdec opbuf mac act cell state $(PNR_BLOCKS)
PNR_FLOW = $(FLOW_MAKE) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_WORK)/$* \
  BNP_UNIT=$* BNP_BLOCK_HOME=$(PNR_WORK)

PNR_KEEP ?=
PNR_SIGNOFF = $(PNR_WORK)/$*/signoff.txt
PNR_RESULTS = $(PNR_WORK)/$*/results/asap7/bnp_$*/base

# Hold repair on the routed wires between the flow's routing and fill steps, each step
# of syn/route_hold.tcl a process of its own. A finished repair leaves 5_2_hold.done
# newer than the routing it leaves behind.
PNR_HOLD_STEP = BNP_ROUTE_HOLD_STEP=$(1) $(PNR_FLOW) run \
  RUN_SCRIPT=$(CURDIR)/syn/route_hold.tcl RUN_LOG_NAME_STEM=5_2_hold_$(1)
PNR_ROUTE_HOLD = set -e; results=$(PNR_RESULTS); \
  if ! [ $$results/5_2_hold.done -nt $$results/5_2_route.odb ]; then \
    $(call PNR_HOLD_STEP,repair); \
    if [ -f $$results/5_2_hold.odb ]; then \
      $(call PNR_HOLD_STEP,route); \
      $(call PNR_HOLD_STEP,check); \
    fi; \
    touch $$results/5_2_hold.done; \
  fi

# Abstract and stamp of each block of a parent
PNR_BLOCK_CHECK = set -o pipefail; rm -f $(PNR_SIGNOFF); \
  files=$(call flow_var,$(PNR_FLOW),BNP_BLOCK_ABSTRACT) || exit 1; \
  for file in $$files; do \
    block=$${file\#$(PNR_WORK)/}; block=$${block%%/*}; stamp=$(PNR_WORK)/$$block/signoff.txt; \
    test -f $$file || { echo "pnr $*: no $$file, run make pnr-$$block first"; exit 1; }; \
    test -f $$stamp && ! test $$stamp -ot $$file || \
      { echo "pnr $*: $$block not signed off, run make pnr-$$block first"; exit 1; }; \
  done

# Figures and sign-off stamp of a finished layout
PNR_REPORT = set -o pipefail; rm -f $(PNR_SIGNOFF); \
  test -d $(PNR_WORK)/$* || { echo "pnr $*: no $(PNR_WORK)/$*, run make pnr-$* first"; exit 1; }; \
  wc=$(call flow_var,$(PNR_FLOW),WC_LIB_FILES) || exit 1; \
  bc=$(call flow_var,$(PNR_FLOW),BC_LIB_FILES) || exit 1; \
  BNP_SKIP_INCREMENTAL_REPAIR=$(call flow_var,$(PNR_FLOW),SKIP_INCREMENTAL_REPAIR) || exit 1; \
  export BNP_SKIP_INCREMENTAL_REPAIR; \
  echo "pnr $*:"; \
  syn/report --pnr $(PNR_WORK)/$* bnp_$* "$$wc" "$$bc" | tee $(PNR_SIGNOFF).new || \
    { rm -f $(PNR_SIGNOFF).new; exit 1; }; \
  commit=$$(git rev-parse HEAD) && changes=$$(git status --porcelain -- rtl syn) || \
    { rm -f $(PNR_SIGNOFF).new; exit 1; }; \
  printf '\ncommit %s\nchanged under rtl and syn:\n%s\n' "$$commit" "$$changes" \
    >>$(PNR_SIGNOFF).new && mv $(PNR_SIGNOFF).new $(PNR_SIGNOFF)

.PHONY: pnr $(addprefix pnr-,$(ALL_PNR_UNITS)) $(addprefix pnr-report-,$(ALL_PNR_UNITS))
pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; exit $$status

$(addprefix pnr-,$(ALL_PNR_UNITS)): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@$(PNR_BLOCK_CHECK)
	$(if $(filter-out 0,$(PNR_KEEP)),,rm -rf $(PNR_WORK)/$*)
	$(PNR_FLOW) 5_2_route
	@$(PNR_ROUTE_HOLD)
	$(PNR_FLOW) finish $(if $(filter $*,$(PNR_BLOCKS)),generate_abstract)
	@$(PNR_REPORT)

$(addprefix pnr-report-,$(ALL_PNR_UNITS)): pnr-report-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@$(PNR_BLOCK_CHECK)
	@$(PNR_REPORT)

# Mutation testing: every row of dv/mutants/table.tsv on its own copy, JOBS copies at a
# time, with the counts at the end. MUTANTS="m04 m05" picks rows. The proof of a proved
# row that survives runs at both sizes, and in CI at the pnr size only, because the
# full-size proof of m33 needs more than 13 GB.
.PHONY: mutants
mutants:
	@BUILD=$(abspath $(BUILD)) dv/mutants/run -j $(JOBS)

# Accuracy against onnxruntime, and the full-size runs that are too long for make test
LONG_TESTS := accuracy_full formats_full largest_matrix
TOP_TESTS := $(filter-out $(LONG_TESTS),$(TOP_TESTS))

.PHONY: accuracy accuracy-full formats-full largest-matrix

formats-full:
	@dv/run_tests $(BUILD) dv/top/formats_full

accuracy accuracy-full:
	@dv/run_tests $(BUILD) dv/top/$(subst -,_,$@); status=$$?; \
	  cat $(BUILD)/$(subst -,_,$@)/check.log 2>/dev/null; exit $$status

largest-matrix:
	@dv/run_tests $(BUILD) dv/top/largest_matrix; status=$$?; \
	  grep -h "largest_matrix:" $(BUILD)/largest_matrix/sim.log 2>/dev/null; exit $$status

# Random regression outside CI: REGRESS_SEEDS pnr seeds and REGRESS_FULL_SEEDS full-size
# seeds from REGRESS_FIRST, REGRESS_JOBS simulations at a time
REGRESS_SEEDS ?= 50
REGRESS_FULL_SEEDS ?= 3
REGRESS_FIRST ?= 1
REGRESS_JOBS ?= 2

.PHONY: regress
regress:
	@dv/top/random_jobs/regress $(BUILD) $(REGRESS_SEEDS) $(REGRESS_FULL_SEEDS) $(REGRESS_FIRST) $(REGRESS_JOBS)

# Step rates outside CI: every rate test's case at six page offsets, under the memory's
# random and oldest-first read orders, SWEEP_JOBS simulations at a time
SWEEP_JOBS ?= 2

.PHONY: rate-sweep
rate-sweep:
	@SWEEP_JOBS=$(SWEEP_JOBS) dv/rate_sweep $(BUILD)/rate_sweep

# The make test suite with line and covergroup coverage. Every test passes or fails as in
# make test and writes its own data file under $(BUILD)/coverage, and dv/coverage/report
# then merges and checks them.
.PHONY: coverage
coverage:
	@COVERAGE=1 dv/run_tests $(BUILD)/coverage $(UNIT_CI:%=dv/unit/%) $(TOP_TESTS:%=dv/top/%); \
	  status=$$?; dv/coverage/report $(BUILD)/coverage $(UNIT_CI) $(TOP_TESTS) || status=1; \
	  exit $$status

# Gate-level run of the pnr-size synthesized netlist in Icarus, every flop and macro starting
# unknown; outside CI. GATE_NETLIST names another netlist. Without it, the flow's synthesis
# of the pnr build runs first, which the flow skips while its netlist is newer than every
# RTL file. The flow does not look at rtl/full.f or syn/config.mk, so the old synthesis is
# removed when either is newer. gate-rtl runs the same bench on the RTL in Verilator.
GATE_RESULTS = $(PNR_WORK)/results/asap7/bnp_pnr/base
GATE_NETLIST ?=
GATE_FLOW = $(FLOW_MAKE) DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_WORK)

.PHONY: gate gate-rtl
gate:
	@netlist="$(GATE_NETLIST)"; \
	if [ -z "$$netlist" ]; then \
	  test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }; \
	  netlist=$(GATE_RESULTS)/1_2_yosys.v; \
	  if [ rtl/full.f -nt $$netlist ] || [ syn/config.mk -nt $$netlist ]; then \
	    $(GATE_FLOW) clean_synth || exit 1; \
	  fi; \
	  $(GATE_FLOW) synth || exit 1; \
	fi; \
	echo "gate: netlist $$netlist"; \
	dv/gate/run_gate netlist $(abspath $(BUILD)/gate) "$$netlist"

gate-rtl:
	@dv/gate/run_gate rtl $(abspath $(BUILD)/gate_rtl)

# Proofs of dv/formal, FORMAL_JOBS at a time, each within FORMAL_LIMIT seconds. A proof
# listed as failing in dv/known_issues.txt gets FORMAL_KNOWN_LIMIT, which formal-ci cuts to
# CI_FORMAL_KNOWN_LIMIT.
FORMAL_JOBS ?= 2
FORMAL_LIMIT ?= 1200
FORMAL_KNOWN_LIMIT ?= $(FORMAL_LIMIT)
CI_FORMAL_KNOWN_LIMIT ?= 300

.PHONY: formal formal-ci
formal:
	@FORMAL_JOBS=$(FORMAL_JOBS) FORMAL_LIMIT=$(FORMAL_LIMIT) \
	  FORMAL_KNOWN_LIMIT=$(FORMAL_KNOWN_LIMIT) dv/formal/run $(BUILD)

formal-ci:
	@$(MAKE) --no-print-directory formal FORMAL_KNOWN_LIMIT=$(CI_FORMAL_KNOWN_LIMIT)
