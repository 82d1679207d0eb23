[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
! sed -e 's/QDEPTH = 64;/QDEPTH = 4;/' -e 's/QIDX_W = 6;/QIDX_W = 2;/' -e 's/MERGE_DEPTH = 8;/MERGE_DEPTH = 2;/' -e 's/MERGE_IDX_W = 3;/MERGE_IDX_W = 1;/' -e 's/NUM_BG = 8;/NUM_BG = 2;/' -e 's/BG_W = 3;/BG_W = 1;/' -e 's/NUM_BANK = 4;/NUM_BANK = 2;/' -e 's/BANK_W = 2;/BANK_W = 1;/' mdc_pkg.sv > mdc_pkg_small.sv
read_slang -D FORMAL --top mdc_sched_valid_history_formal mdc_pkg_small.sv mdc_issue_if.sv mdc_qsched_if.sv mdc_timing_if.sv mdc_refresh_if.sv mdc_power_if.sv mdc_sched_bank.sv mdc_sched_oldest.sv mdc_sched_col.sv mdc_sched_row.sv mdc_sched_head.sv mdc_sched_maint.sv mdc_sched_batch.sv mdc_sched.sv mdc_sched_bank_old.sv mdc_sched_oldest_old.sv mdc_sched_col_old.sv mdc_sched_row_old.sv mdc_sched_head_old.sv mdc_sched_maint_old.sv mdc_sched_batch_old.sv mdc_sched_old.sv mdc_sched_valid_history_formal.sv
prep -top mdc_sched_valid_history_formal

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
${HISTORY_VALID_DIR}/mdc_sched_bank_old.sv
${HISTORY_VALID_DIR}/mdc_sched_oldest_old.sv
${HISTORY_VALID_DIR}/mdc_sched_col_old.sv
${HISTORY_VALID_DIR}/mdc_sched_row_old.sv
${HISTORY_VALID_DIR}/mdc_sched_head_old.sv
${HISTORY_VALID_DIR}/mdc_sched_maint_old.sv
${HISTORY_VALID_DIR}/mdc_sched_batch_old.sv
${HISTORY_VALID_DIR}/mdc_sched_old.sv
dv/formal/mdc_sched_valid_history_formal.sv
