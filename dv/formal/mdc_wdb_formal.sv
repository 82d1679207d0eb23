// Write data buffer proof top

`ifdef MUTANT
`include "mdc_wdb_mutant_row.svh"
`endif

// Drive a buffer interface from the proof inputs
`define MDC_WDB_FORMAL_DRIVE(bus) \
  assign bus.adm_valid = adm_valid; \
  assign bus.adm_idx = adm_idx; \
  assign bus.adm_data = adm_data; \
  assign bus.adm_mask = adm_mask; \
  assign bus.egr_valid = egr_valid; \
  assign bus.egr_idx = egr_idx; \
  assign bus.egr_merge = egr_merge; \
  assign bus.egr_merge_idx = egr_merge_idx; \
  assign bus.mrg_valid = mrg_valid; \
  assign bus.mrg_idx = mrg_idx; \
  assign bus.mrg_data = mrg_data; \
  assign bus.mrg_poison = mrg_poison; \
  assign bus.wb_announce = wb_announce; \
  assign bus.wb_valid = wb_valid; \
  assign bus.wb_idx = wb_idx; \
  assign bus.wb_data = wb_data;

module mdc_wdb_formal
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

  mdc_wdb_if wdb ();

  // Drive the buffer side
  `MDC_WDB_FORMAL_DRIVE(wdb)

  // Shorten the admission wait so that the contents check reaches turns
`ifdef SHORT_WAIT
  localparam int ADMIT_WAIT = 2;
`else
  localparam int ADMIT_WAIT = WDB_ADMIT_WAIT;
`endif

  mdc_wdb #(
      .ADMIT_WAIT(ADMIT_WAIT)
  ) u_wdb (
      .clk  (clk),
      .rst_n(rst_n),
      .wdb  (wdb)
  );

  // Check the byte lanes at both ends of each RAM column
  mdc_wdb_props #(
      .CHECKED_LANES(64'h8000_0001_8000_0001)
  ) u_props (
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
      .ram_ce       (u_wdb.ram_ce),
      .ram_we       (u_wdb.ram_we),
      .ram_addr     (u_wdb.ram_addr)
  );

  // Tie the watched RAM word to the watched entry
  always_comb begin
    assume (u_wdb.u_ram.g_macro.g_column[0].u_macro.watch_addr == u_props.watch_idx);
    assume (u_wdb.u_ram.g_macro.g_column[1].u_macro.watch_addr == u_props.watch_idx);
    assume (u_wdb.u_mask_ram.g_macro.g_column[0].u_macro.watch_addr == u_props.watch_idx);
  end

`ifndef MUTANT
  // Reach an admission parked by egress and the earliest next egress
  logic collision_q;
  logic collision_after_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      collision_q <= 1'b0;
      collision_after_q <= 1'b0;
    end else begin
      collision_q <= adm_valid && egr_valid;
      collision_after_q <= collision_q;
    end
  end

  always_comb begin
    if (u_props.started_q && rst_n) begin
      cover (collision_after_q && egr_valid);
    end
  end

  // Reach a read of the watched line forwarded from the write-back store
  always_comb begin
    if (u_props.started_q && rst_n) begin
      cover (u_wdb.read_forward_wb_q && (u_props.care_q[0] == '1));
    end
  end

  // Keep a free write-back slot for every arriving line
  always_comb begin
    if (u_props.started_q && rst_n) begin
      assert (!(wb_valid && u_wdb.wb_kept == '1));
    end
  end

  // Reach an admission beside a waiting write-back, and a full store
  always_comb begin
    if (u_props.started_q && rst_n) begin
      cover (adm_valid && u_wdb.wb_valid_q != '0);
      cover (u_wdb.wb_valid_q == '1);
    end
  end

`else
  // Compare a mutated copy of the buffer with the one above
  // The mutant proof removes the property module's own assertions and covers,
  // so only its assumptions, the users' rules, bind both copies.
  localparam int ROW = `MUTANT_ROW;

  mdc_wdb_if mutant_wdb ();

  `MDC_WDB_FORMAL_DRIVE(mutant_wdb)

  mdc_wdb_mutant #(
      .ADMIT_WAIT(ADMIT_WAIT)
  ) u_mutant (
      .clk  (clk),
      .rst_n(rst_n),
      .wdb  (mutant_wdb)
  );

  // Tie the mutant's watched RAM words to the watched entry
  always_comb begin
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
      assume (u_mutant.wb_data_q == u_wdb.wb_data_q);
      assume (u_mutant.skid_data_q == u_wdb.skid_data_q);
      assume (u_mutant.merge_data_q == u_wdb.merge_data_q);
      assume (u_mutant.rdata_q == u_wdb.rdata_q);
      assume (u_mutant.u_mask_ram.g_macro.g_column[0].u_macro.watch_word_q
          == u_wdb.u_mask_ram.g_macro.g_column[0].u_macro.watch_word_q);
      assume (u_mutant.u_mask_ram.g_macro.g_column[0].u_macro.other_word_q
          == u_wdb.u_mask_ram.g_macro.g_column[0].u_macro.other_word_q);
      assume (u_mutant.u_mask_ram.g_macro.g_column[0].u_macro.rdata_out
          == u_wdb.u_mask_ram.g_macro.g_column[0].u_macro.rdata_out);
    end
  end

  for (genvar column = 0; column < 2; column++) begin : g_column_tie
    always_comb begin
      if (u_props.started_q && !tied_q) begin
        assume (u_mutant.u_ram.g_macro.g_column[column].u_macro.watch_word_q
            == u_wdb.u_ram.g_macro.g_column[column].u_macro.watch_word_q);
        assume (u_mutant.u_ram.g_macro.g_column[column].u_macro.other_word_q
            == u_wdb.u_ram.g_macro.g_column[column].u_macro.other_word_q);
        assume (u_mutant.u_ram.g_macro.g_column[column].u_macro.rd_out
            == u_wdb.u_ram.g_macro.g_column[column].u_macro.rd_out);
      end
    end
  end

  // Count the cycles since reset, up to two
  logic [1:0] since_reset_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset_q <= '0;
    end else if (since_reset_q < 2'd2) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  // Announce no write-back in the first cycle after reset
  // The block raises wb_announce only from a decoded read line, and its
  // decoder holds two reset stages, so the first announce comes long after
  // the first read has been admitted and issued.
  always_comb begin
    if (u_props.started_q && since_reset_q == '0) begin
      assume (!wb_announce);
    end
  end

  // Check that every register the row leaves alone is equal in both copies
  always_comb begin
    if (u_props.started_q) begin
      assert (u_mutant.adm_ready_q == u_wdb.adm_ready_q);
      assert (u_mutant.wb_valid_q == u_wdb.wb_valid_q);
      assert (u_mutant.wb_idx_q == u_wdb.wb_idx_q);
      assert (u_mutant.wb_older_q == u_wdb.wb_older_q);
      assert (u_mutant.wb_data_q == u_wdb.wb_data_q);
      assert (u_mutant.skid_valid_q == u_wdb.skid_valid_q);
      assert (u_mutant.skid_idx_q == u_wdb.skid_idx_q);
      assert (u_mutant.skid_data_q == u_wdb.skid_data_q);
      assert (u_mutant.merge_data_q == u_wdb.merge_data_q);
      assert (u_mutant.merge_poison_q == u_wdb.merge_poison_q);
      assert (u_mutant.read_valid_q == u_wdb.read_valid_q);
      assert (u_mutant.read_forward_wb_q == u_wdb.read_forward_wb_q);
      assert (u_mutant.read_forward_slot_q == u_wdb.read_forward_slot_q);
      assert (u_mutant.read_merge_q == u_wdb.read_merge_q);
      assert (u_mutant.read_merge_idx_q == u_wdb.read_merge_idx_q);
      assert (u_mutant.rvalid_q == u_wdb.rvalid_q);
      assert (u_mutant.rdata_q == u_wdb.rdata_q);
      assert (u_mutant.poison_q == u_wdb.poison_q);
      assert (u_mutant.u_mask_ram.g_macro.g_column[0].u_macro.watch_word_q
          == u_wdb.u_mask_ram.g_macro.g_column[0].u_macro.watch_word_q);
      assert (u_mutant.u_mask_ram.g_macro.g_column[0].u_macro.other_word_q
          == u_wdb.u_mask_ram.g_macro.g_column[0].u_macro.other_word_q);
      assert (u_mutant.u_mask_ram.g_macro.g_column[0].u_macro.rdata_out
          == u_wdb.u_mask_ram.g_macro.g_column[0].u_macro.rdata_out);
    end
  end

  // Row 57, full-mask flags reset to ones
  // A flag may differ only at an entry that was neither admitted nor written
  // back since reset, and the flag read for egress only when no egress was
  // requested.
  if (ROW == 57) begin : g_row_57
    always_comb begin
      if (u_props.started_q) begin
        assert ((u_mutant.full_mask_q ^ u_wdb.full_mask_q) == ~u_props.entry_written_q);
        assert (!u_wdb.read_valid_q || u_mutant.read_full_mask_q == u_wdb.read_full_mask_q);
      end
    end
  end else begin : g_full_mask_equal
    always_comb begin
      if (u_props.started_q) begin
        assert (u_mutant.full_mask_q == u_wdb.full_mask_q);
        assert (u_mutant.read_full_mask_q == u_wdb.read_full_mask_q);
      end
    end
  end

  // Row 92, closed count reset to its last value
  // Nothing waits for the RAM in the first cycle after reset, so admission
  // opens in both copies whatever the count, and both counts clear in the
  // cycle after.
  if (ROW == 92) begin : g_row_92
    always_comb begin
      if (u_props.started_q) begin
        if (since_reset_q == 2'd0) begin
          assert (!u_wdb.adm_ready_q);
          assert (u_wdb.wb_valid_q == '0);
          assert (!u_props.wb_announce_q);
        end else if (since_reset_q == 2'd1) begin
          assert (u_wdb.adm_ready_q);
        end else begin
          assert (u_mutant.closed_count_q == u_wdb.closed_count_q);
        end
      end
    end
  end else begin : g_closed_count_equal
    always_comb begin
      if (u_props.started_q) begin
        assert (u_mutant.closed_count_q == u_wdb.closed_count_q);
      end
    end
  end

  for (genvar column = 0; column < 2; column++) begin : g_column_check
    always_comb begin
      if (u_props.started_q) begin
        assert (u_mutant.u_ram.g_macro.g_column[column].u_macro.watch_word_q
            == u_wdb.u_ram.g_macro.g_column[column].u_macro.watch_word_q);
        assert (u_mutant.u_ram.g_macro.g_column[column].u_macro.other_word_q
            == u_wdb.u_ram.g_macro.g_column[column].u_macro.other_word_q);
        assert (u_mutant.u_ram.g_macro.g_column[column].u_macro.rd_out
            == u_wdb.u_ram.g_macro.g_column[column].u_macro.rd_out);
      end
    end
  end

  // Compare every output
  always_comb begin
    if (u_props.started_q) begin
      assert (mutant_wdb.adm_ready == wdb.adm_ready);
      assert (mutant_wdb.egr_rvalid == wdb.egr_rvalid);
      assert (mutant_wdb.egr_rdata == wdb.egr_rdata);
      assert (mutant_wdb.egr_poison == wdb.egr_poison);
    end
  end
`endif

endmodule

`undef MDC_WDB_FORMAL_DRIVE
