// Write data buffer

module mdc_wdb
  import mdc_pkg::*;
#(
    parameter int ADMIT_WAIT = WDB_ADMIT_WAIT
) (
    input logic             clk,
    input logic             rst_n,
          mdc_wdb_if.buffer wdb
);

  localparam int BYTE_W = 8;
  localparam int WB_SLOTS = 2;
  localparam int WB_SLOT_W = $clog2(WB_SLOTS);
  localparam int WB_COUNT_W = $clog2(WB_SLOTS + 3);
  localparam int WAIT_W = $clog2(ADMIT_WAIT);

  // Admission readiness
  logic adm_ready_q;
  logic adm_ready_d;
  logic [WAIT_W-1:0] closed_count_q;
  logic [WB_COUNT_W-1:0] wb_pending;
  logic adm_turn;

  // Admission skid
  logic adm_fire;
  logic skid_valid_q;
  logic [QIDX_W-1:0] skid_idx_q;
  logic [LINE_W-1:0] skid_data_q;
  logic skid_load;

  // Write-back store
  logic [WB_SLOTS-1:0] wb_valid_q;
  logic [WB_SLOTS-1:0][QIDX_W-1:0] wb_idx_q;
  logic [WB_SLOTS-1:0][LINE_W-1:0] wb_data_q;
  logic wb_older_q;
  logic [WB_SLOT_W-1:0] wb_head;
  logic wb_drain;
  logic [WB_SLOTS-1:0] wb_drained;
  logic [WB_SLOTS-1:0] wb_kept;
  logic [WB_SLOTS-1:0] wb_stale;
  logic [WB_SLOTS-1:0] wb_open;
  logic [WB_SLOT_W-1:0] wb_free_slot;
  logic [WB_SLOTS-1:0] wb_match;

  // Line RAM port
  logic ram_ce;
  logic ram_we;
  logic [QIDX_W-1:0] ram_addr;
  logic [LINE_W-1:0] ram_wdata;
  logic [LINE_W-1:0] ram_rdata;

  // Masks and merge lines
  logic [QDEPTH-1:0] full_mask_q;
  logic [LINE_MASK_W-1:0] mask_rdata;
  logic [MERGE_DEPTH-1:0][LINE_W-1:0] merge_data_q;
  logic [MERGE_DEPTH-1:0] merge_poison_q;

  // Egress pipeline
  logic read_valid_q;
  logic read_forward_wb_q;
  logic [WB_SLOT_W-1:0] read_forward_slot_q;
  logic read_merge_q;
  logic [MERGE_IDX_W-1:0] read_merge_idx_q;
  logic read_full_mask_q;
  logic [LINE_MASK_W-1:0] read_mask;
  logic [LINE_W-1:0] buffer_line;
  logic [LINE_W-1:0] merge_line;
  logic [LINE_W-1:0] merged_line;
  logic rvalid_q;
  logic [LINE_W-1:0] rdata_q;
  logic poison_q;

  // Take every admission; the queue checks adm_ready a cycle before it writes
  assign adm_fire  = wdb.adm_valid;

  // Park an admission that meets an egress read
  // Egress never comes twice in a row, so the parked line is written in the
  // next cycle, ahead of any write-back.
  assign skid_load = adm_fire && wdb.egr_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
      skid_idx_q   <= '0;
    end else begin
      skid_valid_q <= skid_load;
      if (skid_load) begin
        skid_idx_q <= wdb.adm_idx;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (skid_load) begin
      skid_data_q <= wdb.adm_data;
    end
  end

  // Pick the oldest write-back line for the RAM
  always_comb begin
    if (wb_valid_q == '1) begin
      wb_head = wb_older_q;
    end else begin
      wb_head = WB_SLOT_W'(wb_valid_q[1]);
    end
  end

  assign wb_drain = (wb_valid_q != '0) && !wdb.egr_valid && !skid_valid_q && !adm_fire;
  assign wb_drained = wb_drain ? WB_SLOTS'(1) << wb_head : '0;
  assign wb_kept = wb_valid_q & ~wb_drained;

  // Drop a write-back line whose entry is admitted or written back again
  // An admitted entry was freed after its last egress read, which took the
  // line from the store, so the line is stale and must not overwrite the new
  // data. A newer write-back of the entry replaces it the same way.
  always_comb begin
    for (int slot = 0; slot < WB_SLOTS; slot++) begin
      wb_stale[slot] = wb_valid_q[slot]
          && ((adm_fire && wb_idx_q[slot] == wdb.adm_idx)
              || (wdb.wb_valid && wb_idx_q[slot] == wdb.wb_idx));
    end
  end

  // Store an arriving write-back in a slot that is free after this cycle
  assign wb_open = wb_kept & ~wb_stale;
  assign wb_free_slot = WB_SLOT_W'(wb_open[0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_q <= '0;
      wb_idx_q   <= '0;
      wb_older_q <= 1'b0;
    end else begin
      wb_valid_q <= wb_open;
      if (wdb.wb_valid) begin
        wb_valid_q[wb_free_slot] <= 1'b1;
        wb_idx_q[wb_free_slot]   <= wdb.wb_idx;
        wb_older_q               <= !wb_free_slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wdb.wb_valid) begin
      wb_data_q[wb_free_slot] <= wdb.wb_data;
    end
  end

  // Count write-back lines that may want the RAM two cycles ahead
  // The count assumes no write-back drains next cycle, and a line announced now
  // arrives next cycle.
  always_comb begin
    wb_pending = WB_COUNT_W'(wdb.wb_valid) + WB_COUNT_W'(wdb.wb_announce);
    for (int slot = 0; slot < WB_SLOTS; slot++) begin
      wb_pending += WB_COUNT_W'(wb_kept[slot]);
    end
  end

  // Open admission every other cycle at most
  // Admission opens only when no write-back can want the RAM in the admission
  // cycle, or as a turn once it has been closed for ADMIT_WAIT cycles and
  // at most one write-back line can be waiting. A write admitted in a turn
  // goes ahead of the write-back lines, which wait in the store.
  assign adm_turn = (closed_count_q == WAIT_W'(ADMIT_WAIT - 1)) && (wb_pending <= 1);
  assign adm_ready_d = !adm_ready_q && (wb_pending == 0 || adm_turn);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adm_ready_q <= 1'b0;
      closed_count_q <= '0;
    end else begin
      adm_ready_q <= adm_ready_d;
      if (adm_ready_q) begin
        closed_count_q <= '0;
      end else if (closed_count_q != WAIT_W'(ADMIT_WAIT - 1)) begin
        closed_count_q <= closed_count_q + 1'b1;
      end
    end
  end

  assign wdb.adm_ready = adm_ready_q;

  // Give egress the RAM first, then the parked line, admission and write-back
  always_comb begin
    ram_ce = wdb.egr_valid || skid_valid_q || adm_fire || (wb_valid_q != '0);
    ram_we = !wdb.egr_valid;
    if (wdb.egr_valid) begin
      ram_addr = wdb.egr_idx;
    end else if (skid_valid_q) begin
      ram_addr = skid_idx_q;
    end else if (adm_fire) begin
      ram_addr = wdb.adm_idx;
    end else begin
      ram_addr = wb_idx_q[wb_head];
    end
    if (skid_valid_q) begin
      ram_wdata = skid_data_q;
    end else if (adm_fire) begin
      ram_wdata = wdb.adm_data;
    end else begin
      ram_wdata = wb_data_q[wb_head];
    end
  end

  mdc_ram_1p #(
      .DEPTH(QDEPTH),
      .WIDTH(LINE_W)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Store the byte mask at admission
  mdc_ram_1r1w #(
      .DEPTH(QDEPTH),
      .WIDTH(LINE_MASK_W)
  ) u_mask_ram (
      .clk       (clk),
      .write_en  (adm_fire),
      .write_addr(wdb.adm_idx),
      .write_data(wdb.adm_mask),
      .read_en   (wdb.egr_valid),
      .read_addr (wdb.egr_idx),
      .read_data (mask_rdata)
  );

  // Mark a written-back line as fully masked
  // A write-back needs no stored mask, so the mask RAM keeps one write port.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_mask_q <= '0;
    end else begin
      if (adm_fire) begin
        full_mask_q[wdb.adm_idx] <= 1'b0;
      end
      if (wdb.wb_valid) begin
        full_mask_q[wdb.wb_idx] <= 1'b1;
      end
    end
  end

  // Store merge lines
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_poison_q <= '0;
    end else if (wdb.mrg_valid) begin
      merge_poison_q[wdb.mrg_idx] <= wdb.mrg_poison;
    end
  end

  always_ff @(posedge clk) begin
    if (wdb.mrg_valid) begin
      merge_data_q[wdb.mrg_idx] <= wdb.mrg_data;
    end
  end

  // Find a stored write-back of the egress entry, the newer one if both match
  // The admission skid is never valid in an egress cycle, so only the store is
  // forwarded. Neither slot is written over in the egress cycle, because no
  // line drains then and an arriving line takes a free slot.
  always_comb begin
    for (int slot = 0; slot < WB_SLOTS; slot++) begin
      wb_match[slot] = wb_valid_q[slot] && wb_idx_q[slot] == wdb.egr_idx;
    end
  end

  // Stage one of egress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_forward_wb_q <= 1'b0;
      read_forward_slot_q <= '0;
      read_merge_q <= 1'b0;
      read_merge_idx_q <= '0;
      read_full_mask_q <= 1'b0;
    end else begin
      read_valid_q <= wdb.egr_valid;
      read_forward_wb_q <= wdb.egr_valid && (wb_match != '0);
      if (wb_match == '1) begin
        read_forward_slot_q <= !wb_older_q;
      end else begin
        read_forward_slot_q <= WB_SLOT_W'(wb_match[1]);
      end
      read_merge_q <= wdb.egr_valid && wdb.egr_merge;
      read_merge_idx_q <= wdb.egr_merge_idx;
      read_full_mask_q <= full_mask_q[wdb.egr_idx];
    end
  end

  assign read_mask = read_full_mask_q ? '1 : mask_rdata;

  // Merge old bytes under the mask
  always_comb begin
    if (read_forward_wb_q) begin
      buffer_line = wb_data_q[read_forward_slot_q];
    end else begin
      buffer_line = ram_rdata;
    end
    merge_line = merge_data_q[read_merge_idx_q];
    for (int byte_index = 0; byte_index < LINE_MASK_W; byte_index++) begin
      merged_line[BYTE_W*byte_index+:BYTE_W] =
          (!read_merge_q || read_mask[byte_index]) ? buffer_line[BYTE_W*byte_index+:BYTE_W]
                                                   : merge_line[BYTE_W*byte_index+:BYTE_W];
    end
  end

  // Stage two of egress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rvalid_q <= 1'b0;
      poison_q <= 1'b0;
    end else begin
      rvalid_q <= read_valid_q;
      poison_q <= read_valid_q && read_merge_q && merge_poison_q[read_merge_idx_q];
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      rdata_q <= merged_line;
    end
  end

  assign wdb.egr_rvalid = rvalid_q;
  assign wdb.egr_rdata  = rdata_q;
  assign wdb.egr_poison = poison_q;

endmodule
