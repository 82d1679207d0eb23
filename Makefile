# Mordent-DMC build and test targets

SHELL := /bin/bash
BUILD := build
include tools/flow.mk

TOP_TESTS := $(patsubst dv/tests/%.py,%,$(wildcard dv/tests/test_top_*.py))
UNIT_TESTS := $(patsubst dv/unit/%/,%,$(dir $(wildcard dv/unit/*/test_*.py)))


.PHONY: mutants mutants-check synth synth-units pnr
.PHONY: all lint lint-verilator lint-slang elab test test-python test-unit test-top regs-check \
	perf perf-tile perf-random perf-latency perf-alert coverage model clean

all: lint elab test

# Lint every shipped build
lint: lint-verilator lint-slang

lint-verilator:
	@echo "lint: verilator -Wall on rtl/mdc_sim.f"
	verilator --lint-only -Wall --top-module mdc_top rtl/mdc_lint.vlt -f rtl/mdc_sim.f

lint-slang:
	@echo "lint: slang on rtl/mdc_sim.f"
	slang --top mdc_top -f rtl/mdc_sim.f

# Elaborate for synthesis with the chip rules
elab:
	@echo "elab: latches, loops, undriven and multiply driven nets"
	$(ELAB_CMD)

# Self-checking tests
test: regs-check test-python test-unit test-top

regs-check:
	@echo "test: generated register files are current"
	python3 scripts/gen_regs.py --check

test-python:
	@echo "test: reference and model self-tests"
	python3 -m pytest -q -p no:cacheprovider dv/tests/test_ref_*.py dv/tests/test_model_*.py

test-unit: $(addprefix unit-,$(UNIT_TESTS))

unit-%:
	@echo "test: unit $*"
	PYTHONPATH=dv/unit/$* $(SIM_RUN) tb_$* test_$* $(BUILD)/unit/$* dv/unit/$*/files.f

test-top: $(addprefix top-,$(TOP_TESTS)) top-random-init perf

# Basic tests again with every flop starting from a random value
top-random-init:
	@echo "test: top test_top_basic from a random initial state"
	$(SIM_RUN) mdc_top test_top_basic $(BUILD)/top/random_init rtl/mdc_sim.f $(RANDOM_INIT_OPTS)

top-%:
	@echo "test: top $*"
	$(SIM_RUN) mdc_top $* $(BUILD)/top/$* rtl/mdc_sim.f

# Stated targets, each measured by its own run
perf: perf-latency perf-random perf-tile perf-alert

perf-tile perf-random perf-latency perf-alert:
	@echo "test: $@"
	COCOTB_TESTCASE=$(subst -,_,$@) $(SIM_RUN) mdc_top test_perf $(BUILD)/$@ rtl/mdc_sim.f

# Line and branch coverage of the same tests on Verilator
coverage:
	@echo "coverage: line and branch on Verilator, target 90 %"
	python3 scripts/coverage.py --out $(BUILD)/coverage

# Full-size synthesis at the slow corner, outside CI
synth:
	$(SYNTH_CMD) mdc_top rtl/mdc.f syn/mdc_top.sdc $(BUILD)/synth

# Cells and area per unit, with every module kept and optimised across its borders
synth-units:
	$(SYNTH_UNITS_CMD) mdc_top rtl/mdc.f syn/mdc_top.sdc $(BUILD)/synth_units

# Place and route unit by unit at the slow and fast corners, outside CI, two units at a time
PNR_UNITS := $(shell awk '!/^#/ && NF {print $$1}' pnr/units.txt)

pnr:
	-$(MAKE) -k -j2 $(addprefix pnr-,$(PNR_UNITS))
	set -o pipefail; python3 pnr/summary.py $(BUILD)/pnr $(PNR_UNITS) | tee $(BUILD)/pnr/summary.txt

pnr-%:
	pnr/prepare.sh $* $(BUILD)/pnr/$*
	$(PNR_CMD) $* $$(cat $(BUILD)/pnr/$*/top) $(BUILD)/pnr/$*/files.f $(BUILD)/pnr/$*

# Planted faults, each run against its test; CI runs the shares of the units with testbenches of their own
MUTANT_TESTS ?= ecc,map,timing,refresh,replay

mutants:
	python3 scripts/mutants.py run

mutants-check:
	python3 scripts/mutants.py check --jobs 4 --test $(MUTANT_TESTS)


# Proofs on small sizes, then the same properties bound in the simulator
FORMAL_JOBS := mdc_port_fifo mdc_wdb mdc_replay

.PHONY: formal
formal:
	@mkdir -p $(BUILD)/formal
	set -e; for job in $(FORMAL_JOBS); do \
	  echo "formal: $$job"; \
	  sby -f --prefix $(BUILD)/formal/$$job dv/formal/$$job.sby; \
	done
	@echo "formal: properties in the simulator"
	$(SIM_RUN) mdc_top test_top_basic $(BUILD)/formal/sim dv/formal/sim.f

# Protocol models, outside CI
model:
	bash dv/model/run.sh

clean:
	rm -rf $(BUILD)
