FORMAL_BUILD ?= $(or $(BUILD),build)/formal
FORMAL_JOBS ?= $(or $(JOBS),4)
FORMAL_ONLY ?=
FORMAL_SEED ?= 1

.PHONY: formal formal-faults

formal:
	python3 dv/formal/run.py --build $(FORMAL_BUILD) --sim '$(SIM)' --jobs $(FORMAL_JOBS) \
	  --seed $(FORMAL_SEED) --only '$(FORMAL_ONLY)'

formal-faults:
	python3 dv/formal/faults.py --build $(FORMAL_BUILD)/faults --sim '$(SIM)' --jobs $(FORMAL_JOBS)
