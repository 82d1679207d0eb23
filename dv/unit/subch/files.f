rtl/mdc_pkg.sv
rtl/regs/mdc_reg_pkg.sv
rtl/if/mdc_admit_if.sv
rtl/if/mdc_rdret_if.sv
rtl/if/mdc_issue_if.sv
rtl/if/mdc_wdb_if.sv
rtl/if/mdc_dpath_if.sv
rtl/if/mdc_timing_if.sv
rtl/if/mdc_refresh_if.sv
rtl/if/mdc_power_if.sv
rtl/if/mdc_mrw_if.sv
rtl/if/mdc_qadmit_if.sv
rtl/if/mdc_qsched_if.sv
rtl/if/mdc_err_if.sv
rtl/if/mdc_replay_if.sv
rtl/common/mdc_reset_sync.sv
rtl/common/mdc_ram_1p.sv
rtl/common/mdc_ram_1r1w.sv
rtl/subch/mdc_admit.sv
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
rtl/subch/mdc_refresh_raa.sv
rtl/subch/mdc_refresh_limiter.sv
rtl/subch/mdc_refresh.sv
rtl/subch/mdc_power.sv
rtl/regs/mdc_perf_probe.sv
rtl/subch/mdc_wdb.sv
rtl/subch/mdc_gf_pkg.sv
rtl/subch/mdc_ecc_enc.sv
rtl/subch/mdc_ecc_dec.sv
rtl/subch/mdc_err_mgr_action.sv
rtl/subch/mdc_dfi_subch.sv
rtl/subch/mdc_scrub.sv
rtl/subch/mdc_subch.sv
rtl/models/fakeram7_64x256.sv
rtl/models/fakeregfile_64x64.sv
rtl/sva/mdc_sva_pkg.sv
rtl/sva/mdc_dfi_subch_sva.sv
rtl/sva/mdc_ecc_dec_sva.sv
rtl/sva/mdc_refresh_sva.sv
rtl/sva/mdc_power_sva.sv
rtl/sva/mdc_perf_probe_sva.sv
rtl/sva/mdc_sched_sva.sv
rtl/sva/mdc_sva_entry_track.sv
rtl/sva/mdc_sched_progress_sva.sv
rtl/sva/mdc_sched_head_sva.sv
rtl/sva/mdc_timing_sva.sv
rtl/sva/mdc_txq_sva.sv
rtl/sva/mdc_wdb_sva.sv
rtl/sva/mdc_ram_1r1w_sva.sv
dv/unit/subch/tb_subch.sv
