[tasks]
prove_unstarved
cover_unstarved
bmc_starved

[options]
prove_unstarved: mode prove
prove_unstarved: expect fail
bmc_starved: mode bmc
bmc_starved: depth 12
bmc_starved: expect fail
cover_unstarved: mode cover
cover_unstarved: depth 8

[engines]
prove_unstarved: abc pdr
bmc_starved: smtbmc yices
cover_unstarved: smtbmc yices

[script]
! sed -e 's/QDEPTH = 64;/QDEPTH = 4;/' -e 's/QIDX_W = 6;/QIDX_W = 2;/' -e 's/MERGE_DEPTH = 8;/MERGE_DEPTH = 2;/' -e 's/MERGE_IDX_W = 3;/MERGE_IDX_W = 1;/' -e 's/NUM_BG = 8;/NUM_BG = 2;/' -e 's/BG_W = 3;/BG_W = 1;/' -e 's/NUM_BANK = 4;/NUM_BANK = 2;/' -e 's/BANK_W = 2;/BANK_W = 1;/' mdc_pkg.sv > mdc_pkg_small.sv
prove_unstarved: read_slang -D FORMAL -G NO_STARVED=1 --top mdc_sched_history_formal mdc_pkg_small.sv mdc_issue_if.sv mdc_qsched_if.sv mdc_qsched_if_old.sv mdc_timing_if.sv mdc_refresh_if.sv mdc_power_if.sv mdc_sched_bank.sv mdc_sched_oldest.sv mdc_sched_col.sv mdc_sched_row.sv mdc_sched_head.sv mdc_sched_maint.sv mdc_sched_batch.sv mdc_sched.sv mdc_sched_col_old.sv mdc_sched_row_old.sv mdc_sched_old.sv mdc_sched_history_formal.sv
cover_unstarved: read_slang -D FORMAL -G NO_STARVED=1 --top mdc_sched_history_formal mdc_pkg_small.sv mdc_issue_if.sv mdc_qsched_if.sv mdc_qsched_if_old.sv mdc_timing_if.sv mdc_refresh_if.sv mdc_power_if.sv mdc_sched_bank.sv mdc_sched_oldest.sv mdc_sched_col.sv mdc_sched_row.sv mdc_sched_head.sv mdc_sched_maint.sv mdc_sched_batch.sv mdc_sched.sv mdc_sched_col_old.sv mdc_sched_row_old.sv mdc_sched_old.sv mdc_sched_history_formal.sv
bmc_starved: read_slang -D FORMAL -G NO_STARVED=0 --top mdc_sched_history_formal mdc_pkg_small.sv mdc_issue_if.sv mdc_qsched_if.sv mdc_qsched_if_old.sv mdc_timing_if.sv mdc_refresh_if.sv mdc_power_if.sv mdc_sched_bank.sv mdc_sched_oldest.sv mdc_sched_col.sv mdc_sched_row.sv mdc_sched_head.sv mdc_sched_maint.sv mdc_sched_batch.sv mdc_sched.sv mdc_sched_col_old.sv mdc_sched_row_old.sv mdc_sched_old.sv mdc_sched_history_formal.sv
prep -top mdc_sched_history_formal

[files]
rtl/mdc_pkg.sv
rtl/if/mdc_issue_if.sv
rtl/if/mdc_qsched_if.sv
rtl/if/mdc_timing_if.sv
rtl/if/mdc_refresh_if.sv
rtl/if/mdc_power_if.sv
rtl/subch/mdc_sched_bank.sv
rtl/subch/mdc_sched_oldest.sv
rtl/subch/mdc_sched_col.sv
rtl/subch/mdc_sched_row.sv
rtl/subch/mdc_sched_head.sv
rtl/subch/mdc_sched_maint.sv
rtl/subch/mdc_sched_batch.sv
rtl/subch/mdc_sched.sv
${HISTORY_DIR}/mdc_qsched_if_old.sv
${HISTORY_DIR}/mdc_sched_col_old.sv
${HISTORY_DIR}/mdc_sched_row_old.sv
${HISTORY_DIR}/mdc_sched_old.sv
dv/formal/mdc_sched_history_formal.sv
