rtl/mdc_pkg.sv
rtl/sva/mdc_sva_pkg.sv
rtl/sva/mdc_sva_entry_track.sv
rtl/sva/mdc_sched_progress_sva.sv
dv/unit/progress_sva/tb_progress_sva.sv
