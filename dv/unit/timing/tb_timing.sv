// Timing engine unit harness

module tb_timing
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic freeze,
    input logic [$bits(timing_cyc_t)-1:0] tcyc_bits,
    input logic col_valid,
    input logic [3:0] col_kind,
    input logic [RANK_W-1:0] col_rank,
    input logic [BG_W-1:0] col_bg,
    input logic [BANK_W-1:0] col_bank,
    input logic col_ap,
    input logic row_valid,
    input logic [3:0] row_kind,
    input logic [RANK_W-1:0] row_rank,
    input logic [BG_W-1:0] row_bg,
    input logic [BANK_W-1:0] row_bank,
    output logic [NUM_RANKS*BANKS_PER_RANK-1:0] bank_act_ok,
    output logic [NUM_RANKS*BANKS_PER_RANK-1:0] bank_pre_ok,
    output logic [NUM_RANKS*BANKS_PER_RANK-1:0] bank_rd_ok,
    output logic [NUM_RANKS*BANKS_PER_RANK-1:0] bank_wr_ok,
    output logic [NUM_RANKS*NUM_BG-1:0] bg_act_ok,
    output logic [NUM_RANKS*NUM_BG-1:0] bg_rd_ok,
    output logic [NUM_RANKS*NUM_BG-1:0] bg_wr_ok,
    output logic [NUM_RANKS-1:0] rank_act_ok,
    output logic [NUM_RANKS-1:0] rank_rd_ok,
    output logic [NUM_RANKS-1:0] rank_wr_ok,
    output logic [NUM_RANKS-1:0] rank_ref_ok,
    output logic [NUM_RANKS-1:0] rank_mrw_ok,
    output logic [NUM_RANKS-1:0] rank_pd_ok,
    output logic [NUM_RANKS-1:0] rank_refsb_ok,
    output logic [NUM_RANKS-1:0] rank_act_spaced_ok
);

  timing_cyc_t tcyc;
  mdc_issue_if issue ();
  mdc_timing_if ok ();

  assign tcyc = timing_cyc_t'(tcyc_bits);

  // Drive the column slot
  always_comb begin
    issue.col_valid = col_valid;
    issue.col_cmd = '0;
    issue.col_cmd.kind = cmd_kind_e'(col_kind);
    issue.col_cmd.rank = col_rank;
    issue.col_cmd.bg = col_bg;
    issue.col_cmd.bank = col_bank;
    issue.col_cmd.ap = col_ap;
    issue.col_tag = '0;
  end

  // Drive the row slot
  always_comb begin
    issue.row_valid = row_valid;
    issue.row_cmd = '0;
    issue.row_cmd.kind = cmd_kind_e'(row_kind);
    issue.row_cmd.rank = row_rank;
    issue.row_cmd.bg = row_bg;
    issue.row_cmd.bank = row_bank;
  end

  mdc_timing u_timing (
      .clk(clk),
      .rst_n(rst_n),
      .tcyc(tcyc),
      .freeze(freeze),
      .issue(issue.dst),
      .ok(ok.engine)
  );

  // Flatten the readiness bits
  assign bank_act_ok = ok.bank_act_ok;
  assign bank_pre_ok = ok.bank_pre_ok;
  assign bank_rd_ok = ok.bank_rd_ok;
  assign bank_wr_ok = ok.bank_wr_ok;
  assign bg_act_ok = ok.bg_act_ok;
  assign bg_rd_ok = ok.bg_rd_ok;
  assign bg_wr_ok = ok.bg_wr_ok;
  assign rank_act_ok = ok.rank_act_ok;
  assign rank_rd_ok = ok.rank_rd_ok;
  assign rank_wr_ok = ok.rank_wr_ok;
  assign rank_ref_ok = ok.rank_ref_ok;
  assign rank_mrw_ok = ok.rank_mrw_ok;
  assign rank_pd_ok = ok.rank_pd_ok;
  assign rank_refsb_ok = ok.rank_refsb_ok;
  assign rank_act_spaced_ok = ok.rank_act_spaced_ok;

endmodule
