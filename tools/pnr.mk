# layout, equivalence and gate-level runs, outside the per-landing CI

export PNR_CORES ?= $(shell nproc)
PNR_SIZES := 32 8
export PNR_ROUTER := $(ROUTER_EXE)
TOP_BUILD := $(CURDIR)/$(BUILD)/pnr_top
GLS_ROUTED := $(TOP_BUILD)/n8/flow/results/asap7/mnt_top_n8/base/6_final.v
GLS_SYNTH := $(TOP_BUILD)/n8/synth/mnt_top.v
N ?= 8
GLS_BUILD := $(BUILD)/gls
GLS_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: pnr pnr-top gls gls-units

# every size is laid out and the gate-level test run before a failure is reported
pnr:
	@rm -f $(TOP_BUILD)/verdicts.txt $(TOP_BUILD)/verdicts.new
	@$(if $(and $(filter 32,$(PNR_SIZES)),$(filter 8,$(PNR_SIZES))),true, \
	  echo "pnr: the sizes must include 32 and 8, not '$(PNR_SIZES)'"; exit 1)
	@mkdir -p $(TOP_BUILD); \
	status=0; for size in $(PNR_SIZES); do \
	  tools/pnr/run_top.sh $$size $(TOP_BUILD) && echo "pnr N=$$size: PASS" >> $(TOP_BUILD)/verdicts.new || \
	    { status=1; echo "pnr N=$$size: FAIL" >> $(TOP_BUILD)/verdicts.new; }; \
	done; \
	$(MAKE) --no-print-directory gls && echo "gls N=8: PASS" >> $(TOP_BUILD)/verdicts.new || \
	  { status=1; echo "gls N=8: FAIL" >> $(TOP_BUILD)/verdicts.new; }; \
	mv $(TOP_BUILD)/verdicts.new $(TOP_BUILD)/verdicts.txt; cat $(TOP_BUILD)/verdicts.txt; \
	[ $$status -eq 0 ] || { echo "pnr: FAIL"; exit 1; }; echo "pnr: PASS"

pnr-top:
	@tools/pnr/run_top.sh $(N) $(TOP_BUILD)

gls:
	@test -f $(GLS_ROUTED) || { echo "gls: no routed netlist at N = 8, run make pnr-top N=8 first"; exit 1; }
	@test -f $(GLS_SYNTH) || { echo "gls: no synthesized netlist at N = 8 beside the routed one, run make pnr-top N=8"; exit 1; }
	@newer=$$(find rtl $(GLS_SYNTH) -type f -newer $(GLS_ROUTED) | head -1); [ -z "$$newer" ] || \
	  { echo "gls: the routed netlist at N = 8 is older than $$newer, run make pnr-top N=8 again"; exit 1; }
	@mkdir -p $(GLS_BUILD)/routed
	sed 's/^module mnt_top (/module mnt_top_netlist (/' $(GLS_ROUTED) > $(GLS_BUILD)/routed/mnt_top_netlist.v
	python3 dv/gls/make_wrapper.py flat rtl/top/mnt_top.v $(GLS_BUILD)/routed/mnt_top_gls.v \
	  $(GLS_SYNTH) $(GLS_ROUTED) dv/tb/tb_mnt_top.sv dv/tb/mnt_tb_pkg.sv \
	  $(wildcard dv/tb/ext/*.svh) dv/gls/mnt_tb_inject.sv
	@$(SIM) -f dv/gls/gls.f $(GLS_BUILD)/routed/mnt_top_gls.v $(GLS_BUILD)/routed/mnt_top_netlist.v $(GLS_CELLS) \
	  --top tb --seed 1 -GN=8 -nospecify +TEST=smoke > $(GLS_BUILD)/routed/smoke.log 2>&1; code=$$?; \
	  grep -E "^gate level:|^top smoke:" $(GLS_BUILD)/routed/smoke.log; \
	  grep -q "^gate level: control outputs known after reset:" $(GLS_BUILD)/routed/smoke.log || \
	    { echo "gls: the reset check did not run"; exit 1; }; \
	  grep -q "^top smoke: [1-9][0-9]* passed, 0 failed" $(GLS_BUILD)/routed/smoke.log || \
	    { echo "gls: smoke test failed, see $(GLS_BUILD)/routed/smoke.log"; exit 1; }; \
	  [ $$code -eq 0 ] || { echo "gls: simulator exit $$code"; exit 1; }; \
	  echo "gls: PASS"

gls-units:
	@mkdir -p $(GLS_BUILD)/units
	gatesyn tools/pnr/synth_gls.tcl 8 $(GLS_BUILD)/units/synth > $(GLS_BUILD)/units/synth.log 2>&1 || \
	  { tail -20 $(GLS_BUILD)/units/synth.log; exit 1; }
	sed 's/^module mnt_top(/module mnt_top_netlist(/' $(GLS_BUILD)/units/synth/mnt_top.v > $(GLS_BUILD)/units/mnt_top_netlist.v
	python3 dv/gls/make_wrapper.py units rtl/top/mnt_top.v $(GLS_BUILD)/units/mnt_top_gls.v
	@$(SIM) -f dv/gls/gls.f $(GLS_BUILD)/units/mnt_top_gls.v $(GLS_BUILD)/units/mnt_top_netlist.v $(GLS_CELLS) \
	  --top tb --seed 1 -GN=8 -nospecify +TEST=smoke > $(GLS_BUILD)/units/smoke.log 2>&1; code=$$?; \
	  grep -E "^gate level:|^top smoke:" $(GLS_BUILD)/units/smoke.log; \
	  grep -q "^gate level: control outputs known after reset:" $(GLS_BUILD)/units/smoke.log || \
	    { echo "gls: the reset check did not run"; exit 1; }; \
	  grep -q "^top smoke: [1-9][0-9]* passed, 0 failed" $(GLS_BUILD)/units/smoke.log || \
	    { echo "gls: smoke test failed, see $(GLS_BUILD)/units/smoke.log"; exit 1; }; \
	  [ $$code -eq 0 ] || { echo "gls: simulator exit $$code"; exit 1; }; \
	  echo "gls: PASS"
