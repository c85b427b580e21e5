COV_BUILD := $(BUILD)/coverage

.PHONY: coverage

coverage:
	python3 dv/coverage/run.py --list dv/tests/regress.list --build $(COV_BUILD) --jobs $(JOBS)
	rm -f $(COV_BUILD)/merged.dat
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_BUILD)/data/*.dat
	verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_BUILD)/merged.dat
	python3 dv/coverage/report.py --data $(COV_BUILD)/merged.dat --tests $(COV_BUILD)/tests.tsv \
	  --exclusions dv/coverage/exclusions.txt --misses $(COV_BUILD)/misses.txt
