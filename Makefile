include tools/tools.mk

BUILD := build
SIZES := 8 32
RTL_F := rtl/mnt_top.f
CHK_F := rtl/mnt_chk.f
JOBS ?= $(shell nproc)
ONLY ?= .

export MNT_SIM := $(SIM)
export MNT_SIM_RANDOM := $(call SIM_RANDOM_STATE,SEED)

.PHONY: ci lint lint-verilator lint-slang test elab mutants synth cases clean

ci: lint test elab coverage formal mutants faultsim-sample

lint: lint-verilator lint-slang

# the checkers see whole buses of the units and parameters they do not use, so the second
# pass waives unused signals and parameters; the design alone is linted with every warning
lint-verilator:
	@for size in $(SIZES); do \
	  echo "verilator lint N=$$size"; \
	  verilator --lint-only -Wall -Irtl/include -GN=$$size --top-module mnt_top -f $(RTL_F) || exit 1; \
	  verilator --lint-only -Wall -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM -Irtl/include -GN=$$size \
	    --top-module mnt_top -f $(RTL_F) -f $(CHK_F) || exit 1; \
	done

lint-slang:
	@for size in $(SIZES); do \
	  echo "slang N=$$size"; \
	  slang --quiet -Irtl/include -G N=$$size --top mnt_top -f $(RTL_F) -f $(CHK_F) || exit 1; \
	done

test:
	python3 dv/regress.py --list dv/tests/regress.list --build $(BUILD)/regress --jobs $(JOBS) --only '$(ONLY)'

elab:
	@for size in $(SIZES); do \
	  echo "elaboration N=$$size"; \
	  $(ELAB) --top mnt_top -G N=$$size -I rtl/include -f $(RTL_F) || exit 1; \
	done

mutants:
	python3 dv/mutants/run.py --table dv/mutants/mutants.tsv --build $(BUILD)/mutants --jobs $(JOBS)

# every size is synthesized before a failure is reported
synth:
	@status=0; for size in $(SIZES); do \
	  echo "synthesis N=$$size"; \
	  rm -rf $(BUILD)/synth/n$$size $(BUILD)/synth/n$$size.log; mkdir -p $(BUILD)/synth; \
	  if ! $(SYNTH) $(SYNTH_SCRIPT) $$size $(BUILD)/synth/n$$size > $(BUILD)/synth/n$$size.log 2>&1; then \
	    tail -20 $(BUILD)/synth/n$$size.log; status=1; continue; \
	  fi; \
	  $(SYNTH_SUMMARY) $(BUILD)/synth/n$$size $$size > $(BUILD)/synth/n$$size/summary.txt || status=1; \
	  cat $(BUILD)/synth/n$$size/summary.txt; \
	done; \
	[ $$status -eq 0 ] || { echo "synth: FAIL"; exit 1; }; echo "synth: PASS"

cases:
	python3 -m venv $(BUILD)/cases/venv && $(BUILD)/cases/venv/bin/pip install -q numpy onnx onnxruntime
	$(BUILD)/cases/venv/bin/python dv/tests/gen_cases.py --out dv/tests/cases

include dv/coverage/coverage.mk
include dv/formal/formal.mk
include dv/faultsim/faultsim.mk
include tools/pnr.mk

clean:
	rm -rf $(BUILD)
