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
test: test-top test-unit test-python regs-check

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

# Start the longest runs first, so that the pool ends together
LONG_FIRST := top-test_top_scrub_walk perf-tile perf-random top-test_top_scrub_rows top-test_top_refresh_sb perf-alert top-test_top_scrub \
	top-test_top_age_cap_change top-test_top_age_cap_raise top-test_top_postpone_lowered \
	top-test_top_replay top-test_top_review unit-subch top-test_top_random top-test_top_power top-test_top_counters \
	top-test_top_scrub_rate top-test_top_policy

# With coverage in the same call, build its top level first and give its
# longest runs the next free jobs, ahead of the shorter tests
ifneq ($(filter coverage,$(MAKECMDGOALS)),)
LONG_FIRST := cov-build-top cov-top-test_top_scrub_walk cov-perf-perf_tile cov-perf-perf_tile_same_bank cov-top-test_top_scrub_rows \
	cov-perf-perf_random cov-perf-perf_random_same_bank \
	cov-part-test_top_refresh_sb.same_bank_under_tiled_and_random_traffic cov-perf-perf_alert $(LONG_FIRST)
endif

# Likewise start the longest proof early when formal is named in the same call
ifneq ($(filter formal,$(MAKECMDGOALS)),)
LONG_FIRST := $(if $(wildcard dv/formal/mdc_wdb.sby),formal-mdc_wdb) $(LONG_FIRST)
endif
test-top: $(LONG_FIRST) $(addprefix top-,$(TOP_TESTS)) top-random-init perf

# Basic tests again with every flop starting from a random value
top-random-init:
	@echo "test: top test_top_basic from a random initial state"
	$(SIM_RUN) mdc_top test_top_basic $(BUILD)/top/random_init rtl/mdc_sim.f $(RANDOM_INIT_OPTS)

top-%:
	@echo "test: top $*"
	$(SIM_RUN) mdc_top $* $(BUILD)/top/$* rtl/mdc_sim.f

# Long modules run as parts: one job per case named here and one for every other case
SPLIT_test_top_refresh_sb := same_bank_under_tiled_and_random_traffic deadline_meets_rfm_and_write_batch_all_bank \
	postponed_to_limit_then_forced mode_switch_with_refresh_owed
SPLIT_test_top_scrub := full_walk_finds_planted_faults_beside_traffic scrub_promotion_under_saturating_traffic
SPLIT_test_top_replay := dr5_replay_window_edges failed_replay_persistent_fault dr3_shortest_latency_write_reuse
SPLIT_test_top_random := refresh_under_load
SPLIT_test_top_review := r5_reader_beside_urgent_streams nr2_skip_left_only_by_reset
SPLIT_test_top_power := self_refresh_keeps_refresh_debt
SPLIT_test_top_scrub_rate := scrub_rate_at_interval_zero_to_two
SPLIT_test_top_alert_sweep := alert_swept_across_run_time_mrw alert_swept_across_power_down
SPLIT_MODULES := test_top_refresh_sb test_top_scrub test_top_replay test_top_random test_top_review test_top_power \
	test_top_scrub_rate test_top_alert_sweep

empty :=
space := $(empty) $(empty)
part_module = $(basename $(1))
part_case = $(patsubst .%,%,$(suffix $(1)))
part_filter = $(if $(filter rest,$(2)),^$(1)\.(?!($(subst $(space),|,$(strip $(SPLIT_$(1)))))$$),^$(1)\.$(2)$$)

define split_rule
top-$(1): $(addprefix part-$(1).,$(SPLIT_$(1)) rest)
	@echo "test: top $(1) passed in $(words $(SPLIT_$(1)) rest) parts"
endef
$(foreach module,$(SPLIT_MODULES),$(eval $(call split_rule,$(module))))

part-%:
	@echo "test: top $(call part_module,$*) part $(call part_case,$*)"
	COCOTB_TEST_FILTER='$(call part_filter,$(call part_module,$*),$(call part_case,$*))' \
	  $(SIM_RUN) mdc_top $(call part_module,$*) $(BUILD)/top/$(call part_module,$*)/$(call part_case,$*) rtl/mdc_sim.f

# Stated targets; the tiled and random runs measure each refresh mode in a job of its own
PERF_CASES := perf_tile perf_tile_same_bank perf_random perf_random_same_bank perf_latency perf_alert

perf: perf-latency perf-random perf-tile perf-alert
perf-tile: perf-case-perf_tile perf-case-perf_tile_same_bank
perf-random: perf-case-perf_random perf-case-perf_random_same_bank
perf-latency: perf-case-perf_latency
perf-alert: perf-case-perf_alert

perf-case-%:
	@echo "test: $*"
	COCOTB_TEST_FILTER='^test_perf\.$*$$' $(SIM_RUN) mdc_top test_perf $(BUILD)/perf/$* rtl/mdc_sim.f

# Line and branch coverage and the checkers' cover points on Verilator. Each
# bench is built once, and every run against it is a job of its own in the pool
# of the tests, with its own data file.
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_PY := python3 scripts/coverage.py
COVERAGE_PARTS := $(foreach module,$(SPLIT_MODULES),$(addprefix $(module).,$(SPLIT_$(module)) rest))
COVERAGE_RUNS := $(addprefix cov-perf-,$(PERF_CASES)) $(addprefix cov-part-,$(COVERAGE_PARTS)) \
	$(addprefix cov-top-,$(filter-out $(SPLIT_MODULES),$(TOP_TESTS))) cov-random-init \
	$(addprefix cov-unit-,$(UNIT_TESTS))
COVERAGE_RUN_TOP = $(COVERAGE_PY) run --build $(COVERAGE_DIR)/top --top mdc_top --out $(COVERAGE_DIR)/runs/$@

coverage: $(COVERAGE_RUNS)
	@echo "coverage: merging $(words $(COVERAGE_RUNS)) runs"
	$(COVERAGE_PY) report --out $(COVERAGE_DIR) $(patsubst %,$(COVERAGE_DIR)/runs/%/coverage.dat,$(COVERAGE_RUNS))

# Compile the top level with jobs of its own, because the long tests that start
# beside it hold every slot of the pool and would leave it one compile at a time.
# Set COVERAGE_BUILD_JOBS to 0 to compile in the pool.
COVERAGE_BUILD_JOBS ?= $(shell nproc)

cov-build-top:
	$(COVERAGE_PY) build --top mdc_top --files rtl/mdc_sim.f --public="--public-depth 1" --jobs $(COVERAGE_BUILD_JOBS) \
	  --out $(COVERAGE_DIR)/top

# The timing testbench reaches into its unit to silence the checker, and the
# sub-channel testbench to read its read tag count and queue flags
COVERAGE_PUBLIC_timing := --public-flat-rw
COVERAGE_PUBLIC_subch := --public-flat-rw

cov-build-unit-%:
	$(COVERAGE_PY) build --top tb_$* --files dv/unit/$*/files.f --public="$(or $(COVERAGE_PUBLIC_$*),--public-depth 1)" \
	  --out $(COVERAGE_DIR)/unit/$*

cov-top-%: cov-build-top
	$(COVERAGE_RUN_TOP) --module $*

cov-part-%: cov-build-top
	$(COVERAGE_RUN_TOP) --module $(call part_module,$*) \
	  --filter '$(call part_filter,$(call part_module,$*),$(call part_case,$*))'

cov-perf-%: cov-build-top
	$(COVERAGE_RUN_TOP) --module test_perf --filter '^test_perf\.$*$$'

cov-random-init: cov-build-top
	$(COVERAGE_RUN_TOP) --module test_top_basic --plusarg +verilator+rand+reset+2 --plusarg +verilator+seed+7

cov-unit-%: cov-build-unit-%
	$(COVERAGE_PY) run --build $(COVERAGE_DIR)/unit/$* --top tb_$* --module test_$* --path dv/unit/$* \
	  --out $(COVERAGE_DIR)/runs/$@

# Full-size synthesis at the slow corner, outside CI
synth:
	$(SYNTH_CMD) mdc_top rtl/mdc.f syn/mdc_top.sdc $(BUILD)/synth

# Cells and area per unit, with every module kept and optimised across its borders
synth-units:
	$(SYNTH_UNITS_CMD) mdc_top rtl/mdc.f syn/mdc_top.sdc $(BUILD)/synth_units

# Place and route every unit and the sub-channel at the slow and fast corners, outside CI, two at a time,
# then prove each routed netlist equal to its RTL and run the gate-level checks on the netlist of
# make synth. The verdict fails on any layout, proof or gate-level check that misses.
# The whole block is laid out alone by make pnr-top.
PNR_UNITS := $(shell awk '!/^\#/ && NF && $$1 != "top" {print $$1}' pnr/units.txt)

pnr:
	@mkdir -p $(BUILD)/pnr
	-$(MAKE) -k -j2 $(addprefix pnr-,$(PNR_UNITS))
	-$(MAKE) -k -j$(EQUIV_JOBS) $(addprefix equiv-routed-,$(PNR_UNITS))
	@rm -f $(BUILD)/pnr/gates.txt; for check in gates gates-xreset; do \
	  if $(MAKE) --no-print-directory $$check; then result=PASS; else result=FAIL; fi; \
	  echo "$$check $$result" >> $(BUILD)/pnr/gates.txt; \
	done
	@status=0; set -o pipefail; \
	python3 pnr/summary.py $(BUILD)/pnr $(PNR_UNITS) | tee $(BUILD)/pnr/summary.txt || status=1; \
	$(MAKE) --no-print-directory equiv-routed-summary ROUTED_UNITS="$(PNR_UNITS)" || status=1; \
	echo "pnr: gate-level checks of $(GATE_NETLIST)"; cat $(BUILD)/pnr/gates.txt; \
	if grep -q FAIL $(BUILD)/pnr/gates.txt; then status=1; fi; \
	echo "pnr: $$([ $$status -eq 0 ] && echo passed || echo failed)"; \
	exit $$status

# Give the sub-channel's detailed routing more than the default memory cap
pnr-subch: export PNR_MEMORY_GB ?= 16

pnr-%:
	pnr/prepare.sh $* $(BUILD)/pnr/$*
	$(PNR_CMD) $* $$(cat $(BUILD)/pnr/$*/top) $(BUILD)/pnr/$*/files.f $(BUILD)/pnr/$*

# Planted faults, one make job each in the same pool as the tests
MUTANT_TESTS ?= ecc,map,timing,refresh,replay,top,policy,errors,scrub,power,perf,regs
MUTANT_IDS := $(shell python3 scripts/mutants.py ids --test $(MUTANT_TESTS))

mutants:
	python3 scripts/mutants.py run

mutants-check: $(addprefix mutant-,$(MUTANT_IDS))
	@echo "mutants: checking $(words $(MUTANT_IDS)) rows"
	python3 scripts/mutants.py check --no-run --test $(MUTANT_TESTS)

mutant-%:
	@echo "mutants: row $*"
	python3 scripts/mutants.py run --jobs 1 --ids $*


# Proofs on small sizes, then the same properties bound in the simulator
FORMAL_JOBS := mdc_port_fifo mdc_wdb mdc_replay mdc_txq mdc_port_rob mdc_port_write mdc_refresh mdc_progress mdc_port_firewall

.PHONY: formal formal-sim
formal: $(addprefix formal-,$(FORMAL_JOBS)) formal-sim

formal-sim:
	@echo "formal: properties in the simulator"
	$(SIM_RUN) mdc_top test_top_basic $(BUILD)/formal/sim dv/formal/sim.f

formal-%:
	@mkdir -p $(BUILD)/formal
	@echo "formal: $*"
	sby -f --prefix $(BUILD)/formal/$* dv/formal/$*.sby

# A planted fault of the write data buffer or the scheduler against its unit under the
# users' rules, outside CI, for example make mutant-equiv-57. The row's file picks the unit.
SCHED_FILES := $(wildcard rtl/subch/mdc_sched*.sv)
mutant_file = $(shell awk -F, '$$1 == "$(1)" {print $$2}' dv/mutants.csv)
mutant_unit = $(if $(filter $(SCHED_FILES),$(call mutant_file,$(1))),mdc_sched,mdc_wdb)
MUTANT_EQUIV_WORK = $(BUILD)/formal/$(call mutant_unit,$*)_mutant_$*

define mutant_equiv_mdc_wdb
python3 scripts/mutants.py show $* > $(MUTANT_EQUIV_WORK)/mdc_wdb_row_$*.sv
sed 's/^module mdc_wdb$$/module mdc_wdb_mutant/' $(MUTANT_EQUIV_WORK)/mdc_wdb_row_$*.sv \
    > $(MUTANT_EQUIV_WORK)/src/mdc_wdb_mutant.sv
grep -q '^module mdc_wdb_mutant$$' $(MUTANT_EQUIV_WORK)/src/mdc_wdb_mutant.sv
printf '`define MUTANT_ROW %s\n' $* > $(MUTANT_EQUIV_WORK)/src/mdc_wdb_mutant_row.svh
endef

# Every scheduler module is copied with _mutant added to its name, the row's file from the
# mutated text
define mutant_equiv_mdc_sched
python3 scripts/mutants.py show $* > $(MUTANT_EQUIV_WORK)/mdc_sched_row_$*.sv
set -e; for file in $(SCHED_FILES); do \
  source=$$file; \
  if [ $$file = $(call mutant_file,$*) ]; then source=$(MUTANT_EQUIV_WORK)/mdc_sched_row_$*.sv; fi; \
  sed 's/\<mdc_sched\(_[a-z]*\)\?\>/&_mutant/g' $$source \
    > $(MUTANT_EQUIV_WORK)/src/$$(basename $$file .sv)_mutant.sv; \
done
grep -q '^module mdc_sched_mutant$$' $(MUTANT_EQUIV_WORK)/src/mdc_sched_mutant.sv
endef

mutant-equiv-%:
	@mkdir -p $(BUILD)/formal
	@echo "formal: mutant $* against $(call mutant_unit,$*)"
	test -n "$(call mutant_file,$*)"
	sby -f --setup -d $(MUTANT_EQUIV_WORK) dv/formal/$(call mutant_unit,$*)_mutant.sby
	$(mutant_equiv_$(call mutant_unit,$*))
	sby $(MUTANT_EQUIV_WORK)

# Release scheduler and reorder buffer against their RTL before the starvation head and
# the spare R beat, the scheduler against its RTL before its registered valids, and the
# register block against its RTL before it took the APB write controls in the setup phase,
# outside CI, because a shallow clone may lack those commits
HISTORY_BASE := c6a5a97
HISTORY_FILES := rtl/if/mdc_qsched_if.sv rtl/subch/mdc_sched.sv rtl/subch/mdc_sched_col.sv \
	rtl/subch/mdc_sched_row.sv rtl/port/mdc_port_rob.sv
HISTORY_JOBS := mdc_sched_history mdc_port_rob_history mdc_sched_valid_history

# Every scheduler module of its own base, renamed with _old, for mdc_sched_valid_history
VALID_BASE := cf3182b
VALID_FILES := $(addprefix rtl/subch/,mdc_sched.sv mdc_sched_bank.sv mdc_sched_batch.sv \
	mdc_sched_col.sv mdc_sched_head.sv mdc_sched_maint.sv mdc_sched_oldest.sv mdc_sched_row.sv)
VALID_DIR = $(BUILD)/formal/history/$(VALID_BASE)

# The register block of its own base, renamed with _old, for mdc_regs_history. Its tasks run
# one after another.
REGS_HISTORY_BASE := cf3182b
REGS_HISTORY_FILES := rtl/regs/mdc_regs.sv
REGS_HISTORY_JOBS := mdc_regs_history
REGS_HISTORY_DIR = $(BUILD)/formal/history/$(REGS_HISTORY_BASE)

.PHONY: formal-history
formal-history:
	@mkdir -p $(BUILD)/formal/history $(VALID_DIR)
	@echo "formal: earlier RTL from $(HISTORY_BASE)"
	set -o pipefail; for file in $(HISTORY_FILES); do \
	  git show $(HISTORY_BASE):$$file \
	    | sed 's/\<mdc_\(sched\|sched_col\|sched_row\|qsched_if\|port_rob\)\>/&_old/g' \
	    > $(BUILD)/formal/history/$$(basename $$file .sv)_old.sv || exit 1; \
	done
	@echo "formal: earlier scheduler from $(VALID_BASE)"
	set -o pipefail; for file in $(VALID_FILES); do \
	  git show $(VALID_BASE):$$file \
	    | sed 's/\<mdc_sched\(_[a-z]*\)\?\>/&_old/g' \
	    > $(VALID_DIR)/$$(basename $$file .sv)_old.sv || exit 1; \
	done
	@mkdir -p $(REGS_HISTORY_DIR)
	@echo "formal: earlier register block from $(REGS_HISTORY_BASE)"
	set -o pipefail; for file in $(REGS_HISTORY_FILES); do \
	  git show $(REGS_HISTORY_BASE):$$file \
	    | sed 's/\<mdc_regs\>/&_old/g' \
	    > $(REGS_HISTORY_DIR)/$$(basename $$file .sv)_old.sv || exit 1; \
	done
	for job in $(HISTORY_JOBS) $(REGS_HISTORY_JOBS); do \
	  echo "formal: $$job"; \
	  HISTORY_DIR=$(abspath $(BUILD)/formal/history) HISTORY_VALID_DIR=$(abspath $(VALID_DIR)) \
	    HISTORY_REGS_DIR=$(abspath $(REGS_HISTORY_DIR)) \
	    sby -f --sequential --prefix $(BUILD)/formal/$$job dv/formal/$$job.sby || exit 1; \
	done

# Protocol models, outside CI
model:
	bash dv/model/run.sh

clean:
	rm -rf $(BUILD)

# Equivalence of each synthesized unit with its RTL, outside CI. The glue of the
# sub-channel and of the top is proved with the units inside as black boxes.
# The longest proofs come first, so that two jobs end close together.
SUBCH_PARTS := scrub admit txq sched power perf_probe timing refresh wdb dfi_subch
TOP_PARTS := reset_sync regs err_mgr init_seq perf addr_map axi_port subch replay
EQUIV_LEAVES := addr_map txq sched reset_sync regs err_mgr init_seq perf replay admit power perf_probe \
	timing refresh wdb dfi_subch
EQUIV_UNITS := $(EQUIV_LEAVES) port0 port1 port2 port3 scrub_a scrub_b subch_a subch_b top
$(foreach unit,$(EQUIV_LEAVES),$(eval EQUIV_TOP_$(unit) := mdc_$(unit)))
$(foreach index,0 1 2 3,$(eval EQUIV_TOP_port$(index) := mdc_axi_port) \
	$(eval EQUIV_ARGS_port$(index) := --param PORT_INDEX=$(index)))
EQUIV_TOP_scrub_a := mdc_scrub
EQUIV_ARGS_scrub_a := --param SUBCH_INDEX=0
EQUIV_TOP_scrub_b := mdc_scrub
EQUIV_ARGS_scrub_b := --param SUBCH_INDEX=1
EQUIV_TOP_subch_a := mdc_subch
EQUIV_ARGS_subch_a := --param SUBCH_INDEX=0 $(addprefix --box mdc_,$(SUBCH_PARTS))
EQUIV_TOP_subch_b := mdc_subch
EQUIV_ARGS_subch_b := --param SUBCH_INDEX=1 $(addprefix --box mdc_,$(SUBCH_PARTS))
EQUIV_TOP_top := mdc_top
EQUIV_ARGS_top := $(addprefix --box mdc_,$(TOP_PARTS))

EQUIV_JOBS ?= 2

.PHONY: equiv equiv-summary
equiv:
	-$(MAKE) -k -j$(EQUIV_JOBS) $(addprefix equiv-,$(EQUIV_UNITS))
	$(MAKE) --no-print-directory equiv-summary

equiv-summary:
	@echo "equiv: results"
	@status=0; for unit in $(EQUIV_UNITS); do \
	  result=$(BUILD)/equiv/$$unit/result.txt; \
	  if [ -f $$result ]; then cat $$result; else echo "$$unit FAIL no result"; fi; \
	  grep -q " PASS " $$result 2>/dev/null || status=1; \
	done > $(BUILD)/equiv/summary.txt; \
	cat $(BUILD)/equiv/summary.txt; \
	exit $$status

equiv-%:
	@echo "equiv: $*"
	$(EQUIV_CMD) --top $(EQUIV_TOP_$*) $(EQUIV_ARGS_$*) --out $(BUILD)/equiv/$*

# Equivalence of each routed layout with its RTL, outside CI. Every unit starts from one cycle of
# its synchronous reset, because the queue and the sub-channel had no verdict without it.
PNR_DIR ?= $(BUILD)/pnr
EQUIV_ROUTED_RESET ?= rst_n=0
ROUTED_UNITS ?= $(PNR_UNITS)

.PHONY: equiv-routed equiv-routed-summary
equiv-routed:
	@test -n "$(ROUTED_UNITS)" || { echo "equiv: no routed units listed"; exit 1; }
	-$(MAKE) -k -j$(EQUIV_JOBS) $(addprefix equiv-routed-,$(ROUTED_UNITS))
	$(MAKE) --no-print-directory equiv-routed-summary

equiv-routed-summary:
	@echo "equiv: routed results"
	@mkdir -p $(BUILD)/equiv_routed
	@status=0; for unit in $(ROUTED_UNITS); do \
	  result=$(BUILD)/equiv_routed/$$unit/result.txt; \
	  if [ -f $$result ]; then cat $$result; else echo "$$unit FAIL no result"; fi; \
	  grep -q " PASS " $$result 2>/dev/null || status=1; \
	done > $(BUILD)/equiv_routed/summary.txt; \
	cat $(BUILD)/equiv_routed/summary.txt; \
	exit $$status

equiv-routed-%:
	@echo "equiv: routed $*"
	@mkdir -p $(BUILD)/equiv_routed
	$(EQUIV_CMD) --top "$$(cat $(PNR_DIR)/$*/top)" --files $(PNR_DIR)/$*/files.f \
	  --netlist $(PNR_DIR)/$*/6_final.v --reset $(EQUIV_ROUTED_RESET) --out $(BUILD)/equiv_routed/$*

# Gate-level runs of the synthesized netlist, outside CI
GATE_NETLIST ?= $(BUILD)/synth/mdc_top.v
GATE_TRACE := $(CURDIR)/$(BUILD)/gates/record/trace.txt

.PHONY: gates gates-record gates-xreset gates-cocotb
gates: gates-record
	@echo "gates: test_top_basic port trace on $(GATE_NETLIST)"
	$(GATE_SIM_CMD) --out $(BUILD)/gates/replay --netlist $(GATE_NETLIST) --top tb_replay \
	  --plusarg trace=$(GATE_TRACE) -f dv/gates/replay.f

gates-record:
	@echo "gates: test_top_basic on the RTL with its port trace"
	$(SIM_RUN) mdc_top test_top_basic $(BUILD)/gates/record dv/gates/record.f +trace=$(GATE_TRACE)

gates-xreset:
	@echo "gates: leave reset from X on $(GATE_NETLIST)"
	$(GATE_SIM_CMD) --out $(BUILD)/gates/xreset --netlist $(GATE_NETLIST) --top tb_xreset -f dv/gates/xreset.f

# The cocotb test itself on the netlist; it needs more memory than the trace replay
gates-cocotb:
	@echo "gates: test_top_basic on $(GATE_NETLIST)"
	$(GATE_SIM_CMD) --out $(BUILD)/gates/cocotb --netlist $(GATE_NETLIST) --top mdc_gates_top \
	  --test test_top_basic -f dv/gates/cocotb.f
