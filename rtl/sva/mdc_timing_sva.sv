// Issue-point timing checker

module mdc_timing_sva
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic freeze,
    input timing_cyc_t tcyc,
    input logic col_valid,
    input dfi_cmd_t col_cmd,
    input logic row_valid,
    input dfi_cmd_t row_cmd
);

  localparam int STAMP_W = 32;
  localparam int FAW_ACTS = 4;

  typedef logic [STAMP_W-1:0] stamp_t;

  typedef enum int {
    RULE_ACT_TO_ACT_BANK,
    RULE_PRE_TO_ACT,
    RULE_ACT_TO_PRE,
    RULE_ACT_TO_COL,
    RULE_RD_TO_PRE,
    RULE_WR_TO_PRE,
    RULE_RDA_TO_ACT,
    RULE_WRA_TO_ACT,
    RULE_ACT_TO_ACT_L,
    RULE_RD_TO_RD_L,
    RULE_WR_TO_WR_L,
    RULE_WR_TO_RD_L,
    RULE_ACT_TO_ACT_S,
    RULE_FAW,
    RULE_RD_TO_RD_S,
    RULE_WR_TO_WR_S,
    RULE_WR_TO_RD_S,
    RULE_REFAB_TO_ANY,
    RULE_REFSB_TO_ACT,
    RULE_RFMAB_TO_ANY,
    RULE_RFMSB_TO_ACT,
    RULE_MRW_TO_ANY,
    RULE_PD_EXIT,
    RULE_SR_EXIT,
    RULE_PD_MIN,
    RULE_SR_MIN,
    RULE_REF_AFTER_PRE,
    RULE_REF_AFTER_RDA,
    RULE_REF_AFTER_WRA,
    RULE_PD_AFTER_RD,
    RULE_PD_AFTER_WR,
    RULE_RD_TO_WR,
    RULE_RD_TO_RD_RANK,
    RULE_WR_TO_WR_RANK,
    RULE_WR_TO_RD_RANK,
    RULE_SB_AFTER_PRE,
    RULE_SB_AFTER_RDA,
    RULE_SB_AFTER_WRA,
    RULE_REFSB_TO_SB,
    RULE_RFMSB_TO_SB,
    RULE_SB_TO_OTHER,
    RULE_REF_AFTER_REFSB,
    RULE_REF_AFTER_RFMSB,
    NUM_RULES
  } rule_e;

  // Cycle stamps of the last commands, in unfrozen cycles
  typedef struct packed {
    stamp_t [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] act;
    stamp_t [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] pre;
    stamp_t [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] rd;
    stamp_t [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] wr;
    stamp_t [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] rda;
    stamp_t [NUM_RANKS-1:0][BANKS_PER_RANK-1:0] wra;
    stamp_t [NUM_RANKS-1:0][NUM_BANK-1:0] refsb;
    stamp_t [NUM_RANKS-1:0][NUM_BANK-1:0] rfmsb;
    stamp_t [NUM_RANKS-1:0][NUM_BG-1:0] bg_act;
    stamp_t [NUM_RANKS-1:0][NUM_BG-1:0] bg_rd;
    stamp_t [NUM_RANKS-1:0][NUM_BG-1:0] bg_wr;
    stamp_t [NUM_RANKS-1:0][FAW_ACTS-1:0] act_window;
    stamp_t [NUM_RANKS-1:0] rank_act;
    stamp_t [NUM_RANKS-1:0] rank_rd;
    stamp_t [NUM_RANKS-1:0] rank_wr;
    stamp_t [NUM_RANKS-1:0] refab;
    stamp_t [NUM_RANKS-1:0] rfmab;
    stamp_t [NUM_RANKS-1:0] mrw;
    stamp_t [NUM_RANKS-1:0] pdx;
    stamp_t [NUM_RANKS-1:0] srx;
    stamp_t [NUM_RANKS-1:0] pde;
    stamp_t [NUM_RANKS-1:0] sre;
  } history_t;

  // Start the clock past every rule so that an empty stamp never blocks
  localparam stamp_t START = stamp_t'(1) << TCYC_W;

  // A testbench that issues illegal commands on purpose sets this to compare
  // rule_fail with its own model instead of stopping on the first fault.
  bit checks_off;
  initial checks_off = 1'b0;

  stamp_t now_q;
  history_t history_q;
  history_t history_d;
  history_t view_col;
  history_t view_row;
  logic [NUM_RULES-1:0] rule_fail;

  function automatic logic early(stamp_t last, stamp_t now, logic [TCYC_W-1:0] cycles);
    return (now - last) < stamp_t'(cycles);
  endfunction

  // The functions read only some fields of the command and the rules.
  /* verilator lint_off UNUSEDSIGNAL */

  // Stamp one command into the history
  function automatic history_t record(history_t old, logic valid, dfi_cmd_t cmd, stamp_t now);
    history_t h;
    int r;
    int bank;
    h = old;
    r = int'(cmd.rank);
    bank = int'(cmd.bg) * NUM_BANK + int'(cmd.bank);
    if (valid) begin
      unique case (cmd.kind)
        CMD_ACT: begin
          h.act[r][bank] = now;
          h.bg_act[r][cmd.bg] = now;
          h.rank_act[r] = now;
          h.act_window[r] = {old.act_window[r][FAW_ACTS-2:0], now};
        end
        CMD_RD: begin
          h.rd[r][bank] = now;
          h.bg_rd[r][cmd.bg] = now;
          h.rank_rd[r] = now;
          if (cmd.ap) h.rda[r][bank] = now;
        end
        CMD_WR: begin
          h.wr[r][bank] = now;
          h.bg_wr[r][cmd.bg] = now;
          h.rank_wr[r] = now;
          if (cmd.ap) h.wra[r][bank] = now;
        end
        CMD_PRE:   h.pre[r][bank] = now;
        CMD_PRESB: begin
          for (int g = 0; g < NUM_BG; g++) begin
            h.pre[r][g*NUM_BANK+int'(cmd.bank)] = now;
          end
        end
        CMD_PREAB: begin
          for (int i = 0; i < BANKS_PER_RANK; i++) begin
            h.pre[r][i] = now;
          end
        end
        CMD_REFAB: h.refab[r] = now;
        CMD_REFSB: h.refsb[r][cmd.bank] = now;
        CMD_RFMAB: h.rfmab[r] = now;
        CMD_RFMSB: h.rfmsb[r][cmd.bank] = now;
        CMD_MRW:   h.mrw[r] = now;
        CMD_PDE:   h.pde[r] = now;
        CMD_PDX:   h.pdx[r] = now;
        CMD_SRE:   h.sre[r] = now;
        CMD_SRX:   h.srx[r] = now;
        default:   ;
      endcase
    end
    return h;
  endfunction

  // Check one command against the history
  function automatic logic [NUM_RULES-1:0] check(history_t h, logic valid, dfi_cmd_t cmd,
                                                 stamp_t now, timing_cyc_t t);
    logic [NUM_RULES-1:0] fail;
    int r;
    int other;
    int bank;
    fail = '0;
    r = int'(cmd.rank);
    other = NUM_RANKS - 1 - r;
    bank = int'(cmd.bg) * NUM_BANK + int'(cmd.bank);
    if (valid) begin
      // Rank rules that hold for any command
      fail[RULE_REFAB_TO_ANY] = early(h.refab[r], now, t.refab_to_any);
      fail[RULE_RFMAB_TO_ANY] = early(h.rfmab[r], now, t.rfmab_to_any);
      fail[RULE_MRW_TO_ANY] = early(h.mrw[r], now, t.mrw_to_any);
      fail[RULE_PD_EXIT] = early(h.pdx[r], now, t.pd_exit);
      fail[RULE_SR_EXIT] = early(h.srx[r], now, t.sr_exit);

      unique case (cmd.kind)
        CMD_ACT: begin
          fail[RULE_ACT_TO_ACT_BANK] = early(h.act[r][bank], now, t.act_to_act_bank);
          fail[RULE_PRE_TO_ACT] = early(h.pre[r][bank], now, t.pre_to_act);
          fail[RULE_RDA_TO_ACT] = early(h.rda[r][bank], now, t.rda_to_act);
          fail[RULE_WRA_TO_ACT] = early(h.wra[r][bank], now, t.wra_to_act);
          fail[RULE_REFSB_TO_ACT] = early(h.refsb[r][cmd.bank], now, t.refsb_to_any);
          fail[RULE_RFMSB_TO_ACT] = early(h.rfmsb[r][cmd.bank], now, t.rfmsb_to_any);
          fail[RULE_ACT_TO_ACT_L] = early(h.bg_act[r][cmd.bg], now, t.act_to_act_l);
          fail[RULE_ACT_TO_ACT_S] = early(h.rank_act[r], now, t.act_to_act_s);
          fail[RULE_FAW] = early(h.act_window[r][FAW_ACTS-1], now, t.faw);
          for (int i = 0; i < NUM_BANK; i++) begin
            if (i != int'(cmd.bank)) begin
              fail[RULE_SB_TO_OTHER] |= early(h.refsb[r][i], now, t.refsb_to_other)
                  || early(h.rfmsb[r][i], now, t.refsb_to_other);
            end
          end
        end
        CMD_RD: begin
          fail[RULE_ACT_TO_COL] = early(h.act[r][bank], now, t.act_to_col);
          fail[RULE_RD_TO_RD_L] = early(h.bg_rd[r][cmd.bg], now, t.rd_to_rd_l);
          fail[RULE_WR_TO_RD_L] = early(h.bg_wr[r][cmd.bg], now, t.wr_to_rd_l);
          fail[RULE_RD_TO_RD_S] = early(h.rank_rd[r], now, t.rd_to_rd_s);
          fail[RULE_WR_TO_RD_S] = early(h.rank_wr[r], now, t.wr_to_rd_s);
          fail[RULE_RD_TO_RD_RANK] = early(h.rank_rd[other], now, t.rd_to_rd_rank);
          fail[RULE_WR_TO_RD_RANK] = early(h.rank_wr[other], now, t.wr_to_rd_rank);
        end
        CMD_WR: begin
          fail[RULE_ACT_TO_COL] = early(h.act[r][bank], now, t.act_to_col);
          fail[RULE_WR_TO_WR_L] = early(h.bg_wr[r][cmd.bg], now, t.wr_to_wr_l);
          fail[RULE_WR_TO_WR_S] = early(h.rank_wr[r], now, t.wr_to_wr_s);
          fail[RULE_WR_TO_WR_RANK] = early(h.rank_wr[other], now, t.wr_to_wr_rank);
          fail[RULE_RD_TO_WR] = early(h.rank_rd[r], now, t.rd_to_wr) ||
              early(h.rank_rd[other], now, t.rd_to_wr);
        end
        CMD_PRE, CMD_PRESB, CMD_PREAB: begin
          for (int i = 0; i < BANKS_PER_RANK; i++) begin
            if ((cmd.kind == CMD_PREAB) || (i == bank)
                || ((cmd.kind == CMD_PRESB) && (i % NUM_BANK == int'(cmd.bank)))) begin
              fail[RULE_ACT_TO_PRE] |= early(h.act[r][i], now, t.act_to_pre);
              fail[RULE_RD_TO_PRE] |= early(h.rd[r][i], now, t.rd_to_pre);
              fail[RULE_WR_TO_PRE] |= early(h.wr[r][i], now, t.wr_to_pre);
            end
          end
        end
        CMD_REFAB, CMD_RFMAB: begin
          for (int i = 0; i < BANKS_PER_RANK; i++) begin
            fail[RULE_REF_AFTER_PRE] |= early(h.pre[r][i], now, t.pre_to_act);
            fail[RULE_REF_AFTER_RDA] |= early(h.rda[r][i], now, t.rda_to_act);
            fail[RULE_REF_AFTER_WRA] |= early(h.wra[r][i], now, t.wra_to_act);
          end
          for (int i = 0; i < NUM_BANK; i++) begin
            fail[RULE_REF_AFTER_REFSB] |= early(h.refsb[r][i], now, t.refsb_to_any);
            fail[RULE_REF_AFTER_RFMSB] |= early(h.rfmsb[r][i], now, t.rfmsb_to_any);
          end
        end
        CMD_REFSB, CMD_RFMSB: begin
          for (int g = 0; g < NUM_BG; g++) begin
            fail[RULE_SB_AFTER_PRE] |= early(h.pre[r][g*NUM_BANK+int'(cmd.bank)], now, t.pre_to_act);
            fail[RULE_SB_AFTER_RDA] |= early(h.rda[r][g*NUM_BANK+int'(cmd.bank)], now, t.rda_to_act);
            fail[RULE_SB_AFTER_WRA] |= early(h.wra[r][g*NUM_BANK+int'(cmd.bank)], now, t.wra_to_act);
          end
          fail[RULE_REFSB_TO_SB] = early(h.refsb[r][cmd.bank], now, t.refsb_to_any);
          fail[RULE_RFMSB_TO_SB] = early(h.rfmsb[r][cmd.bank], now, t.rfmsb_to_any);
          for (int i = 0; i < NUM_BANK; i++) begin
            if (i != int'(cmd.bank)) begin
              fail[RULE_SB_TO_OTHER] |= early(h.refsb[r][i], now, t.refsb_to_other)
                  || early(h.rfmsb[r][i], now, t.refsb_to_other);
            end
          end
        end
        CMD_PDE, CMD_SRE: begin
          fail[RULE_PD_AFTER_RD] = early(h.rank_rd[r], now, t.rd_to_pre);
          fail[RULE_PD_AFTER_WR] = early(h.rank_wr[r], now, t.wr_to_pre);
        end
        CMD_PDX: fail[RULE_PD_MIN] = early(h.pde[r], now, t.pd_min);
        CMD_SRX: fail[RULE_SR_MIN] = early(h.sre[r], now, t.sr_min);
        default: ;
      endcase

      // Power entry and mode-register writes follow the rules of a refresh
      if (cmd.kind inside {CMD_PDE, CMD_SRE, CMD_MRW}) begin
        for (int i = 0; i < BANKS_PER_RANK; i++) begin
          fail[RULE_REF_AFTER_PRE] |= early(h.pre[r][i], now, t.pre_to_act);
          fail[RULE_REF_AFTER_RDA] |= early(h.rda[r][i], now, t.rda_to_act);
          fail[RULE_REF_AFTER_WRA] |= early(h.wra[r][i], now, t.wra_to_act);
        end
        for (int i = 0; i < NUM_BANK; i++) begin
          fail[RULE_REF_AFTER_REFSB] |= early(h.refsb[r][i], now, t.refsb_to_any);
          fail[RULE_REF_AFTER_RFMSB] |= early(h.rfmsb[r][i], now, t.rfmsb_to_any);
        end
      end
    end
    return fail;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Check each command against the other command of its cycle too
  always_comb begin
    view_col = record(history_q, row_valid, row_cmd, now_q);
    view_row = record(history_q, col_valid, col_cmd, now_q);
    history_d = record(view_row, row_valid, row_cmd, now_q);
    rule_fail = check(view_col, col_valid, col_cmd, now_q, tcyc) |
        check(view_row, row_valid, row_cmd, now_q, tcyc);
  end

  // Advance the clock only while not frozen
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q <= START;
      // The history is one wide vector and is cleared as a whole.
      /* verilator lint_off WIDTHCONCAT */
      history_q <= '0;
      /* verilator lint_on WIDTHCONCAT */
    end else begin
      history_q <= history_d;
      if (!freeze) now_q <= now_q + 1'b1;
    end
  end

  for (genvar i = 0; i < NUM_RULES; i++) begin : g_rule
    localparam rule_e Rule = rule_e'(i);
    a_rule :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || checks_off) !rule_fail[i])
    else $error("timing rule %s broken", Rule.name());
  end

  a_no_issue_frozen :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || checks_off)
      freeze |-> !col_valid && !row_valid)
  else $error("command issued while the timing engine is frozen");

  a_col_kind :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      col_valid |-> (col_cmd.kind == CMD_RD) || (col_cmd.kind == CMD_WR))
  else $error("column slot carries kind %0d", $sampled(col_cmd.kind));

  a_row_kind :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      row_valid |-> !(row_cmd.kind inside {CMD_NOP, CMD_RD, CMD_WR}))
  else $error("row slot carries kind %0d", $sampled(row_cmd.kind));

endmodule

bind mdc_timing mdc_timing_sva u_timing_sva (
    .clk(clk),
    .rst_n(rst_n),
    .freeze(freeze),
    .tcyc(tcyc),
    .col_valid(issue.col_valid),
    .col_cmd(issue.col_cmd),
    .row_valid(issue.row_valid),
    .row_cmd(issue.row_cmd)
);
