# Tool commands for the make targets; the only make file that names the tools.

SIM_RUN := tools/run_cocotb.sh
ELAB_CMD = gatesyn lint --top mdc_top --rules chip --no-latches -f rtl/mdc.f $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_64x256.sv
FLOW_HOME ?= /opt/orfs/flow
