# layout, equivalence and gate-level runs, outside the per-landing CI

PNR_BUILD := $(CURDIR)/$(BUILD)/pnr
PNR_ONLY ?= .
export PNR_CORES ?= 4
export PNR_ROUTER := $(ROUTER_EXE)
GLS_BUILD := $(BUILD)/gls
GLS_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: pnr gls

pnr:
	@mkdir -p $(PNR_BUILD); status=0; \
	while read -r name top parameters; do \
	  case "$$name" in ''|\#*) continue ;; esac; \
	  echo "$$name" | grep -Eq '$(PNR_ONLY)' || continue; \
	  echo "layout $$name"; \
	  tools/pnr/run_unit.sh $$name $$top $(PNR_BUILD) $$parameters || status=1; \
	done < syn/pnr/units.txt; \
	python3 tools/pnr/table.py $(PNR_BUILD) syn/pnr/units.txt '$(PNR_ONLY)' || status=1; \
	exit $$status

gls:
	@mkdir -p $(GLS_BUILD)
	gatesyn tools/pnr/synth_gls.tcl 8 $(GLS_BUILD)/synth > $(GLS_BUILD)/synth.log 2>&1 || \
	  { tail -20 $(GLS_BUILD)/synth.log; exit 1; }
	sed 's/^module mnt_top(/module mnt_top_netlist(/' $(GLS_BUILD)/synth/mnt_top.v > $(GLS_BUILD)/mnt_top_netlist.v
	python3 dv/gls/make_wrapper.py rtl/top/mnt_top.v $(GLS_BUILD)/mnt_top_gls.v
	@$(SIM) -f dv/gls/gls.f $(GLS_BUILD)/mnt_top_gls.v $(GLS_BUILD)/mnt_top_netlist.v $(GLS_CELLS) \
	  --top tb --seed 1 -GN=8 -nospecify +TEST=smoke > $(GLS_BUILD)/smoke.log 2>&1; code=$$?; \
	  grep -E "^gate level:|^top smoke:" $(GLS_BUILD)/smoke.log; \
	  grep -q "^gate level: control outputs known after reset:" $(GLS_BUILD)/smoke.log || \
	    { echo "gls: the reset check did not run"; exit 1; }; \
	  grep -q "^top smoke: [1-9][0-9]* passed, 0 failed" $(GLS_BUILD)/smoke.log || \
	    { echo "gls: smoke test failed, see $(GLS_BUILD)/smoke.log"; exit 1; }; \
	  [ $$code -eq 0 ] || { echo "gls: simulator exit $$code"; exit 1; }; \
	  echo "gls: PASS"
