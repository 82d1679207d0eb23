-f rtl/mdc_sim.f
dv/formal/mdc_wdb_props.sv
dv/formal/mdc_wdb_bind.sv
dv/formal/mdc_port_fifo_props.sv
dv/formal/mdc_port_fifo_bind.sv
dv/formal/mdc_txq_props.sv
dv/formal/mdc_txq_bind.sv
dv/formal/mdc_port_rob_props.sv
dv/formal/mdc_port_rob_bind.sv
dv/formal/mdc_port_write_props.sv
dv/formal/mdc_port_write_bind.sv
dv/formal/mdc_refresh_props.sv
dv/formal/mdc_refresh_bind.sv
dv/formal/mdc_progress_props.sv
dv/formal/mdc_progress_bind.sv
dv/formal/mdc_port_firewall_props.sv
dv/formal/mdc_port_firewall_bind.sv
