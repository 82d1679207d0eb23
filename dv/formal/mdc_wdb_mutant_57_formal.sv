// Write data buffer mutant 57 miter

module mdc_wdb_mutant_57_formal
  import mdc_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   adm_valid,
    input logic [     QIDX_W-1:0] adm_idx,
    input logic [     LINE_W-1:0] adm_data,
    input logic [LINE_MASK_W-1:0] adm_mask,
    input logic                   egr_valid,
    input logic [     QIDX_W-1:0] egr_idx,
    input logic                   egr_merge,
    input logic [MERGE_IDX_W-1:0] egr_merge_idx,
    input logic                   mrg_valid,
    input logic [MERGE_IDX_W-1:0] mrg_idx,
    input logic [     LINE_W-1:0] mrg_data,
    input logic                   mrg_poison,
    input logic                   wb_announce,
    input logic                   wb_valid,
    input logic [     QIDX_W-1:0] wb_idx,
    input logic [     LINE_W-1:0] wb_data
);

  mdc_wdb_if reference_wdb ();
  mdc_wdb_if mutant_wdb ();

  // Drive both buffers alike
  assign reference_wdb.adm_valid = adm_valid;
  assign reference_wdb.adm_idx = adm_idx;
  assign reference_wdb.adm_data = adm_data;
  assign reference_wdb.adm_mask = adm_mask;
  assign reference_wdb.egr_valid = egr_valid;
  assign reference_wdb.egr_idx = egr_idx;
  assign reference_wdb.egr_merge = egr_merge;
  assign reference_wdb.egr_merge_idx = egr_merge_idx;
  assign reference_wdb.mrg_valid = mrg_valid;
  assign reference_wdb.mrg_idx = mrg_idx;
  assign reference_wdb.mrg_data = mrg_data;
  assign reference_wdb.mrg_poison = mrg_poison;
  assign reference_wdb.wb_announce = wb_announce;
  assign reference_wdb.wb_valid = wb_valid;
  assign reference_wdb.wb_idx = wb_idx;
  assign reference_wdb.wb_data = wb_data;

  assign mutant_wdb.adm_valid = adm_valid;
  assign mutant_wdb.adm_idx = adm_idx;
  assign mutant_wdb.adm_data = adm_data;
  assign mutant_wdb.adm_mask = adm_mask;
  assign mutant_wdb.egr_valid = egr_valid;
  assign mutant_wdb.egr_idx = egr_idx;
  assign mutant_wdb.egr_merge = egr_merge;
  assign mutant_wdb.egr_merge_idx = egr_merge_idx;
  assign mutant_wdb.mrg_valid = mrg_valid;
  assign mutant_wdb.mrg_idx = mrg_idx;
  assign mutant_wdb.mrg_data = mrg_data;
  assign mutant_wdb.mrg_poison = mrg_poison;
  assign mutant_wdb.wb_announce = wb_announce;
  assign mutant_wdb.wb_valid = wb_valid;
  assign mutant_wdb.wb_idx = wb_idx;
  assign mutant_wdb.wb_data = wb_data;

  mdc_wdb u_reference (
      .clk  (clk),
      .rst_n(rst_n),
      .wdb  (reference_wdb)
  );

  mdc_wdb_mutant_57 u_mutant (
      .clk  (clk),
      .rst_n(rst_n),
      .wdb  (mutant_wdb)
  );

  // Keep the users' rules
  // The script removes the property module's own assertions and covers, so
  // only its assumptions and the comparison below are left.
  mdc_wdb_props u_props (
      .clk          (clk),
      .rst_n        (rst_n),
      .adm_valid    (reference_wdb.adm_valid),
      .adm_ready    (reference_wdb.adm_ready),
      .adm_idx      (reference_wdb.adm_idx),
      .adm_data     (reference_wdb.adm_data),
      .adm_mask     (reference_wdb.adm_mask),
      .egr_valid    (reference_wdb.egr_valid),
      .egr_idx      (reference_wdb.egr_idx),
      .egr_merge    (reference_wdb.egr_merge),
      .egr_merge_idx(reference_wdb.egr_merge_idx),
      .egr_rvalid   (reference_wdb.egr_rvalid),
      .egr_rdata    (reference_wdb.egr_rdata),
      .egr_poison   (reference_wdb.egr_poison),
      .mrg_valid    (reference_wdb.mrg_valid),
      .mrg_idx      (reference_wdb.mrg_idx),
      .mrg_data     (reference_wdb.mrg_data),
      .mrg_poison   (reference_wdb.mrg_poison),
      .wb_announce  (reference_wdb.wb_announce),
      .wb_valid     (reference_wdb.wb_valid),
      .wb_idx       (reference_wdb.wb_idx),
      .wb_data      (reference_wdb.wb_data),
      .ram_ce       (u_reference.ram_ce),
      .ram_we       (u_reference.ram_we),
      .ram_addr     (u_reference.ram_addr)
  );

  // Tie the watched RAM words to the watched entry
  always_comb begin
    assume (u_reference.u_ram.g_macro.g_column[0].u_macro.watch_addr == u_props.watch_idx);
    assume (u_reference.u_ram.g_macro.g_column[1].u_macro.watch_addr == u_props.watch_idx);
    assume (u_reference.u_mask_ram.g_macro.g_column[0].u_macro.watch_addr == u_props.watch_idx);
    assume (u_mutant.u_ram.g_macro.g_column[0].u_macro.watch_addr == u_props.watch_idx);
    assume (u_mutant.u_ram.g_macro.g_column[1].u_macro.watch_addr == u_props.watch_idx);
    assume (u_mutant.u_mask_ram.g_macro.g_column[0].u_macro.watch_addr == u_props.watch_idx);
  end

  // Start both copies from the same state after the first reset cycle
  // Registers without a reset hold values the solver picks, and these must
  // be the same in both copies, or the comparison would fail on data that
  // the mutant does not touch. They are tied one cycle in, once the first
  // reset has set every other register.
  logic tied_q = 1'b0;

  always_ff @(posedge clk) begin
    tied_q <= u_props.started_q;
  end

  always_comb begin
    if (u_props.started_q && !tied_q) begin
      assume (u_mutant.wb_data_q == u_reference.wb_data_q);
      assume (u_mutant.skid_data_q == u_reference.skid_data_q);
      assume (u_mutant.merge_data_q == u_reference.merge_data_q);
      assume (u_mutant.rdata_q == u_reference.rdata_q);
      assume (u_mutant.u_mask_ram.g_macro.g_column[0].u_macro.watch_word_q
          == u_reference.u_mask_ram.g_macro.g_column[0].u_macro.watch_word_q);
      assume (u_mutant.u_mask_ram.g_macro.g_column[0].u_macro.other_word_q
          == u_reference.u_mask_ram.g_macro.g_column[0].u_macro.other_word_q);
      assume (u_mutant.u_mask_ram.g_macro.g_column[0].u_macro.rdata_out
          == u_reference.u_mask_ram.g_macro.g_column[0].u_macro.rdata_out);
    end
  end

  for (genvar column = 0; column < 2; column++) begin : g_column_tie
    always_comb begin
      if (u_props.started_q && !tied_q) begin
        assume (u_mutant.u_ram.g_macro.g_column[column].u_macro.watch_word_q
            == u_reference.u_ram.g_macro.g_column[column].u_macro.watch_word_q);
        assume (u_mutant.u_ram.g_macro.g_column[column].u_macro.other_word_q
            == u_reference.u_ram.g_macro.g_column[column].u_macro.other_word_q);
        assume (u_mutant.u_ram.g_macro.g_column[column].u_macro.rd_out
            == u_reference.u_ram.g_macro.g_column[column].u_macro.rd_out);
      end
    end
  end

  // Check that the copies differ only in the full-mask flags
  // These make the comparison inductive. A flag may differ only at an entry
  // that was neither admitted nor written back since reset, and the flag read
  // for egress only when no egress was requested.
  always_comb begin
    if (u_props.started_q) begin
      assert ((u_mutant.full_mask_q ^ u_reference.full_mask_q) == ~u_props.entry_written_q);
      assert (!u_reference.read_valid_q
          || u_mutant.read_full_mask_q == u_reference.read_full_mask_q);
      assert (u_mutant.adm_ready_q == u_reference.adm_ready_q);
      assert (u_mutant.closed_count_q == u_reference.closed_count_q);
      assert (u_mutant.wb_valid_q == u_reference.wb_valid_q);
      assert (u_mutant.wb_idx_q == u_reference.wb_idx_q);
      assert (u_mutant.wb_older_q == u_reference.wb_older_q);
      assert (u_mutant.wb_data_q == u_reference.wb_data_q);
      assert (u_mutant.skid_valid_q == u_reference.skid_valid_q);
      assert (u_mutant.skid_idx_q == u_reference.skid_idx_q);
      assert (u_mutant.skid_data_q == u_reference.skid_data_q);
      assert (u_mutant.merge_data_q == u_reference.merge_data_q);
      assert (u_mutant.merge_poison_q == u_reference.merge_poison_q);
      assert (u_mutant.read_valid_q == u_reference.read_valid_q);
      assert (u_mutant.read_forward_wb_q == u_reference.read_forward_wb_q);
      assert (u_mutant.read_forward_slot_q == u_reference.read_forward_slot_q);
      assert (u_mutant.read_merge_q == u_reference.read_merge_q);
      assert (u_mutant.read_merge_idx_q == u_reference.read_merge_idx_q);
      assert (u_mutant.rvalid_q == u_reference.rvalid_q);
      assert (u_mutant.rdata_q == u_reference.rdata_q);
      assert (u_mutant.poison_q == u_reference.poison_q);
      assert (u_mutant.u_mask_ram.g_macro.g_column[0].u_macro.watch_word_q
          == u_reference.u_mask_ram.g_macro.g_column[0].u_macro.watch_word_q);
      assert (u_mutant.u_mask_ram.g_macro.g_column[0].u_macro.other_word_q
          == u_reference.u_mask_ram.g_macro.g_column[0].u_macro.other_word_q);
      assert (u_mutant.u_mask_ram.g_macro.g_column[0].u_macro.rdata_out
          == u_reference.u_mask_ram.g_macro.g_column[0].u_macro.rdata_out);
    end
  end

  for (genvar column = 0; column < 2; column++) begin : g_column_check
    always_comb begin
      if (u_props.started_q) begin
        assert (u_mutant.u_ram.g_macro.g_column[column].u_macro.watch_word_q
            == u_reference.u_ram.g_macro.g_column[column].u_macro.watch_word_q);
        assert (u_mutant.u_ram.g_macro.g_column[column].u_macro.other_word_q
            == u_reference.u_ram.g_macro.g_column[column].u_macro.other_word_q);
        assert (u_mutant.u_ram.g_macro.g_column[column].u_macro.rd_out
            == u_reference.u_ram.g_macro.g_column[column].u_macro.rd_out);
      end
    end
  end

  // Compare every output
  always_comb begin
    if (u_props.started_q) begin
      assert (mutant_wdb.adm_ready == reference_wdb.adm_ready);
      assert (mutant_wdb.egr_rvalid == reference_wdb.egr_rvalid);
      assert (mutant_wdb.egr_rdata == reference_wdb.egr_rdata);
      assert (mutant_wdb.egr_poison == reference_wdb.egr_poison);
    end
  end

endmodule
