# Build, lint and test targets of the entropy codec.

include tools/flow.mk

BUILD ?= build
TOP := ez_cabac_top
RTL_F := rtl/ez_cabac_top.f
MACRO_F := dv/macros/macros.f
JOBS ?= $(shell nproc)

.PHONY: all lint lint-verilator lint-slang elab test coverage formal mutants synth clean
.PHONY: pnr equiv gate-test gate-reset

all: lint elab test

lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall -Irtl -f $(MACRO_F) -f $(RTL_F) --top-module $(TOP)

lint-slang:
	slang -q -Irtl -f $(MACRO_F) -f $(RTL_F) --top $(TOP)

elab:
	$(SYNTH_LINT) --top $(TOP) $(addprefix --ours ,$(shell grep -v '^\s*\#' $(MACRO_F))) \
	  -f $(RTL_F)

test:
	SIM="$(SIM)" BUILD=$(BUILD) TB_OUT=$(BUILD)/tb JOBS=$(JOBS) dv/scripts/regress.sh dv/tests.list dv/tb/tests.list

coverage:
	BUILD=$(BUILD) JOBS=$(JOBS) dv/scripts/coverage.sh

formal:
	BUILD=$(BUILD) formal/run.sh

synth:
	tools/synth.sh $(BUILD)/synth

# LAYOUT AND GATE LEVEL
# These run outside CI. make pnr lays out the whole design with OpenROAD-flow-scripts, prints the
# figures, and fails on an open net, a DRC violation, negative slack at either corner or an
# equivalence that is not proved. Every check runs before the target fails.
PNR_DIR := $(BUILD)/pnr
PNR_CORES ?= 4
PNR_NETLIST := $(PNR_DIR)/synth/$(TOP).v
PNR_FLOW := $(abspath $(PNR_DIR)/flow)
RTL_SOURCES := $(shell grep -v '^+' $(RTL_F)) $(shell grep -v '^\s*\#' $(MACRO_F))

$(PNR_NETLIST): $(RTL_SOURCES) syn/constraints.sdc tools/synth.sh
	SYNTH_THREADS=$(PNR_CORES) SYNTH_STAGES=1 tools/synth.sh $(PNR_DIR)/synth

pnr: $(PNR_NETLIST)
	$(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_FLOW) \
	  NUM_CORES=$(PNR_CORES) SYNTH_NETLIST_FILES=$(abspath $(PNR_NETLIST)) $(PNR_FLOW_ARGS) finish
	status=0; \
	syn/layout_report.py $(PNR_FLOW) >$(PNR_DIR)/layout_report.txt || status=1; \
	cat $(PNR_DIR)/layout_report.txt; \
	$(EQUIV_ROUTED) $(PNR_DIR) || status=1; \
	exit $$status

# make equiv synthesizes each unit of the top as its own top and proves it equal to its RTL, then
# proves the top's own logic with the units as black boxes. Every unit runs before the target fails.
EQUIV_DIR := $(BUILD)/equiv
EQUIV_CORES ?= 2

equiv:
	SYNTH_THREADS=$(EQUIV_CORES) EQUIV_THREADS=$(EQUIV_CORES) $(EQUIV_UNITS) $(EQUIV_DIR)

gate-test: $(PNR_NETLIST)
	$(GATE_SIM) test $(PNR_NETLIST) $(BUILD)/gate/test

gate-reset: $(PNR_NETLIST)
	$(GATE_SIM) reset $(PNR_NETLIST) $(BUILD)/gate/reset

mutants:
	SIM="$(SIM)" BUILD=$(BUILD) JOBS=$(JOBS) dv/scripts/mutants.sh dv/mutants.tsv
	formal/mutants/run.sh

clean:
	rm -rf $(BUILD)
