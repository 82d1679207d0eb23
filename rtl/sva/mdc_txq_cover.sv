// Same-line cover points of the transaction queue

module mdc_txq_cover
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [QDEPTH-1:0] col_read,
    input logic [QDEPTH-1:0] col_write,
    input logic [QDEPTH-1:0] rmw_read,
    input logic [QDEPTH-1:0] hazard_clear,
    input logic [QDEPTH-1:0][QDEPTH-1:0] older,
    input logic [QDEPTH-1:0][RANK_W-1:0] rank,
    input logic [QDEPTH-1:0][BG_W-1:0] bg,
    input logic [QDEPTH-1:0][BANK_W-1:0] bank,
    input logic [QDEPTH-1:0][ROW_W-1:0] row,
    input logic [QDEPTH-1:0][COL_W-1:0] col,
    input logic dec_valid,
    input logic [QIDX_W-1:0] dec_qidx,
    input line_action_e dec_action,
    input logic issue_col_valid,
    input cmd_kind_e issue_col_kind,
    input logic [QIDX_W-1:0] issue_col_qidx
);

  logic [QDEPTH-1:0] write_back_q;
  logic read_behind_write;
  logic write_behind_write_back;

  function automatic logic same_line(input int first, input int second);
    return rank[first] == rank[second] && bg[first] == bg[second] && bank[first] == bank[second]
        && row[first] == row[second] && col[first] == col[second];
  endfunction

  // Track entries turned into write-backs until their write issues
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_back_q <= '0;
    end else begin
      if (issue_col_valid && issue_col_kind == CMD_WR) begin
        write_back_q[issue_col_qidx] <= 1'b0;
      end
      if (dec_valid && dec_action == ACTION_WRITE_BACK) begin
        write_back_q[dec_qidx] <= 1'b1;
      end
    end
  end

  // Find a read held by an older write to its line
  always_comb begin
    read_behind_write = 1'b0;
    for (int reader = 0; reader < QDEPTH; reader++) begin
      if (col_read[reader] && !rmw_read[reader] && !hazard_clear[reader]) begin
        for (int writer = 0; writer < QDEPTH; writer++) begin
          if (col_write[writer] && older[writer][reader] && same_line(writer, reader)) begin
            read_behind_write = 1'b1;
          end
        end
      end
    end
  end

  // Find a new write queued behind a write-back of its line
  always_comb begin
    write_behind_write_back = 1'b0;
    for (int back = 0; back < QDEPTH; back++) begin
      if (write_back_q[back]) begin
        for (int writer = 0; writer < QDEPTH; writer++) begin
          if (writer != back && (col_write[writer] || rmw_read[writer]) && older[back][writer]
              && same_line(back, writer)) begin
            write_behind_write_back = 1'b1;
          end
        end
      end
    end
  end

  c_read_behind_write :
  cover property (@(posedge clk) disable iff (!rst_n) read_behind_write);

  c_write_back_collision :
  cover property (@(posedge clk) disable iff (!rst_n) write_behind_write_back);

endmodule

bind mdc_txq mdc_txq_cover u_txq_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .col_read       (sched.col_read),
    .col_write      (sched.col_write),
    .rmw_read       (sched.rmw_read),
    .hazard_clear   (sched.hazard_clear),
    .older          (sched.older),
    .rank           (sched.rank),
    .bg             (sched.bg),
    .bank           (sched.bank),
    .row            (sched.row),
    .col            (sched.col),
    .dec_valid      (dpath.dec_valid),
    .dec_qidx       (dpath.dec_tag.qidx),
    .dec_action     (dpath.dec_action),
    .issue_col_valid(issue.col_valid),
    .issue_col_kind (issue.col_cmd.kind),
    .issue_col_qidx (issue.col_tag.qidx)
);
