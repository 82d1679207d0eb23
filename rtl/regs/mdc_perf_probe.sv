// Performance events of one sub-channel

module mdc_perf_probe
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mdc_issue_if.dst issue,
    mdc_refresh_if.sched refresh,
    input logic [NUM_PHASES-1:0] wrdata_en,
    input logic [NUM_PHASES-1:0] rddata_en,
    input power_state_e [NUM_RANKS-1:0] rank_state,
    input logic replay_start,
    output subch_events_t events
);

  // Banks activated and not yet read or written
  logic [NUM_BANKS_TOTAL-1:0] fresh_q;
  logic last_valid_q;
  cmd_kind_e last_kind_q;
  logic [BANK_ID_W-1:0] col_bank;
  logic [BANK_ID_W-1:0] row_bank;
  logic col_any;
  logic row_act;
  logic [1:0] pd_count;
  logic [1:0] sr_count;

  assign col_bank = {issue.col_cmd.rank, issue.col_cmd.bg, issue.col_cmd.bank};
  assign row_bank = {issue.row_cmd.rank, issue.row_cmd.bg, issue.row_cmd.bank};
  assign col_any = issue.col_valid && (issue.col_cmd.kind == CMD_RD || issue.col_cmd.kind == CMD_WR);
  assign row_act = issue.row_valid && issue.row_cmd.kind == CMD_ACT;

  // Track the first column command after each activate
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS_TOTAL; b++) begin
        if (row_act && int'(row_bank) == b) begin
          fresh_q[b] <= 1'b1;
        end else if (col_any && int'(col_bank) == b) begin
          fresh_q[b] <= 1'b0;
        end
      end
    end
  end

  // Remember the direction of the last column command
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_kind_q  <= CMD_RD;
    end else if (col_any) begin
      last_valid_q <= 1'b1;
      last_kind_q  <= issue.col_cmd.kind;
    end
  end

  // Count the sleeping ranks
  always_comb begin
    pd_count = '0;
    sr_count = '0;
    for (int r = 0; r < NUM_RANKS; r++) begin
      pd_count = pd_count + 2'(rank_state[r] == POWER_DOWN);
      sr_count = sr_count + 2'(rank_state[r] == POWER_SELF_REFRESH);
    end
  end

  // Register the events of this cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      cmd_kind_e row_kind;
      row_kind = issue.row_valid ? issue.row_cmd.kind : CMD_NOP;
      events.rd <= col_any && issue.col_cmd.kind == CMD_RD;
      events.wr <= col_any && issue.col_cmd.kind == CMD_WR;
      events.row_miss <= col_any && fresh_q[col_bank];
      events.row_hit <= col_any && !fresh_q[col_bank];
      events.turn <= col_any && last_valid_q && issue.col_cmd.kind != last_kind_q;
      events.act <= row_kind == CMD_ACT;
      events.pre <= row_kind == CMD_PRE || row_kind == CMD_PRESB || row_kind == CMD_PREAB;
      events.refab <= row_kind == CMD_REFAB;
      events.refsb <= row_kind == CMD_REFSB;
      events.rfm <= row_kind == CMD_RFMAB || row_kind == CMD_RFMSB;
      events.mrw <= row_kind == CMD_MRW;
      events.limit <= refresh.bg_act_block != '0;
      events.replay <= replay_start;
      events.data_phases <= 3'($countones(wrdata_en | rddata_en));
      events.pd_ranks <= pd_count;
      events.sr_ranks <= sr_count;
    end
  end

endmodule
