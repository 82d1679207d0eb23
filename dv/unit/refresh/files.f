rtl/mdc_pkg.sv
rtl/if/mdc_issue_if.sv
rtl/if/mdc_refresh_if.sv
rtl/subch/mdc_refresh_raa.sv
rtl/subch/mdc_refresh_limiter.sv
rtl/subch/mdc_refresh.sv
rtl/sva/mdc_refresh_sva.sv
dv/unit/refresh/tb_refresh.sv
