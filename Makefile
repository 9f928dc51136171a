# Build, lint and test targets of the entropy codec.

include tools/flow.mk

BUILD ?= build
TOP := ez_cabac_top
RTL_F := rtl/ez_cabac_top.f
MACRO_F := dv/macros/macros.f
JOBS ?= $(shell nproc)

.PHONY: all lint lint-verilator lint-slang elab test coverage formal mutants synth clean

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

mutants:
	SIM="$(SIM)" BUILD=$(BUILD) JOBS=$(JOBS) dv/scripts/mutants.sh dv/mutants.tsv
	formal/mutants/run.sh

clean:
	rm -rf $(BUILD)
