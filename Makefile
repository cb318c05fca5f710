# Minas-RMT lint, elaboration, test and implementation

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

VENV := .venv
PYTHON := $(VENV)/bin/python
VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
YOSYS ?= yosys
STA ?= sta
FLOW_HOME ?= /opt/orfs/flow
export FLOW_HOME

# Builds and the tops checked in each. A build names its own top here once
# that module exists. The _small builds are the same tops at the reduced sizes
# of MNS_LAYOUT_SMALL.
BUILDS := nic switch nic_small switch_small
nic_FLIST := rtl/nic.f
switch_FLIST := rtl/switch.f
nic_TOPS ?= mns_nic_top
switch_TOPS ?= mns_switch_top
nic_small_FLIST := $(nic_FLIST)
switch_small_FLIST := $(switch_FLIST)
nic_small_TOPS ?= $(nic_TOPS)
switch_small_TOPS ?= $(switch_TOPS)
nic_small_DEFINES := -DMNS_LAYOUT_SMALL
switch_small_DEFINES := -DMNS_LAYOUT_SMALL
WAIVERS := rtl/lint_waivers.vlt

# One block for synthesis and layout. Only the default RAM takes the
# default parameters, and any other block gets none unless PARAMS is given.
TOP ?= mns_ram_1r1w
FLIST ?= rtl/common/common.f
DESIGN ?= $(TOP)
PARAMS ?= $(if $(filter mns_ram_1r1w,$(DESIGN)),DEPTH=1024 WIDTH=64)

.PHONY: ci ci-checks venv lint lint-format elab tops test coverage coverage-report model-speed formal mutants mutant-proofs soak reset-probe model-profile synth netlist-test stage-timing unit-timing parser-timing pnr pnr-report netlist-reset macro-inputs clean

# Parallel jobs, from the cores this run may use (nproc follows taskset).
# At most four checks run beside the top builds and the tests, and the
# elaborations take turns on a lock, because one full-size elaboration with
# the egress pipeline passed 8.7 GiB.
JOBS ?= $(shell nproc)
CHECK_JOBS ?= $(shell echo $$(( $(JOBS) < 4 ? $(JOBS) : 4 )))

# Checks of the CI run. The proofs run one after another, so they start
# first, and the reduced-size elaborations are the smallest, so they go last.
CI_CHECKS := formal lint-format $(addprefix lint-,$(BUILDS)) elab-nic elab-switch elab-nic_small elab-switch_small

ci-checks: $(CI_CHECKS)

# Lint, elaborate and prove in the background while the tops build and the
# tests run on coverage builds, then check the coverage
ci: export MNS_COVERAGE := 1
ci:
	mkdir -p build
	$(MAKE) -j$(CHECK_JOBS) --output-sync=target $(CI_CHECKS) > build/checks.log 2>&1 & checks=$$!; status=0; \
	  $(MAKE) tops && $(MAKE) test || status=1; \
	  wait $$checks || status=1; cat build/checks.log; exit $$status
	$(MAKE) coverage-report

venv: $(VENV)/.installed

$(VENV)/.installed: requirements-dv.txt
	@echo "== venv"
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet --disable-pip-version-check -r requirements-dv.txt
	touch $@

lint: lint-format $(addprefix lint-,$(BUILDS))

# Fail on any RTL file that Verible would format differently
lint-format:
	@echo "== lint format with Verible"
	@status=0; for file in $(wildcard rtl/*/*.sv rtl/common/macros/*.sv syn/orfs/groups/*.sv); do \
	  $(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1 || { echo "   not formatted: $$file"; status=1; }; \
	done; exit $$status

lint-%:
	$(if $($*_TOPS),,$(error no tops listed for build $*))
	@echo "== lint $* with Verilator: $($*_TOPS)"
	@for top in $($*_TOPS); do \
	  echo "   $$top"; \
	  $(VERILATOR) --lint-only --quiet-stats -Wall $($*_DEFINES) --top-module $$top -F $($*_FLIST) $(WAIVERS); \
	done
	@echo "== lint $* with slang"
	$(SLANG) --quiet -Werror $($*_DEFINES) -F $($*_FLIST) $(addprefix --top ,$($*_TOPS))


elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(if $($*_TOPS),,$(error no tops listed for build $*))
	@echo "== elab $*: $($*_TOPS)"
	@mkdir -p build/elab/$*
	FLIST=$($*_FLIST) TOPS="$($*_TOPS)" DEFINES="$($*_DEFINES)" OUT_DIR=build/elab/$* \
	  flock build/elab/lock $(YOSYS) -q -l build/elab/$*/elab.log -c syn/elab.tcl

# Unit inputs that reach a RAM macro pin without a flop, every unit of
# both builds at full and reduced sizes (outside CI)
macro-inputs:
	@echo "== unit inputs to macro pins"
	OUT_DIR=$(CURDIR)/build/macro_inputs YOSYS=$(YOSYS) syn/macro_inputs.sh

# Build each top once, shared by all its tests
tops: venv
	@echo "== top builds"
	$(PYTHON) -m dv.common.top_runner

test: venv
	@echo "== test"
	$(PYTHON) -m pytest -n $(JOBS) --maxschedchunk 1 -v --durations=25 dv

# Line, branch and cover-point coverage of every test, outside CI
COVERAGE_JOBS ?= $(JOBS)

coverage: venv
	@echo "== coverage"
	$(PYTHON) -m dv.common.coverage run -n $(COVERAGE_JOBS) --maxschedchunk 1 -v --durations=25 -m "not mutant" dv

# Merge the counters that the tests wrote under MNS_COVERAGE=1 and check them
coverage-report: venv
	@echo "== coverage report"
	MNS_COVERAGE=1 $(PYTHON) -m dv.common.coverage report

# CPU time of the reference model alone on 20,000 frames of the tenant set, outside CI
model-speed: venv
	@echo "== model speed"
	$(PYTHON) -m dv.model.speed $(MODEL_SPEED_ARGS)

# SymbiYosys proofs at reduced sizes
formal: venv
	@echo "== formal"
	$(PYTHON) dv/formal/run.py

mutants: venv
	@echo "== mutants"
	$(PYTHON) scripts/mutants.py run $(MUTANTS_ARGS)

# Equivalence proofs of the waived mutants. The editor check takes about five
# minutes, so only its two quicker proofs are part of make formal.
mutant-proofs: venv
	@echo "== mutant proofs"
	$(PYTHON) dv/formal/run.py --build build/mutant_proofs --only mutant_cfg_banks deparser_push mutant_deparser_editor

# Resets of 1 to 3 cycles placed in every activity of both tops at the
# full and the reduced sizes, outside CI
reset-probe: venv
	@echo "== reset probe"
	$(PYTHON) -m pytest -n $(JOBS) --maxschedchunk 1 -v --durations=10 dv/run_reset_probe.py $(if $(PROBE_BUILD),-k "test_$(PROBE_BUILD)[")

# Profile of the Verilated NIC top with perf and the phase split of a short
# test, outside CI
model-profile: venv
	@echo "== model profile"
	$(PYTHON) scripts/model_profile.py record random_traffic
	$(PYTHON) scripts/model_profile.py phases latency

# Random-traffic tests of both tops once per seed, outside CI, for example
# make soak SEEDS="11 12 13"
SEEDS ?=

soak: venv
	$(if $(strip $(SEEDS)),,$(error give the seeds, for example make soak SEEDS="11 12 13"))
	@echo "== soak, seeds $(SEEDS)"
	$(PYTHON) -m dv.common.soak $(SEEDS)

# Every unit at full size and the paths between them, one at a time, then
# the table of results (make synth), or one block when TOP is given on the
# command line (make synth TOP=... FLIST=... PARAMS=...). SYNTH_UNITS picks
# the units to run again, and the table still lists every unit.
SYNTH_UNITS ?= cfg ingress ingress_switch egress egress_switch landing landing_switch buffer \
  buffer_switch deparser deparser_switch deparser_egress stage stage_egress parser parser_egress \
  core core_switch

synth:
ifeq ($(origin TOP),file)
	@echo "== synth every unit: $(SYNTH_UNITS)"
	UNITS="$(SYNTH_UNITS)" syn/synth_units.sh
else
	@echo "== synth $(TOP) $(PARAMS)"
	@mkdir -p build/synth
	TMPDIR=/tmp TOP=$(TOP) FLIST=$(FLIST) PARAMS="$(PARAMS)" OUT_DIR=build/synth \
	  $(YOSYS) -q -l build/synth/$(TOP).log -c syn/synth.tcl
	TOP=$(TOP) OUT_DIR=build/synth $(STA) -no_init -no_splash -exit syn/sta.tcl > build/synth/$(TOP).sta.log
	@cat build/synth/$(TOP).wns.rpt
	@grep -i "chip area" build/synth/$(TOP).stat.rpt
endif

# Full-size unit with buffered fanout at the slow corner, for example
# make unit-timing UNIT=buffer. The stage takes about an hour. UNIT=core
# joins the interface logic of every unit to time the paths between them.
UNIT ?= stage
TIMING_UNITS := stage stage_egress ingress buffer deparser deparser_egress egress landing cfg core \
  ingress_switch buffer_switch deparser_switch egress_switch landing_switch core_switch
# Source counts as mns_core sets them
cfg_TIMING_PARAMS := N_ECC_SOURCES=17 N_INIT_SOURCES=20
# Egress instances with the parameters mns_core gives them
stage_egress_TIMING_TOP := mns_stage
stage_egress_TIMING_PARAMS := EGRESS=1 EXACT_BUCKETS=256 STASH_ENTRIES=16 TERNARY_ENTRIES=64 \
  STATEFUL_DEPTH=8192
deparser_egress_TIMING_TOP := mns_deparser
deparser_egress_TIMING_PARAMS := EGRESS=1
# Switch build instances with the parameters mns_switch_top gives mns_core.
# The egress deparser reads N_OUTPUTS only in ingress mode, so it has none.
ingress_switch_TIMING_TOP := mns_ingress
ingress_switch_TIMING_PARAMS := N_PORTS=4
buffer_switch_TIMING_TOP := mns_buffer
buffer_switch_TIMING_PARAMS := N_PORTS=4
deparser_switch_TIMING_TOP := mns_deparser
deparser_switch_TIMING_PARAMS := N_OUTPUTS=4
egress_switch_TIMING_TOP := mns_egress
egress_switch_TIMING_PARAMS := N_OUTPUTS=4
landing_switch_TIMING_TOP := mns_landing
landing_switch_TIMING_PARAMS := N_OUTPUTS=4 OUT_BYTES=32
core_switch_TIMING_TOP := mns_core
core_switch_TIMING_PARAMS := N_PORTS=4 N_OUTPUTS=4 OUT_BYTES=32

unit-timing:
	$(if $(filter $(UNIT),$(TIMING_UNITS)),,$(error UNIT must be one of $(TIMING_UNITS)))
	@echo "== $(UNIT) timing"
	OUT_DIR=$(CURDIR)/build/unit_timing/$(UNIT) TOPS=$(or $($(UNIT)_TIMING_TOP),mns_$(UNIT)) \
	  FLIST=$(CURDIR)/rtl/nic.f PARAMS="$($(UNIT)_TIMING_PARAMS)" YOSYS=$(YOSYS) syn/unit_timing.sh

stage-timing:
	$(MAKE) unit-timing UNIT=stage

# Whole parser and one parse step at the slow corner, about an hour.
# PARSER_EGRESS=1 times the egress parser instead. The parse step has no
# EGRESS parameter, so its figure covers both parsers.
PARSER_EGRESS ?= 0

parser-timing:
ifeq ($(PARSER_EGRESS),1)
	@echo "== egress parser timing"
	OUT_DIR=$(CURDIR)/build/timing_egress TOPS=mns_parser PARAMS=EGRESS=1 syn/parser_timing.sh
else
	@echo "== parser timing"
	OUT_DIR=$(CURDIR)/build/timing syn/parser_timing.sh
endif

PNR_CORES ?= $(shell nproc)
PNR_WORK ?= $(CURDIR)/build/pnr
# Flow target, for example PNR_TARGET=synth to stop after synthesis
PNR_TARGET ?=
# PNR_SMALL=1 lays the block out at the reduced sizes of MNS_LAYOUT_SMALL
PNR_SMALL ?= 0

pnr:
	@echo "== pnr $(DESIGN) $(PARAMS) small=$(PNR_SMALL) $(PNR_TARGET)"
	@mkdir -p $(PNR_WORK)
	TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/orfs/config.mk \
	  WORK_HOME=$(PNR_WORK) DESIGN=$(DESIGN) FLIST=$(CURDIR)/$(FLIST) PARAMS="$(PARAMS)" \
	  LAYOUT_SMALL=$(PNR_SMALL) NUM_CORES=$(PNR_CORES) $(PNR_TARGET)

# Figures of a finished block: unrouted nets, router DRC, setup and hold
# slack at both WC and BC with extracted parasitics, cells, area. With
# PNR_TARGET=grt, the figures of a block stopped after global routing, with
# wires estimated from its routing guides.
OPENROAD ?= openroad
PNR_BLOCK_DIR = asap7/$(DESIGN)/base
PNR_REPORT_STAGE = $(if $(filter grt,$(PNR_TARGET)),5_1_grt,6_final)
PNR_REPORT_LOG = $(if $(filter grt,$(PNR_TARGET)),5_1_grt_corner_slack.log,6_corner_slack.log)

pnr-report:
	$(if $(filter-out grt,$(PNR_TARGET)),$(error pnr-report reads a routed block, or with PNR_TARGET=grt a globally routed one))
	@echo "== pnr report $(DESIGN) in $(PNR_WORK), $(PNR_REPORT_STAGE)"
	STAGE=$(PNR_REPORT_STAGE) RESULTS_DIR=$(PNR_WORK)/results/$(PNR_BLOCK_DIR) REPORTS_DIR=$(PNR_WORK)/reports/$(PNR_BLOCK_DIR) \
	  $(OPENROAD) -no_init -exit syn/orfs/corner_slack.tcl > $(PNR_WORK)/logs/$(PNR_BLOCK_DIR)/$(PNR_REPORT_LOG)
	python3 syn/orfs/pnr_report.py $(PNR_WORK) $(DESIGN) --stage $(if $(filter grt,$(PNR_TARGET)),grt,route)

# Synthesized netlist of one unit from X through reset in Icarus, for
# example make netlist-reset DESIGN=mns_egress PNR_SMALL=1. NO_RESET=1 runs
# a copy that never asserts reset and passes only if the check then fails.
# EGRESS=1 gives the testbench the widths of an egress-mode block.
NETLIST ?= $(PNR_WORK)/results/$(PNR_BLOCK_DIR)/1_2_yosys.v
NO_RESET ?= 0
EGRESS ?= 0

netlist-reset:
	OUT_DIR=$(CURDIR)/build/netlist LAYOUT_SMALL=$(PNR_SMALL) NO_RESET=$(NO_RESET) EGRESS=$(EGRESS) \
	  dv/netlist/reset_x.sh $(DESIGN) $(NETLIST)

# NIC top with one unit's netlist from make synth or make unit-timing,
# flattened to generic gates, under random traffic (outside CI). The
# stage's netlist takes the instance with STAGE_ID 0. SMALL=1 synthesizes
# the unit at the reduced sizes with the flow's synthesis step in its own
# PNR_WORK and runs the NIC top at those sizes, for example
# make netlist-test UNIT=parser SMALL=1 PNR_CORES=2
SMALL ?= 0
NETLIST_UNITS := cfg ingress egress buffer deparser stage parser

ifeq ($(SMALL),1)
NETLIST_BUILD = $(CURDIR)/build/netlist_top/$(UNIT)_small
UNIT_NETLIST ?= $(NETLIST_BUILD)/pnr/results/asap7/mns_$(UNIT)/base/1_2_yosys.v
else
NETLIST_BUILD = $(CURDIR)/build/netlist_top/$(UNIT)
UNIT_NETLIST ?= $(CURDIR)/build/$(if $(filter parser,$(UNIT)),timing,unit_timing/$(UNIT))/mns_$(UNIT).v
endif

netlist-test: venv
	$(if $(filter $(UNIT),$(NETLIST_UNITS)),,$(error UNIT must be one of $(NETLIST_UNITS)))
	@echo "== netlist test $(UNIT), reduced sizes $(SMALL)"
ifeq ($(SMALL),1)
	$(MAKE) pnr DESIGN=mns_$(UNIT) FLIST=rtl/nic.f PARAMS= PNR_SMALL=1 PNR_TARGET=synth PNR_WORK=$(NETLIST_BUILD)/pnr
endif
	@test -f $(UNIT_NETLIST) || { echo "== no netlist at $(UNIT_NETLIST), run make synth SYNTH_UNITS=$(UNIT) first"; exit 1; }
	@mkdir -p $(NETLIST_BUILD)
	TMPDIR=/tmp TOP=mns_$(UNIT) NETLIST=$(UNIT_NETLIST) OUT_DIR=$(NETLIST_BUILD) \
	  $(YOSYS) -q -l $(NETLIST_BUILD)/netlist_sim.log -c syn/netlist_sim.tcl
	MNS_LAYOUT_SMALL=$(SMALL) MNS_BUILD_ROOT=$(NETLIST_BUILD) \
	  $(PYTHON) -m dv.netlist.netlist_top $(UNIT) $(NETLIST_BUILD)/mns_$(UNIT)_netlist.v

clean:
	rm -rf build
