// Starved request checker unit harness

module tb_starved_sva
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic checks_on,
    input logic [15:0] age_cap,
    input logic freeze,
    input logic adm_valid,
    input logic [QIDX_W-1:0] adm_idx,
    input logic [1:0] adm_kind,
    input logic [RANK_W-1:0] adm_rank,
    input logic [BG_W-1:0] adm_bg,
    input logic [BANK_W-1:0] adm_bank,
    input logic [ROW_W-1:0] adm_row,
    input logic [COL_W-1:0] adm_col,
    input logic adm_first_class,
    input logic col_valid,
    input logic [QIDX_W-1:0] col_idx,
    input logic [3:0] col_kind,
    input logic [RANK_W-1:0] col_rank,
    input logic [BG_W-1:0] col_bg,
    input logic [BANK_W-1:0] col_bank,
    input logic [DFI_COL_W-1:0] col_col,
    input logic col_ap,
    input logic row_valid,
    input logic [3:0] row_kind,
    input logic [RANK_W-1:0] row_rank,
    input logic [BG_W-1:0] row_bg,
    input logic [BANK_W-1:0] row_bank,
    input logic [ROW_W-1:0] row_row,
    input logic merge_free_next,
    input logic dec_valid,
    input logic [QIDX_W-1:0] dec_idx,
    input logic [1:0] dec_action_code,
    input logic ack_valid,
    input logic [QIDX_W-1:0] ack_idx,
    input logic out_valid,
    input logic [QIDX_W-1:0] out_idx,
    output logic [1:0] fault,
    output logic [QIDX_W-1:0] fault_idx,
    output logic [QDEPTH-1:0] starved,
    output logic [NUM_BANKS_TOTAL-1:0] bank_open
);

  line_req_t adm_line;
  dfi_cmd_t col_cmd;
  dfi_cmd_t row_cmd;
  line_action_e dec_action;

  assign dec_action = line_action_e'(dec_action_code);

  // Build the admitted line
  always_comb begin
    adm_line = '0;
    adm_line.kind = line_kind_e'(adm_kind);
    adm_line.loc.rank = adm_rank;
    adm_line.loc.bg = adm_bg;
    adm_line.loc.bank = adm_bank;
    adm_line.loc.row = adm_row;
    adm_line.loc.col = adm_col;
    adm_line.starved = adm_first_class;
  end

  // Drive the column slot
  always_comb begin
    col_cmd = '0;
    col_cmd.kind = cmd_kind_e'(col_kind);
    col_cmd.rank = col_rank;
    col_cmd.bg = col_bg;
    col_cmd.bank = col_bank;
    col_cmd.col = col_col;
    col_cmd.ap = col_ap;
  end

  // Drive the row slot
  always_comb begin
    row_cmd = '0;
    row_cmd.kind = cmd_kind_e'(row_kind);
    row_cmd.rank = row_rank;
    row_cmd.bg = row_bg;
    row_cmd.bank = row_bank;
    row_cmd.row = row_row;
  end

  // Connect the ports by wildcard, so that the bench also builds against the checker before
  // its freeze input
  mdc_sched_starved_sva u_checker (.*);

  // Show the checker's verdict register, which its three assertions test
  assign fault = u_checker.fault_q;
  assign fault_idx = u_checker.fault_idx_q;
  assign starved = u_checker.starved;
  assign bank_open = u_checker.open_q;

  // Silence the checker's assertions while a case breaks a rule on purpose
  always @(checks_on) begin
    if (checks_on) $asserton(0, u_checker);
    else $assertoff(0, u_checker);
  end

endmodule
