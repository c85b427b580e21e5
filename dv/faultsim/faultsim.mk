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
# one requantization lane with its checker, one run per k of the modulus 2^k - 1
FAULTSIM_LANE_TOP ?= mnt_out_qlane
FAULTSIM_LANE_MODULI ?= 2 4 8
FAULTSIM_LANE_VALUES ?= 3000
FAULTSIM_LANE = NUMBA_CACHE_DIR=$(abspath $(FAULTSIM_BUILD)/lane/numba) $(FAULTSIM_PY) dv/faultsim/lane.py \
  --synth '$(SYNTH)' --synth-script $(FAULTSIM_SYNTH_SCRIPT) --lib-dir $(FLOW_HOME)/platforms/asap7/lib \
  --build $(FAULTSIM_BUILD)/lane --top $(FAULTSIM_LANE_TOP) --moduli '$(FAULTSIM_LANE_MODULI)' \
  --values $(FAULTSIM_LANE_VALUES) --jobs $(FAULTSIM_JOBS)

.PHONY: faultsim faultsim-sample faultsim-crosscheck faultsim-lane

$(FAULTSIM_VENV)/ready:
	python3 -m venv $(FAULTSIM_VENV)
	$(FAULTSIM_VENV)/bin/pip install -q kyupy==0.0.5 numpy==2.4.6 numba==0.68.1
	touch $@

faultsim: $(FAULTSIM_VENV)/ready
	$(FAULTSIM_FLOW) --build $(FAULTSIM_BUILD)/full --jobs $(FAULTSIM_JOBS) --sample $(FAULTSIM_SAMPLE)
	$(call FAULTSIM_CROSSCHECK,$(FAULTSIM_BUILD)/full)
	$(FAULTSIM_LANE)

faultsim-sample: $(FAULTSIM_VENV)/ready
	$(FAULTSIM_FLOW) --build $(FAULTSIM_BUILD)/sample --jobs 2 --batch 192 --sample $(FAULTSIM_CI_SAMPLE)

faultsim-crosscheck: $(FAULTSIM_VENV)/ready
	$(call FAULTSIM_CROSSCHECK,$(FAULTSIM_BUILD)/$(FAULTSIM_RUN))

faultsim-lane: $(FAULTSIM_VENV)/ready
	$(FAULTSIM_LANE)
