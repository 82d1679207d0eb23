[tasks]
bmc_order
bmc_cycle
bmc_all
cover

[options]
bmc_order: mode bmc
bmc_order: depth 11
bmc_cycle: mode bmc
bmc_cycle: depth 16
bmc_cycle: expect fail
bmc_all: mode bmc
bmc_all: depth 16
bmc_all: expect fail
cover: mode cover
cover: depth 16

[engines]
bmc_order: abc bmc3
bmc_cycle: abc bmc3
bmc_all: smtbmc yices
cover: smtbmc yices

[script]
! sed -e 's/ROB_DEPTH = 64;/ROB_DEPTH = 4;/' -e 's/ROB_IDX_W = 6;/ROB_IDX_W = 2;/' -e 's/AXI_DATA_W = 256;/AXI_DATA_W = 8;/' -e 's/LINE_W = LINE_BYTES \* 8;/LINE_W = 2 * AXI_DATA_W;/' mdc_pkg.sv > mdc_pkg_small.sv
bmc_order: read_slang -D FORMAL -G CYCLE_COMPARE=0 --top mdc_port_rob_history_formal mdc_pkg_small.sv mdc_port_fifo.sv mdc_port_fifo_head.sv mdc_ram_1p.sv mdc_port_rob.sv mdc_port_rob_old.sv mdc_port_rob_history_formal.sv
bmc_cycle: read_slang -D FORMAL --top mdc_port_rob_history_formal mdc_pkg_small.sv mdc_port_fifo.sv mdc_port_fifo_head.sv mdc_ram_1p.sv mdc_port_rob.sv mdc_port_rob_old.sv mdc_port_rob_history_formal.sv
bmc_all: read_slang -D FORMAL -G ALL_OUTPUTS=1 --top mdc_port_rob_history_formal mdc_pkg_small.sv mdc_port_fifo.sv mdc_port_fifo_head.sv mdc_ram_1p.sv mdc_port_rob.sv mdc_port_rob_old.sv mdc_port_rob_history_formal.sv
cover: read_slang -D FORMAL -G CYCLE_COMPARE=0 --top mdc_port_rob_history_formal mdc_pkg_small.sv mdc_port_fifo.sv mdc_port_fifo_head.sv mdc_ram_1p.sv mdc_port_rob.sv mdc_port_rob_old.sv mdc_port_rob_history_formal.sv
prep -top mdc_port_rob_history_formal

[files]
rtl/mdc_pkg.sv
rtl/port/mdc_port_fifo.sv
rtl/port/mdc_port_fifo_head.sv
rtl/common/mdc_ram_1p.sv
rtl/port/mdc_port_rob.sv
${HISTORY_DIR}/mdc_port_rob_old.sv
dv/formal/mdc_port_rob_history_formal.sv
