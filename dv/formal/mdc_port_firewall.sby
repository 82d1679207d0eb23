[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 16
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
prove: smtbmc yices
cover: smtbmc yices

[script]
! sed -e 's/FW_WINDOWS = 8;/FW_WINDOWS = 2;/' -e 's/FW_PAGE_LSB = 12;/FW_PAGE_LSB = 37;/' mdc_pkg.sv > mdc_pkg_small.sv
bmc: read_slang -D FORMAL --top mdc_port_firewall_formal mdc_pkg_small.sv mdc_port_fifo.sv mdc_port_decode.sv mdc_port_firewall.sv mdc_port_read_split.sv mdc_port_write.sv mdc_sva_burst_track.sv mdc_port_firewall_props.sv mdc_port_firewall_formal.sv
cover: read_slang -D FORMAL --top mdc_port_firewall_formal mdc_pkg_small.sv mdc_port_fifo.sv mdc_port_decode.sv mdc_port_firewall.sv mdc_port_read_split.sv mdc_port_write.sv mdc_sva_burst_track.sv mdc_port_firewall_props.sv mdc_port_firewall_formal.sv
prove: read_slang -D FORMAL -G SETTLED_ONLY=1 --top mdc_port_firewall_formal mdc_pkg_small.sv mdc_port_fifo.sv mdc_port_decode.sv mdc_port_firewall.sv mdc_port_read_split.sv mdc_port_write.sv mdc_sva_burst_track.sv mdc_port_firewall_props.sv mdc_port_firewall_formal.sv
prep -top mdc_port_firewall_formal

[files]
rtl/mdc_pkg.sv
rtl/port/mdc_port_fifo.sv
rtl/port/mdc_port_decode.sv
rtl/port/mdc_port_firewall.sv
rtl/port/mdc_port_read_split.sv
rtl/port/mdc_port_write.sv
rtl/sva/mdc_sva_burst_track.sv
dv/formal/mdc_port_firewall_props.sv
dv/formal/mdc_port_firewall_formal.sv
