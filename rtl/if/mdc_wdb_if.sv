// Write data buffer: admission writes, egress reads and merge-line writes

interface mdc_wdb_if;
  import mdc_pkg::*;

  // Admission write at the entry index
  logic adm_valid;
  logic adm_ready;
  logic [QIDX_W-1:0] adm_idx;
  logic [LINE_W-1:0] adm_data;
  logic [LINE_MASK_W-1:0] adm_mask;

  // Egress read, merged line returned WDB_READ_LATENCY cycles later
  logic egr_valid;
  logic [QIDX_W-1:0] egr_idx;
  logic egr_merge;
  logic [MERGE_IDX_W-1:0] egr_merge_idx;
  logic egr_rvalid;
  logic [LINE_W-1:0] egr_rdata;
  logic egr_poison;

  // Old line of a read-modify-write into the merge buffer
  logic mrg_valid;
  logic [MERGE_IDX_W-1:0] mrg_idx;
  logic [LINE_W-1:0] mrg_data;
  logic mrg_poison;

  // Corrected line written back at its entry index, announced a cycle ahead
  logic wb_announce;
  logic wb_valid;
  logic [QIDX_W-1:0] wb_idx;
  logic [LINE_W-1:0] wb_data;

  modport buffer(
      input adm_valid,
      output adm_ready,
      input adm_idx,
      input adm_data,
      input adm_mask,
      input egr_valid,
      input egr_idx,
      input egr_merge,
      input egr_merge_idx,
      output egr_rvalid,
      output egr_rdata,
      output egr_poison,
      input mrg_valid,
      input mrg_idx,
      input mrg_data,
      input mrg_poison,
      input wb_announce,
      input wb_valid,
      input wb_idx,
      input wb_data
  );

  modport admit(
      output adm_valid,
      input adm_ready,
      output adm_idx,
      output adm_data,
      output adm_mask
  );

  modport egress(
      output egr_valid,
      output egr_idx,
      output egr_merge,
      output egr_merge_idx,
      input egr_rvalid,
      input egr_rdata,
      input egr_poison,
      output mrg_valid,
      output mrg_idx,
      output mrg_data,
      output mrg_poison,
      output wb_announce,
      output wb_valid,
      output wb_idx,
      output wb_data
  );
endinterface
