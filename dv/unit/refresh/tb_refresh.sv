// Refresh manager unit harness

module tb_refresh
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic started,
    input logic freeze,
    input logic refresh_enable,
    input logic same_bank,
    input logic [3:0] postpone_max,
    input logic [3:0] pullin_max,
    input logic [REFI_W-1:0] refi,
    input logic [RAA_W-1:0] raa_manage,
    input logic [RAA_W-1:0] raa_block,
    input logic [RAA_W-1:0] raa_decrement,
    input logic [HAMMER_W-1:0] hammer_sub_cycles,
    input logic [HAMMER_W-1:0] hammer_limit,
    input logic row_valid,
    input logic [3:0] row_kind,
    input logic [RANK_W-1:0] row_rank,
    input logic [BG_W-1:0] row_bg,
    input logic [BANK_W-1:0] row_bank,
    output logic [NUM_RANKS-1:0] ref_due,
    output logic [NUM_RANKS-1:0] ref_pullin,
    output logic [NUM_RANKS-1:0] ref_force,
    output logic [NUM_RANKS*NUM_BANK-1:0] sb_pullin,
    output logic [NUM_RANKS*NUM_BANK-1:0] sb_force,
    output logic [NUM_RANKS*BANKS_PER_RANK-1:0] rfm_req,
    output logic [NUM_RANKS*BANKS_PER_RANK-1:0] bank_act_block,
    output logic [NUM_RANKS*NUM_BG-1:0] bg_act_block,
    output logic [NUM_RANKS-1:0] rank_act_block,
    output logic [NUM_RANKS*NUM_BANK-1:0] index_act_block
);

  sched_cfg_t  cfg;
  timing_cyc_t tcyc;
  mdc_issue_if issue ();
  mdc_refresh_if req ();

  // Drive the configuration
  always_comb begin
    cfg = '0;
    cfg.enable = enable;
    cfg.two_ranks = 1'b1;
    cfg.refresh_enable = refresh_enable;
    cfg.refresh_same_bank = same_bank;
    cfg.ref_postpone_max = postpone_max;
    cfg.ref_pullin_max = pullin_max;
    cfg.raa_manage = raa_manage;
    cfg.raa_block = raa_block;
    cfg.raa_decrement = raa_decrement;
    cfg.hammer_sub_cycles = hammer_sub_cycles;
    cfg.hammer_limit = hammer_limit;
    tcyc = '0;
    tcyc.refi = refi;
  end

  // Drive the row slot
  always_comb begin
    issue.col_valid = 1'b0;
    issue.col_cmd = '0;
    issue.col_tag = '0;
    issue.row_valid = row_valid;
    issue.row_cmd = '0;
    issue.row_cmd.kind = cmd_kind_e'(row_kind);
    issue.row_cmd.rank = row_rank;
    issue.row_cmd.bg = row_bg;
    issue.row_cmd.bank = row_bank;
  end

  mdc_refresh u_refresh (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .tcyc (tcyc),
      .started(started),
      .freeze(freeze),
      .issue(issue.dst),
      .req  (req.manager)
  );

  assign ref_due = req.ref_due;
  assign ref_pullin = req.ref_pullin;
  assign ref_force = req.ref_force;
  assign sb_pullin = req.sb_pullin;
  assign sb_force = req.sb_force;
  assign rfm_req = req.rfm_req;
  assign bank_act_block = req.bank_act_block;
  assign bg_act_block = req.bg_act_block;
  assign rank_act_block = req.rank_act_block;
  assign index_act_block = req.index_act_block;

endmodule
