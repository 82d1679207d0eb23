-f rtl/mdc.f
rtl/models/fakeram7_64x256.sv
rtl/models/fakeregfile_64x64.sv
rtl/sva/mdc_sva_pkg.sv
rtl/sva/mdc_sva_gate.sv
rtl/sva/mdc_addr_map_sva.sv
rtl/sva/mdc_axi_port_sva.sv
rtl/sva/mdc_sva_burst_track.sv
rtl/sva/mdc_port_firewall_sva.sv
rtl/sva/mdc_port_fifo_head_sva.sv
rtl/sva/mdc_dfi_subch_sva.sv
rtl/sva/mdc_ecc_dec_sva.sv
rtl/sva/mdc_init_seq_sva.sv
rtl/sva/mdc_perf_latency_sva.sv
rtl/sva/mdc_perf_probe_sva.sv
rtl/sva/mdc_power_sva.sv
rtl/sva/mdc_refresh_sva.sv
rtl/sva/mdc_regs_sva.sv
rtl/sva/mdc_regs_firewall_sva.sv
rtl/sva/mdc_regs_map_sva.sv
rtl/sva/mdc_trigger_sva.sv
rtl/sva/mdc_sched_sva.sv
rtl/sva/mdc_sva_entry_track.sv
rtl/sva/mdc_sched_progress_sva.sv
rtl/sva/mdc_sched_starved_sva.sv
rtl/sva/mdc_sched_head_sva.sv
rtl/sva/mdc_timing_sva.sv
rtl/sva/mdc_txq_sva.sv
rtl/sva/mdc_wdb_sva.sv
rtl/sva/mdc_ram_1r1w_sva.sv
rtl/sva/mdc_err_mgr_sva.sv
rtl/sva/mdc_err_mgr_log_sva.sv
rtl/sva/mdc_err_mgr_dev_sva.sv
rtl/sva/mdc_scrub_sva.sv
rtl/sva/mdc_admit_sva.sv
rtl/sva/mdc_replay_sva.sv
rtl/sva/mdc_refresh_cover.sv
rtl/sva/mdc_replay_cover.sv
rtl/sva/mdc_admit_cover.sv
rtl/sva/mdc_txq_cover.sv
rtl/sva/mdc_dfi_subch_cover.sv
rtl/sva/mdc_err_mgr_cover.sv
rtl/sva/mdc_ecc_dec_cover.sv
rtl/sva/mdc_power_cover.sv
rtl/sva/mdc_init_seq_cover.sv
rtl/sva/mdc_subch_cover.sv
