rtl/mdc_pkg.sv
rtl/regs/mdc_reg_pkg.sv
rtl/if/mdc_map_if.sv
rtl/if/mdc_admit_if.sv
rtl/if/mdc_rdret_if.sv
rtl/if/mdc_issue_if.sv
rtl/if/mdc_wdb_if.sv
rtl/if/mdc_dpath_if.sv
rtl/if/mdc_timing_if.sv
rtl/if/mdc_refresh_if.sv
rtl/if/mdc_qadmit_if.sv
rtl/if/mdc_qsched_if.sv
rtl/if/mdc_csr_if.sv
rtl/if/mdc_err_if.sv
rtl/if/mdc_replay_if.sv
rtl/if/mdc_power_if.sv
rtl/if/mdc_mrw_if.sv
rtl/common/mdc_reset_sync.sv
rtl/common/mdc_ram_1p.sv
rtl/common/mdc_ram_1r1w.sv
rtl/regs/mdc_regs_timing.sv
rtl/regs/mdc_regs_region_check.sv
rtl/regs/mdc_regs_timing_file.sv
rtl/regs/mdc_regs_map_file.sv
rtl/regs/mdc_regs_firewall.sv
rtl/regs/mdc_regs.sv
rtl/regs/mdc_init_seq.sv
rtl/regs/mdc_perf_counter.sv
rtl/regs/mdc_perf_latency.sv
rtl/regs/mdc_perf_probe.sv
rtl/regs/mdc_perf.sv
rtl/map/mdc_addr_map.sv
rtl/port/mdc_port_fifo.sv
rtl/port/mdc_port_fifo_head.sv
rtl/port/mdc_port_decode.sv
rtl/port/mdc_port_read_split.sv
rtl/port/mdc_port_write.sv
rtl/port/mdc_port_stage.sv
rtl/port/mdc_port_rob.sv
rtl/port/mdc_port_firewall.sv
rtl/port/mdc_axi_port.sv
rtl/subch/mdc_admit.sv
rtl/subch/mdc_txq_age.sv
rtl/subch/mdc_txq_link.sv
rtl/subch/mdc_txq_bank.sv
rtl/subch/mdc_txq.sv
rtl/subch/mdc_sched_decode.sv
rtl/subch/mdc_sched_oldest.sv
rtl/subch/mdc_sched_col.sv
rtl/subch/mdc_sched_row.sv
rtl/subch/mdc_sched_head.sv
rtl/subch/mdc_sched_maint.sv
rtl/subch/mdc_sched_batch.sv
rtl/subch/mdc_sched.sv
rtl/subch/mdc_power.sv
rtl/subch/mdc_timing_counter.sv
rtl/subch/mdc_timing_bank.sv
rtl/subch/mdc_timing_rank.sv
rtl/subch/mdc_timing.sv
rtl/subch/mdc_refresh_raa.sv
rtl/subch/mdc_refresh_limiter.sv
rtl/subch/mdc_refresh.sv
rtl/subch/mdc_wdb.sv
rtl/subch/mdc_gf_pkg.sv
rtl/subch/mdc_ecc_enc.sv
rtl/subch/mdc_ecc_dec.sv
rtl/subch/mdc_err_mgr_action.sv
rtl/subch/mdc_dfi_subch.sv
rtl/subch/mdc_scrub.sv
rtl/subch/mdc_subch.sv
rtl/subch/mdc_err_mgr_addr.sv
rtl/subch/mdc_err_mgr_dev.sv
rtl/subch/mdc_err_mgr_log.sv
rtl/subch/mdc_err_mgr.sv
rtl/subch/mdc_replay_ack.sv
rtl/subch/mdc_replay_ctrl.sv
rtl/subch/mdc_replay.sv
rtl/mdc_top.sv
