// Transaction queue checks in the simulator

module mdc_txq_check
  import mdc_pkg::*;
#(
    parameter int LINE_KEY_W = RANK_W + BG_W + BANK_W + ROW_W + COL_W
) (
    input logic clk,
    input logic rst_n,
    input logic grant,
    input logic free_valid,
    input logic [QIDX_W-1:0] free_idx,
    input logic adm_valid,
    input logic [QIDX_W-1:0] adm_idx,
    input line_kind_e adm_kind,
    input logic [LINE_KEY_W-1:0] adm_key,
    input logic col_valid,
    input logic [QIDX_W-1:0] col_idx,
    input tag_kind_e col_kind,
    input logic [MERGE_IDX_W-1:0] col_merge_idx,
    input logic [QDEPTH-1:0] col_read,
    input logic [QDEPTH-1:0] col_write,
    input logic [QDEPTH-1:0] hazard_clear,
    input logic [QDEPTH-1:0] starved,
    input tag_kind_e [QDEPTH-1:0] tag_kind,
    input logic merge_free_next,
    input logic [MERGE_IDX_W-1:0] merge_free_idx,
    input logic dec_valid,
    input logic [QIDX_W-1:0] dec_idx,
    input line_action_e dec_action,
    input logic ack_valid,
    input logic [QIDX_W-1:0] ack_idx,
    input logic out_valid,
    input logic [QIDX_W-1:0] out_idx
);

  logic [7:0] lfsr_q;
  logic [LINE_KEY_W-1:0] watch_key_q;
  logic [LINE_KEY_W-1:0] watch_key;
  logic watch_free;

  // Pick the watched line from admissions chosen by an LFSR
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr_q <= 8'h5a;
    end else if (adm_valid) begin
      lfsr_q <= {lfsr_q[6:0], lfsr_q[7] ^ lfsr_q[5] ^ lfsr_q[4] ^ lfsr_q[3]};
    end
  end

  assign watch_key = (adm_valid && lfsr_q[0] && watch_free) ? adm_key : watch_key_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_key_q <= '0;
    end else begin
      watch_key_q <= watch_key;
    end
  end

  mdc_txq_props #(
      .LINE_KEY_W(LINE_KEY_W)
  ) u_props (
      .clk(clk),
      .rst_n(rst_n),
      .watch_key(watch_key),
      .grant(grant),
      .free_valid(free_valid),
      .free_idx(free_idx),
      .adm_valid(adm_valid),
      .adm_idx(adm_idx),
      .adm_kind(adm_kind),
      .adm_key(adm_key),
      .col_valid(col_valid),
      .col_idx(col_idx),
      .col_kind(col_kind),
      .col_merge_idx(col_merge_idx),
      .col_read(col_read),
      .col_write(col_write),
      .hazard_clear(hazard_clear),
      .starved(starved),
      .tag_kind(tag_kind),
      .merge_free_next(merge_free_next),
      .merge_free_idx(merge_free_idx),
      .dec_valid(dec_valid),
      .dec_idx(dec_idx),
      .dec_action(dec_action),
      .ack_valid(ack_valid),
      .ack_idx(ack_idx),
      .out_valid(out_valid),
      .out_idx(out_idx),
      .watch_free(watch_free)
  );

endmodule

bind mdc_txq mdc_txq_check u_txq_check (
    .clk(clk),
    .rst_n(rst_n),
    .grant(admit.grant),
    .free_valid(admit.free_valid),
    .free_idx(admit.free_idx),
    .adm_valid(admit.valid),
    .adm_idx(admit.qidx),
    .adm_kind(admit.line.kind),
    .adm_key({
      admit.line.loc.rank,
      admit.line.loc.bg,
      admit.line.loc.bank,
      admit.line.loc.row,
      admit.line.loc.col
    }),
    .col_valid(issue.col_valid),
    .col_idx(issue.col_tag.qidx),
    .col_kind(issue.col_tag.kind),
    .col_merge_idx(issue.col_tag.merge_idx),
    .col_read(sched.col_read),
    .col_write(sched.col_write),
    .hazard_clear(sched.hazard_clear),
    .starved(sched.starved),
    .tag_kind(sched.tag_kind),
    .merge_free_next(sched.merge_free_next),
    .merge_free_idx(sched.merge_free_idx),
    .dec_valid(dpath.dec_valid),
    .dec_idx(dpath.dec_tag.qidx),
    .dec_action(dpath.dec_action),
    .ack_valid(wr_ack_valid),
    .ack_idx(wr_ack_qidx),
    .out_valid(dpath.wr_out_valid),
    .out_idx(dpath.wr_out_qidx)
);
