# Tool commands for the make targets; the only make file that names the tools.

SIM_RUN := tools/run_cocotb.sh
ELAB_CMD = gatesyn lint --top mdc_top --rules chip --no-latches --blackbox fakeram7_64x256 --blackbox fakeregfile_64x64 \
  -f rtl/mdc.f rtl/models/fakeram7_64x256.sv rtl/models/fakeregfile_64x64.sv
FLOW_HOME ?= /opt/orfs/flow
SYNTH_CMD := SYNTH_CLOCK_CHECK=1 tools/synth.sh
RANDOM_INIT_SEED ?= 7
RANDOM_INIT_OPTS := --two-state=random:$(RANDOM_INIT_SEED) --two-state-module mdc_top
SYNTH_UNITS_CMD := SYNTH_UNITS=1 tools/synth.sh
PNR_CMD := tools/pnr.sh

# Gate level
EQUIV_CMD := tools/equiv.sh
GATE_SIM_CMD := tools/gate_sim.sh
