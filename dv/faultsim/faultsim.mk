FAULTSIM_BUILD := $(BUILD)/faultsim
FAULTSIM_VENV := $(FAULTSIM_BUILD)/venv
FAULTSIM_PY := $(FAULTSIM_VENV)/bin/python
FAULTSIM_JOBS ?= 2
FAULTSIM_SAMPLE ?= 20000
FAULTSIM_CI_SAMPLE ?= 384
FAULTSIM_FLOW = $(FAULTSIM_PY) dv/faultsim/flow.py --synth '$(SYNTH)' --synth-script $(FAULTSIM_SYNTH_SCRIPT) \
  --sim '$(SIM)' --lib-dir $(FLOW_HOME)/platforms/asap7/lib --n 8

.PHONY: faultsim faultsim-sample

$(FAULTSIM_VENV)/ready:
	python3 -m venv $(FAULTSIM_VENV)
	$(FAULTSIM_VENV)/bin/pip install -q kyupy==0.0.5 numpy==2.4.6 numba==0.68.1
	touch $@

faultsim: $(FAULTSIM_VENV)/ready
	$(FAULTSIM_FLOW) --build $(FAULTSIM_BUILD)/full --jobs $(FAULTSIM_JOBS) --sample $(FAULTSIM_SAMPLE)

faultsim-sample: $(FAULTSIM_VENV)/ready
	$(FAULTSIM_FLOW) --build $(FAULTSIM_BUILD)/sample --jobs 2 --batch 192 --sample $(FAULTSIM_CI_SAMPLE)
