-f rtl/mdc_sim.f
dv/formal/mdc_wdb_props.sv
dv/formal/mdc_wdb_bind.sv
dv/formal/mdc_port_fifo_props.sv
dv/formal/mdc_port_fifo_bind.sv
