[tasks]
prove_d4
prove_d8
cover_d4

[options]
prove_d4: mode prove
prove_d8: mode prove
cover_d4: mode cover
cover_d4: depth 12

[engines]
prove_d4: abc pdr
prove_d8: abc pdr
cover_d4: smtbmc yices

[script]
prove_d4: read_slang -D FORMAL -G WIDTH=8 -G DEPTH=4 --top mdc_port_fifo_formal mdc_port_fifo.sv mdc_port_fifo_props.sv mdc_port_fifo_formal.sv
cover_d4: read_slang -D FORMAL -G WIDTH=8 -G DEPTH=4 --top mdc_port_fifo_formal mdc_port_fifo.sv mdc_port_fifo_props.sv mdc_port_fifo_formal.sv
prove_d8: read_slang -D FORMAL -G WIDTH=8 -G DEPTH=8 --top mdc_port_fifo_formal mdc_port_fifo.sv mdc_port_fifo_props.sv mdc_port_fifo_formal.sv
prep -top mdc_port_fifo_formal

[files]
rtl/port/mdc_port_fifo.sv
dv/formal/mdc_port_fifo_props.sv
dv/formal/mdc_port_fifo_formal.sv
