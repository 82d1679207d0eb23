rtl/mdc_pkg.sv
rtl/if/mdc_issue_if.sv
rtl/if/mdc_timing_if.sv
rtl/subch/mdc_timing_counter.sv
rtl/subch/mdc_timing_bank.sv
rtl/subch/mdc_timing_rank.sv
rtl/subch/mdc_timing.sv
rtl/sva/mdc_timing_sva.sv
dv/unit/timing/tb_timing.sv
