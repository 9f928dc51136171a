# Commands of the simulator, synthesis, router and equivalence checker.
SIM ?= poppy sim
SIM_VERILATE ?= poppy verilate
SYNTH ?= gatesyn
PNR ?= laypnr
EQCHECK ?= eqcheck
SYNTH_LINT = $(SYNTH) lint --rules chip --no-latches

# Layout, equivalence and gate-level simulation
PNR_FLOW_ARGS = OPENROAD_EXE=$(shell command -v $(PNR))
EQUIV_ROUTED = tools/equiv_routed.sh
EQUIV_UNITS = tools/equiv_units.sh
GATE_SIM = tools/gate_sim.sh
