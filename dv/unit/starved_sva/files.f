rtl/mdc_pkg.sv
rtl/sva/mdc_sva_entry_track.sv
rtl/sva/mdc_sched_starved_sva.sv
dv/unit/starved_sva/tb_starved_sva.sv
