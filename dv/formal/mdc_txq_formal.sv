// Transaction queue proof top

module mdc_txq_formal
  import mdc_pkg::*;
#(
    parameter int EXPECT_QDEPTH = 4,
    parameter int USED_ENTRIES = 4,
    parameter bit NARROW_KEYS = 1'b0,
    parameter int LINE_KEY_W = RANK_W + BG_W + BANK_W + ROW_W + COL_W
) (
    input logic clk,
    input logic rst_n,
    input sched_cfg_t cfg,
    input logic [LINE_KEY_W-1:0] watch_key,

    // Admission stage
    input logic grant,
    input line_req_t grant_line,
    input logic wdb_ready,

    // Scheduler and data path
    input logic col_valid,
    input col_tag_t col_tag,
    input logic dec_valid,
    input logic [QIDX_W-1:0] dec_idx,
    input line_action_e dec_action,
    input logic ack_valid,
    input logic [QIDX_W-1:0] ack_idx,
    input logic out_valid,
    input logic [QIDX_W-1:0] out_idx
);

  // Refuse a package that was not cut down
  if (QDEPTH != EXPECT_QDEPTH) begin : g_size
    $error("queue depth is %0d, expected %0d", QDEPTH, EXPECT_QDEPTH);
  end

  mdc_wdb_if wdb ();
  mdc_issue_if issue ();
  mdc_dpath_if dpath ();
  mdc_qadmit_if admit ();
  mdc_qsched_if sched ();

  logic idle;
  logic [NUM_RANKS-1:0] rank_idle;
  dram_loc_t verdict_loc;
  logic [QIDX_W-1:0] free_idx_q;
  dram_loc_t loc;
  col_tag_t dec_tag;

  // Register the granted line as the admission stage does
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admit.valid <= 1'b0;
    end else begin
      admit.valid <= grant;
    end
  end

  always_ff @(posedge clk) begin
    if (grant) begin
      admit.line <= grant_line;
      admit.qidx <= admit.free_idx;
    end
  end

  assign admit.grant = grant;
  assign admit.wdata = '0;
  assign admit.wmask = '0;
  assign wdb.adm_ready = wdb_ready;

  // Drive the scheduler and data path
  assign issue.col_valid = col_valid;
  assign issue.col_tag = col_tag;
  assign issue.col_cmd = '0;
  assign issue.row_valid = 1'b0;
  assign issue.row_cmd = '0;
  assign dpath.dec_valid = dec_valid;
  always_comb begin
    dec_tag = '0;
    dec_tag.qidx = dec_idx;
  end

  assign dpath.dec_tag = dec_tag;
  assign dpath.dec_action = dec_action;
  assign dpath.wr_out_valid = out_valid;
  assign dpath.wr_out_qidx = out_idx;

  mdc_txq u_txq (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .wdb(wdb),
      .issue(issue),
      .dpath(dpath),
      .wr_ack_valid(ack_valid),
      .wr_ack_qidx(ack_idx),
      .idle(idle),
      .rank_idle(rank_idle),
      .verdict_loc(verdict_loc),
      .admit(admit),
      .sched(sched)
  );

  assign loc = admit.line.loc;

  mdc_txq_props u_props (
      .clk(clk),
      .rst_n(rst_n),
      .watch_key(watch_key),
      .grant(grant),
      .free_valid(admit.free_valid),
      .free_idx(admit.free_idx),
      .adm_valid(admit.valid),
      .adm_idx(admit.qidx),
      .adm_kind(admit.line.kind),
      .adm_key({loc.rank, loc.bg, loc.bank, loc.row, loc.col}),
      .col_valid(col_valid),
      .col_idx(col_tag.qidx),
      .col_kind(col_tag.kind),
      .col_merge_idx(col_tag.merge_idx),
      .col_read(sched.col_read),
      .col_write(sched.col_write),
      .hazard_clear(sched.hazard_clear),
      .starved(sched.starved),
      .tag_kind(sched.tag_kind),
      .merge_free_next(sched.merge_free_next),
      .merge_free_idx(sched.merge_free_idx),
      .dec_valid(dec_valid),
      .dec_idx(dec_idx),
      .dec_action(dec_action),
      .ack_valid(ack_valid),
      .ack_idx(ack_idx),
      .out_valid(out_valid),
      .out_idx(out_idx),
      .watch_free()
  );

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Hold the registers and the watched line
  always_ff @(posedge clk) begin
    if (started_q) begin
      assume (cfg == $past(cfg));
      assume (watch_key == $past(watch_key));
    end
  end

  // Leave the top entries unused when the task asks for fewer
  always_comb begin
    if (grant) begin
      assume (int'(admit.free_idx) < USED_ENTRIES);
    end
  end

  localparam logic [LINE_KEY_W-1:0] KEY_FREE_BITS = LINE_KEY_W'(1)
      | LINE_KEY_W'(1) << COL_W | LINE_KEY_W'(1) << (COL_W + ROW_W);

  // Let lines differ in one bit of bank, row and column only, which keeps
  // row hits, row misses and other banks in reach
  always_comb begin
    if (NARROW_KEYS) begin
      assume (grant_line.loc.rank == '0 && grant_line.loc.bg == '0);
      assume (grant_line.loc.bank[BANK_W-1:1] == '0);
      assume (grant_line.loc.row[ROW_W-1:1] == '0);
      assume (grant_line.loc.col[COL_W-1:1] == '0);
      assume ((watch_key & ~KEY_FREE_BITS) == '0);
    end
  end
`endif

endmodule
