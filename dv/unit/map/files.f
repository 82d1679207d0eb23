rtl/mdc_pkg.sv
rtl/if/mdc_map_if.sv
rtl/map/mdc_addr_map.sv
dv/unit/map/tb_map.sv
rtl/sva/mdc_addr_map_sva.sv
