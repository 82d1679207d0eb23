[tasks]
prove
bmc_all
cover

[options]
prove: mode prove
prove: depth 3
bmc_all: mode bmc
bmc_all: depth 8
bmc_all: expect fail
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc bitwuzla
bmc_all: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL --top mdc_regs_history_formal mdc_pkg.sv mdc_reg_pkg.sv mdc_csr_if.sv mdc_regs_timing.sv mdc_regs_region_check.sv mdc_regs_timing_file.sv mdc_regs_map_file.sv mdc_regs_firewall.sv mdc_regs.sv mdc_regs_old.sv mdc_regs_history_formal.sv
bmc_all: read_slang -D FORMAL -G ALL_CYCLES=1 --top mdc_regs_history_formal mdc_pkg.sv mdc_reg_pkg.sv mdc_csr_if.sv mdc_regs_timing.sv mdc_regs_region_check.sv mdc_regs_timing_file.sv mdc_regs_map_file.sv mdc_regs_firewall.sv mdc_regs.sv mdc_regs_old.sv mdc_regs_history_formal.sv
cover: read_slang -D FORMAL --top mdc_regs_history_formal mdc_pkg.sv mdc_reg_pkg.sv mdc_csr_if.sv mdc_regs_timing.sv mdc_regs_region_check.sv mdc_regs_timing_file.sv mdc_regs_map_file.sv mdc_regs_firewall.sv mdc_regs.sv mdc_regs_old.sv mdc_regs_history_formal.sv
prep -top mdc_regs_history_formal

[files]
rtl/mdc_pkg.sv
rtl/regs/mdc_reg_pkg.sv
rtl/if/mdc_csr_if.sv
rtl/regs/mdc_regs_timing.sv
rtl/regs/mdc_regs_region_check.sv
rtl/regs/mdc_regs_timing_file.sv
rtl/regs/mdc_regs_map_file.sv
rtl/regs/mdc_regs_firewall.sv
rtl/regs/mdc_regs.sv
${HISTORY_REGS_DIR}/mdc_regs_old.sv
dv/formal/mdc_regs_history_formal.sv
