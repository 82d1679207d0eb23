[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 20

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
! sed -e 's/ROB_DEPTH = 64;/ROB_DEPTH = 4;/' -e 's/ROB_IDX_W = 6;/ROB_IDX_W = 2;/' mdc_pkg.sv > mdc_pkg_small.sv
read_slang -D FORMAL -G RD_BURSTS=2 --top mdc_port_rob_formal mdc_pkg_small.sv mdc_port_fifo.sv mdc_port_fifo_head.sv mdc_ram_1p.sv mdc_port_rob.sv mdc_port_rob_props.sv mdc_port_rob_formal.sv
prep -top mdc_port_rob_formal

[files]
rtl/mdc_pkg.sv
rtl/port/mdc_port_fifo.sv
rtl/port/mdc_port_fifo_head.sv
rtl/common/mdc_ram_1p.sv
rtl/port/mdc_port_rob.sv
dv/formal/mdc_port_rob_props.sv
dv/formal/mdc_port_rob_formal.sv
