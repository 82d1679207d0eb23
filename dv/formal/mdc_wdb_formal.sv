// Write data buffer proof top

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
  assign wdb.adm_valid = adm_valid;
  assign wdb.adm_idx = adm_idx;
  assign wdb.adm_data = adm_data;
  assign wdb.adm_mask = adm_mask;
  assign wdb.egr_valid = egr_valid;
  assign wdb.egr_idx = egr_idx;
  assign wdb.egr_merge = egr_merge;
  assign wdb.egr_merge_idx = egr_merge_idx;
  assign wdb.mrg_valid = mrg_valid;
  assign wdb.mrg_idx = mrg_idx;
  assign wdb.mrg_data = mrg_data;
  assign wdb.mrg_poison = mrg_poison;
  assign wdb.wb_announce = wb_announce;
  assign wdb.wb_valid = wb_valid;
  assign wdb.wb_idx = wb_idx;
  assign wdb.wb_data = wb_data;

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

endmodule
