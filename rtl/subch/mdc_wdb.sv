// Write data buffer

module mdc_wdb
  import mdc_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          mdc_wdb_if.buffer wdb
);

  localparam int BYTE_W = 8;
  // Admission skid
  logic adm_fire;
  logic skid_valid_q;
  logic [QIDX_W-1:0] skid_idx_q;
  logic [LINE_W-1:0] skid_data_q;
  logic skid_load;
  logic skid_drain;

  // Write-back skid
  logic wb_valid_q;
  logic [QIDX_W-1:0] wb_idx_q;
  logic [LINE_W-1:0] wb_data_q;
  logic wb_drain;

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
  // Admission is held off for one cycle after a line parks, so the parked line
  // is written in the next cycle. No egress comes then, because egress never
  // comes twice in a row, and no write-back, because a write-back is announced
  // a cycle ahead and that also holds admission off. A parked line would
  // otherwise wait for as long as egress and write-backs alternate.
  assign wdb.adm_ready = rst_n && !skid_load && !wb_valid_q && !wdb.wb_valid && !wdb.wb_announce;
  assign adm_fire = wdb.adm_valid;

  // Park an admission that meets an egress read or a parked line
  assign wb_drain = wb_valid_q && !wdb.egr_valid;
  assign skid_drain = skid_valid_q && !wdb.egr_valid && !wb_valid_q;
  assign skid_load = adm_fire && (wdb.egr_valid || skid_valid_q || wb_valid_q);

  // Park every write-back line until the RAM is free
  // Decoded lines come at least two cycles apart and egress never twice in a
  // row, so the skid has drained before the next line arrives.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_q <= 1'b0;
      wb_idx_q   <= '0;
    end else begin
      if (wdb.wb_valid) begin
        wb_valid_q <= 1'b1;
        wb_idx_q   <= wdb.wb_idx;
      end else if (wb_drain) begin
        wb_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wdb.wb_valid) begin
      wb_data_q <= wdb.wb_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
      skid_idx_q   <= '0;
    end else begin
      if (skid_load) begin
        skid_valid_q <= 1'b1;
        skid_idx_q   <= wdb.adm_idx;
      end else if (skid_drain) begin
        skid_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (skid_load) begin
      skid_data_q <= wdb.adm_data;
    end
  end

  // Give egress the RAM first, then write-back, the skid and admission
  always_comb begin
    ram_ce = wdb.egr_valid || wb_valid_q || skid_valid_q || adm_fire;
    ram_we = !wdb.egr_valid;
    if (wdb.egr_valid) begin
      ram_addr = wdb.egr_idx;
    end else if (wb_valid_q) begin
      ram_addr = wb_idx_q;
    end else if (skid_valid_q) begin
      ram_addr = skid_idx_q;
    end else begin
      ram_addr = wdb.adm_idx;
    end
    if (wb_valid_q) begin
      ram_wdata = wb_data_q;
    end else if (skid_valid_q) begin
      ram_wdata = skid_data_q;
    end else begin
      ram_wdata = wdb.adm_data;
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
    end else if (adm_fire) begin
      full_mask_q[wdb.adm_idx] <= 1'b0;
    end else if (wdb.wb_valid) begin
      full_mask_q[wdb.wb_idx] <= 1'b1;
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

  // Stage one of egress
  // The admission skid is never valid in an egress cycle, so only a parked
  // write-back is forwarded.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_forward_wb_q <= 1'b0;
      read_merge_q <= 1'b0;
      read_merge_idx_q <= '0;
      read_full_mask_q <= 1'b0;
    end else begin
      read_valid_q <= wdb.egr_valid;
      read_forward_wb_q <= wdb.egr_valid && wb_valid_q && (wb_idx_q == wdb.egr_idx);
      read_merge_q <= wdb.egr_valid && wdb.egr_merge;
      read_merge_idx_q <= wdb.egr_merge_idx;
      read_full_mask_q <= full_mask_q[wdb.egr_idx];
    end
  end

  assign read_mask = read_full_mask_q ? '1 : mask_rdata;

  // Merge old bytes under the mask
  always_comb begin
    if (read_forward_wb_q) begin
      buffer_line = wb_data_q;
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
