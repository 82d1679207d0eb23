[tasks]
bmc
stall
cover

[options]
bmc: mode bmc
bmc: depth 30
stall: mode bmc
stall: depth 34
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
stall: abc bmc3
cover: smtbmc yices

[script]
! sed -e 's/QDEPTH = 64;/QDEPTH = 4;/' -e 's/QIDX_W = 6;/QIDX_W = 2;/' -e 's/MERGE_DEPTH = 8;/MERGE_DEPTH = 4;/' -e 's/MERGE_IDX_W = 3;/MERGE_IDX_W = 2;/' -e 's/NUM_BG = 8;/NUM_BG = 2;/' -e 's/BG_W = 3;/BG_W = 1;/' -e 's/NUM_BANK = 4;/NUM_BANK = 2;/' -e 's/BANK_W = 2;/BANK_W = 1;/' mdc_pkg.sv > mdc_pkg_small.sv
~stall: read_slang -D FORMAL --top mdc_progress_formal mdc_pkg_small.sv mdc_sva_pkg.sv mdc_wdb_if.sv mdc_issue_if.sv mdc_dpath_if.sv mdc_qadmit_if.sv mdc_qsched_if.sv mdc_timing_if.sv mdc_refresh_if.sv mdc_power_if.sv mdc_txq_age.sv mdc_txq_link.sv mdc_txq_bank.sv mdc_txq.sv mdc_sched_bank.sv mdc_sched_oldest.sv mdc_sched_col.sv mdc_sched_row.sv mdc_sched_head.sv mdc_sched_maint.sv mdc_sched_batch.sv mdc_sched.sv mdc_timing_counter.sv mdc_timing_bank.sv mdc_timing_rank.sv mdc_timing.sv mdc_sva_entry_track.sv mdc_progress_props.sv mdc_progress_formal.sv
stall: read_slang -D FORMAL -G CYCLES_MAX=30 --top mdc_progress_formal mdc_pkg_small.sv mdc_sva_pkg.sv mdc_wdb_if.sv mdc_issue_if.sv mdc_dpath_if.sv mdc_qadmit_if.sv mdc_qsched_if.sv mdc_timing_if.sv mdc_refresh_if.sv mdc_power_if.sv mdc_txq_age.sv mdc_txq_link.sv mdc_txq_bank.sv mdc_txq.sv mdc_sched_bank.sv mdc_sched_oldest.sv mdc_sched_col.sv mdc_sched_row.sv mdc_sched_head.sv mdc_sched_maint.sv mdc_sched_batch.sv mdc_sched.sv mdc_timing_counter.sv mdc_timing_bank.sv mdc_timing_rank.sv mdc_timing.sv mdc_sva_entry_track.sv mdc_progress_props.sv mdc_progress_formal.sv
prep -top mdc_progress_formal

[files]
rtl/mdc_pkg.sv
rtl/sva/mdc_sva_pkg.sv
rtl/sva/mdc_sva_entry_track.sv
rtl/if/mdc_wdb_if.sv
rtl/if/mdc_issue_if.sv
rtl/if/mdc_dpath_if.sv
rtl/if/mdc_qadmit_if.sv
rtl/if/mdc_qsched_if.sv
rtl/if/mdc_timing_if.sv
rtl/if/mdc_refresh_if.sv
rtl/if/mdc_power_if.sv
rtl/subch/mdc_txq_age.sv
rtl/subch/mdc_txq_link.sv
rtl/subch/mdc_txq_bank.sv
rtl/subch/mdc_txq.sv
rtl/subch/mdc_sched_bank.sv
rtl/subch/mdc_sched_oldest.sv
rtl/subch/mdc_sched_col.sv
rtl/subch/mdc_sched_row.sv
rtl/subch/mdc_sched_head.sv
rtl/subch/mdc_sched_maint.sv
rtl/subch/mdc_sched_batch.sv
rtl/subch/mdc_sched.sv
rtl/subch/mdc_timing_counter.sv
rtl/subch/mdc_timing_bank.sv
rtl/subch/mdc_timing_rank.sv
rtl/subch/mdc_timing.sv
dv/formal/mdc_progress_props.sv
dv/formal/mdc_progress_formal.sv
