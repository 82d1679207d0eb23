// Write data buffer checks in the simulator

bind mdc_wdb mdc_wdb_props u_wdb_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .adm_valid    (wdb.adm_valid),
    .adm_ready    (wdb.adm_ready),
    .adm_idx      (wdb.adm_idx),
    .adm_data     (wdb.adm_data),
    .adm_mask     (wdb.adm_mask),
    .egr_valid    (wdb.egr_valid),
    .egr_idx      (wdb.egr_idx),
    .egr_merge    (wdb.egr_merge),
    .egr_merge_idx(wdb.egr_merge_idx),
    .egr_rvalid   (wdb.egr_rvalid),
    .egr_rdata    (wdb.egr_rdata),
    .egr_poison   (wdb.egr_poison),
    .mrg_valid    (wdb.mrg_valid),
    .mrg_idx      (wdb.mrg_idx),
    .mrg_data     (wdb.mrg_data),
    .mrg_poison   (wdb.mrg_poison),
    .wb_announce  (wdb.wb_announce),
    .wb_valid     (wdb.wb_valid),
    .wb_idx       (wdb.wb_idx),
    .wb_data      (wdb.wb_data),
    .ram_ce       (ram_ce),
    .ram_we       (ram_we),
    .ram_addr     (ram_addr)
);
