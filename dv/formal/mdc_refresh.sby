[tasks]
prove_count
bmc_rate
cover

[options]
prove_count: mode prove
bmc_rate: mode bmc
bmc_rate: depth 19
cover: mode cover
cover: depth 40

[engines]
prove_count: abc pdr
bmc_rate: abc bmc3
cover: smtbmc yices

[script]
prove_count: read_slang -D FORMAL -G CHECK_RATE=0 --top mdc_refresh_formal mdc_pkg.sv mdc_issue_if.sv mdc_refresh_if.sv mdc_refresh_raa.sv mdc_refresh_limiter.sv mdc_refresh.sv mdc_refresh_props.sv mdc_refresh_formal.sv
bmc_rate: read_slang -D FORMAL -G CHECK_COUNT=0 -G MAX_SUB_CYCLES=2 --top mdc_refresh_formal mdc_pkg.sv mdc_issue_if.sv mdc_refresh_if.sv mdc_refresh_raa.sv mdc_refresh_limiter.sv mdc_refresh.sv mdc_refresh_props.sv mdc_refresh_formal.sv
cover: read_slang -D FORMAL --top mdc_refresh_formal mdc_pkg.sv mdc_issue_if.sv mdc_refresh_if.sv mdc_refresh_raa.sv mdc_refresh_limiter.sv mdc_refresh.sv mdc_refresh_props.sv mdc_refresh_formal.sv
prep -top mdc_refresh_formal

[files]
rtl/mdc_pkg.sv
rtl/if/mdc_issue_if.sv
rtl/if/mdc_refresh_if.sv
rtl/subch/mdc_refresh_raa.sv
rtl/subch/mdc_refresh_limiter.sv
rtl/subch/mdc_refresh.sv
dv/formal/mdc_refresh_props.sv
dv/formal/mdc_refresh_formal.sv
