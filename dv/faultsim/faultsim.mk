FAULTSIM_BUILD := $(BUILD)/faultsim
FAULTSIM_VENV := $(FAULTSIM_BUILD)/venv
FAULTSIM_PY := $(FAULTSIM_VENV)/bin/python
FAULTSIM_JOBS ?= 2
FAULTSIM_SAMPLE ?= 20000
FAULTSIM_CI_SAMPLE ?= 384
FAULTSIM_FLOW = $(FAULTSIM_PY) dv/faultsim/flow.py --synth '$(SYNTH)' --synth-script $(FAULTSIM_SYNTH_SCRIPT) \
  --sim '$(SIM)' --lib-dir $(FLOW_HOME)/platforms/asap7/lib --n 8
FAULTSIM_RUN ?= full
FAULTSIM_XC_CYCLES ?= 600
FAULTSIM_XC_PICKS := 'u_side\.seq_count_q\[4\]\S*/QN/1' 'u_side\.feed_q\[1\]\S*/CLK/0' 'u_side\.exp_idx_q\[1\]\S*/QN/1'
# kyupy's own simulator on a few faults of the array, next to the fault engine, in a finished run folder
FAULTSIM_CROSSCHECK = NUMBA_CACHE_DIR=$(abspath $(1))/numba $(FAULTSIM_PY) dv/faultsim/crosscheck.py \
  --netlists $(1)/synth --traces $(1)/trace --cells dv/faultsim/asap7_cells.txt --out $(1) \
  --cycles $(FAULTSIM_XC_CYCLES) --jobs $(FAULTSIM_JOBS) $(addprefix --pick ,$(FAULTSIM_XC_PICKS))

.PHONY: faultsim faultsim-sample faultsim-crosscheck

$(FAULTSIM_VENV)/ready:
	python3 -m venv $(FAULTSIM_VENV)
	$(FAULTSIM_VENV)/bin/pip install -q kyupy==0.0.5 numpy==2.4.6 numba==0.68.1
	touch $@

faultsim: $(FAULTSIM_VENV)/ready
	$(FAULTSIM_FLOW) --build $(FAULTSIM_BUILD)/full --jobs $(FAULTSIM_JOBS) --sample $(FAULTSIM_SAMPLE)
	$(call FAULTSIM_CROSSCHECK,$(FAULTSIM_BUILD)/full)

faultsim-sample: $(FAULTSIM_VENV)/ready
	$(FAULTSIM_FLOW) --build $(FAULTSIM_BUILD)/sample --jobs 2 --batch 192 --sample $(FAULTSIM_CI_SAMPLE)

faultsim-crosscheck: $(FAULTSIM_VENV)/ready
	$(call FAULTSIM_CROSSCHECK,$(FAULTSIM_BUILD)/$(FAULTSIM_RUN))
