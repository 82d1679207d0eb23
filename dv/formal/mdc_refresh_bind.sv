// Row-hammer checks in the simulator

module mdc_refresh_check
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic [RAA_W-1:0] raa_block,
    input logic [HAMMER_W-1:0] sub_cycles,
    input logic [HAMMER_W-1:0] limit,
    input logic row_valid,
    input cmd_kind_e row_kind,
    input logic [RANK_W-1:0] row_rank,
    input logic [BG_W-1:0] row_bg,
    input logic [BANK_W-1:0] row_bank,
    input logic [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] bank_blocked,
    input logic [NUM_RANKS-1:0][NUM_BG-1:0] group_blocked
);

  // Watch every bank, and the rate of each bank group at its bank 0
  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_rank
    for (genvar bg = 0; bg < NUM_BG; bg++) begin : g_bg
      for (genvar bank = 0; bank < NUM_BANK; bank++) begin : g_bank
        mdc_refresh_props #(
            .TRACK_ACTS(bank == 0 ? 64 : 1),
            .AGE_W(16)
        ) u_props (
            .clk(clk),
            .rst_n(rst_n),
            .watch_rank(RANK_W'(rank)),
            .watch_bg(BG_W'(bg)),
            .watch_bank(BANK_W'(bank)),
            .enable(enable),
            .raa_block(raa_block),
            .sub_cycles(bank == 0 ? sub_cycles : '0),
            .limit(limit),
            .row_valid(row_valid),
            .row_kind(row_kind),
            .row_rank(row_rank),
            .row_bg(row_bg),
            .row_bank(row_bank),
            .bank_blocked(bank_blocked[rank][bg*NUM_BANK+bank]),
            .group_blocked(group_blocked[rank][bg])
        );
      end
    end
  end

endmodule

bind mdc_refresh mdc_refresh_check u_refresh_check (
    .clk(clk),
    .rst_n(rst_n),
    .enable(cfg.enable),
    .raa_block(cfg.raa_block),
    .sub_cycles(cfg.hammer_sub_cycles),
    .limit(cfg.hammer_limit),
    .row_valid(issue.row_valid),
    .row_kind(issue.row_cmd.kind),
    .row_rank(issue.row_cmd.rank),
    .row_bg(issue.row_cmd.bg),
    .row_bank(issue.row_cmd.bank),
    .bank_blocked(req.bank_act_block),
    .group_blocked(req.bg_act_block)
);
