# tool commands used by the Makefile

# simulator
SIM := poppy sim
SIM_LINT := poppy sim --lint-only
SIM_RANDOM_STATE = --two-state=random:$(1) --two-state-module mnt_top

# elaboration check: no latch, loop, undriven or multiply driven net
ELAB := gatesyn lint --rules chip --no-latches

# synthesis and counting
SYNTH := gatesyn
SYNTH_SCRIPT := tools/synth.tcl
SYNTH_SUMMARY := tools/synth_summary.sh

# router and equivalence, under the flow scripts installed here
FLOW_HOME ?= /opt/orfs/flow
export FLOW_HOME
ROUTER_EXE := /usr/local/bin/laypnr
EQUIV := eqcheck

# netlists of the array and the accumulator for fault simulation
FAULTSIM_SYNTH_SCRIPT := tools/faultsim_synth.tcl
