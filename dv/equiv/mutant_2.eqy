# Planted fault 2 of dv/mutants.csv against the unchanged counter; run by make equiv
[gold]
read_slang rtl/mdc_pkg.sv rtl/subch/mdc_refresh_raa.sv --top mdc_refresh_raa
prep -top mdc_refresh_raa

[gate]
read_slang rtl/mdc_pkg.sv build/equiv/mutant_2.sv --top mdc_refresh_raa
prep -top mdc_refresh_raa

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
