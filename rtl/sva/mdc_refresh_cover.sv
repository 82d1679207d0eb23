// Refresh and row-hammer cover points

module mdc_refresh_cover
  import mdc_pkg::*;
#(
    parameter int DEBT_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic signed [DEBT_W-1:0] debt[NUM_RANKS][NUM_BANK],
    input logic signed [DEBT_W-1:0] postpone_limit,
    input logic signed [DEBT_W-1:0] pullin_limit,
    input logic row_valid,
    input cmd_kind_e row_kind,
    input logic [RANK_W-1:0] row_rank,
    input logic [BANK_W-1:0] row_bank,
    input logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] rfm_req,
    input logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] bank_act_block,
    input logic [NUM_RANKS-1:0][NUM_BG-1:0] bg_act_block
);

  logic refab;
  logic refsb;
  logic [NUM_BANK-1:0] refab_zero;
  logic [NUM_BANK-1:0] refab_postponed;
  logic [NUM_BANK-1:0] refab_pulled_in;
  logic signed [DEBT_W-1:0] refsb_debt;

  // Pick the debt that each refresh pays off
  assign refab = row_valid && row_kind == CMD_REFAB;
  assign refsb = row_valid && row_kind == CMD_REFSB;
  assign refsb_debt = debt[row_rank][row_bank];

  always_comb begin
    for (int index = 0; index < NUM_BANK; index++) begin
      refab_zero[index] = debt[row_rank][index] == '0;
      refab_postponed[index] = debt[row_rank][index] == postpone_limit;
      refab_pulled_in[index] = debt[row_rank][index] == pullin_limit + DEBT_W'(1);
    end
  end

  // Refresh with nothing owed
  c_refab_debt_zero :
  cover property (@(posedge clk) disable iff (!rst_n) refab && refab_zero != '0);

  c_refsb_debt_zero :
  cover property (@(posedge clk) disable iff (!rst_n) refsb && refsb_debt == '0);

  // Refresh at the postponement limit
  c_refab_debt_postponed :
  cover property (@(posedge clk) disable iff (!rst_n)
      refab && postpone_limit > 0 && refab_postponed != '0);

  c_refsb_debt_postponed :
  cover property (@(posedge clk) disable iff (!rst_n)
      refsb && postpone_limit > 0 && refsb_debt == postpone_limit);

  // Refresh that brings the debt down to the pull-in limit
  c_refab_debt_pulled_in :
  cover property (@(posedge clk) disable iff (!rst_n)
      refab && pullin_limit < 0 && refab_pulled_in != '0);

  c_refsb_debt_pulled_in :
  cover property (@(posedge clk) disable iff (!rst_n)
      refsb && pullin_limit < 0 && refsb_debt == pullin_limit + DEBT_W'(1));

  // Hammer thresholds and the limiter
  c_rfm_threshold :
  cover property (@(posedge clk) disable iff (!rst_n) rfm_req != '0);

  c_block_threshold :
  cover property (@(posedge clk) disable iff (!rst_n) bank_act_block != '0);

  c_limiter_block :
  cover property (@(posedge clk) disable iff (!rst_n) bg_act_block != '0);

endmodule

bind mdc_refresh mdc_refresh_cover #(
    .DEBT_W(DEBT_W)
) u_refresh_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .debt          (debt_q),
    .postpone_limit(postpone_limit),
    .pullin_limit  (pullin_limit),
    .row_valid     (issue.row_valid),
    .row_kind      (issue.row_cmd.kind),
    .row_rank      (issue.row_cmd.rank),
    .row_bank      (issue.row_cmd.bank),
    .rfm_req       (req.rfm_req),
    .bank_act_block(req.bank_act_block),
    .bg_act_block  (req.bg_act_block)
);
