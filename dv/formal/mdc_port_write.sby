[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 20

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -D FORMAL --top mdc_port_write_formal mdc_pkg.sv mdc_port_fifo.sv mdc_port_decode.sv mdc_port_write.sv mdc_port_write_props.sv mdc_port_write_formal.sv
cover: read_slang -D FORMAL --top mdc_port_write_formal mdc_pkg.sv mdc_port_fifo.sv mdc_port_decode.sv mdc_port_write.sv mdc_port_write_props.sv mdc_port_write_formal.sv
prep -top mdc_port_write_formal

[files]
rtl/mdc_pkg.sv
rtl/port/mdc_port_fifo.sv
rtl/port/mdc_port_decode.sv
rtl/port/mdc_port_write.sv
dv/formal/mdc_port_write_props.sv
dv/formal/mdc_port_write_formal.sv
