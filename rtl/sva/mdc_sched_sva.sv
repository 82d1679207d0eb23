// Scheduler issue checks

module mdc_sched_sva
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic parking,
    input logic freeze,
    input logic col_valid,
    // Only kinds, ranks and banks are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input dfi_cmd_t col_cmd,
    input col_tag_t col_tag,
    input logic row_valid,
    input dfi_cmd_t row_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic injected,
    input logic inject_offered,
    input logic withdraw,

    // Command register before the freeze gate, and its bank masks
    input logic col_loaded,
    input logic row_loaded,
    input logic [NUM_BANKS_TOTAL-1:0] col_banks,
    input logic [NUM_BANKS_TOTAL-1:0] row_act_banks,
    input logic [NUM_BANKS_TOTAL-1:0] row_pre_banks,
    input logic [QDEPTH-1:0] issued_pick,

    // Column and row picks, and the entry fields and masks that the decoded command masks rely on
    input logic col_pick_valid,
    input logic [QDEPTH-1:0] col_pick,
    input logic row_pick_valid,
    input logic [QDEPTH-1:0] row_pick,
    input logic [QDEPTH-1:0] queued,
    input logic [QDEPTH-1:0][RANK_W-1:0] entry_rank,
    input logic [QDEPTH-1:0][BG_W-1:0] entry_bg,
    input logic [QDEPTH-1:0][BANK_W-1:0] entry_bank,
    input logic [QDEPTH-1:0][NUM_BANKS_TOTAL-1:0] entry_bank_hot,
    input logic [QDEPTH-1:0][NUM_RANKS*NUM_BG-1:0] entry_group_hot,
    input logic [QDEPTH-1:0][NUM_RANKS-1:0] entry_rank_hot
);

  localparam int NUM_GROUPS = NUM_RANKS * NUM_BG;

  logic [BANK_ID_W-1:0] col_bank;
  logic [BANK_ID_W-1:0] row_bank;
  logic row_act;
  logic row_pre;
  logic row_all_bank;
  logic row_presb;
  logic row_maint;
  logic row_rank_maint;
  logic row_index_maint;
  logic [NUM_BANKS_TOTAL-1:0] open_q;

  assign col_bank = {col_cmd.rank, col_cmd.bg, col_cmd.bank};
  assign row_bank = {row_cmd.rank, row_cmd.bg, row_cmd.bank};
  assign row_act = row_valid && row_cmd.kind == CMD_ACT;
  assign row_pre = row_valid && row_cmd.kind == CMD_PRE;
  assign row_all_bank = row_valid && (row_cmd.kind == CMD_PREAB || row_cmd.kind == CMD_REFAB);
  assign row_presb = row_valid && row_cmd.kind == CMD_PRESB;
  assign row_maint = row_valid && (row_cmd.kind inside {CMD_PREAB, CMD_REFAB, CMD_RFMAB, CMD_PRESB,
      CMD_REFSB, CMD_RFMSB});
  assign row_rank_maint = row_valid && row_cmd.kind inside {CMD_PREAB, CMD_REFAB, CMD_RFMAB};
  assign row_index_maint = row_valid && row_cmd.kind inside {CMD_PRESB, CMD_REFSB, CMD_RFMSB};

  // Check command kinds
  assert property (@(posedge clk) disable iff (!rst_n)
      col_valid |-> (col_cmd.kind == CMD_RD || col_cmd.kind == CMD_WR)
      && ((col_cmd.kind == CMD_WR) == (col_tag.kind == TAG_WRITE)))
  else $error("column command of a wrong kind");

  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid |-> (row_cmd.kind == CMD_ACT || row_cmd.kind == CMD_PRE || row_maint
      || row_cmd.kind inside {CMD_MRW, CMD_PDE, CMD_PDX, CMD_SRE, CMD_SRX}))
  else $error("row command of a wrong kind");

  // Power and mode-register commands come only from the power unit
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && row_cmd.kind inside {CMD_MRW, CMD_PDE, CMD_PDX, CMD_SRE, CMD_SRX}
      |-> $past(injected))
  else $error("power or mode-register command not injected");

  // Withdraw a power command only when no other one arrives, because one is kept at a time
  assert property (@(posedge clk) disable iff (!rst_n) withdraw |-> !inject_offered)
  else $error("power command withdrawn while another arrived");

  // Show exactly the loaded commands outside the freeze and the withdrawal
  assert property (@(posedge clk) disable iff (!rst_n) col_valid == (col_loaded && !freeze))
  else $error("column valid differs from the loaded command outside the freeze");

  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid == (row_loaded && !freeze && !withdraw))
  else $error("row valid differs from the loaded command outside the freeze and withdrawal");

  // Check that the bank masks, kept whole and gated by kind, name the loaded command's bank
  assert property (@(posedge clk) disable iff (!rst_n)
      col_banks == (col_loaded ? NUM_BANKS_TOTAL'(1) << col_bank : '0))
  else $error("column bank mask differs from the column command");

  assert property (@(posedge clk) disable iff (!rst_n)
      row_act_banks == (row_loaded && row_cmd.kind == CMD_ACT ? NUM_BANKS_TOTAL'(1) << row_bank : '0))
  else $error("activate bank mask differs from the row command");

  assert property (@(posedge clk) disable iff (!rst_n)
      row_loaded && row_cmd.kind == CMD_PRE |-> row_pre_banks == NUM_BANKS_TOTAL'(1) << row_bank)
  else $error("precharge bank mask differs from the row command");

  assert property (@(posedge clk) disable iff (!rst_n)
      !row_loaded || row_cmd.kind inside {CMD_ACT, CMD_MRW, CMD_PDE, CMD_PDX, CMD_SRE, CMD_SRX}
      |-> row_pre_banks == '0)
  else $error("precharge bank mask without a precharge");

  // The row picker leaves out at most the one entry whose command is loaded
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issued_pick))
  else $error("more than one entry marked as issuing");

  // Check that a valid column pick names exactly one entry
  a_col_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) col_pick_valid |-> $onehot(col_pick))
  else $error("column pick %h does not name exactly one entry", $sampled(col_pick));

  // Check that a valid row pick names exactly one entry
  a_row_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) row_pick_valid |-> $onehot(row_pick))
  else $error("row pick %h does not name exactly one entry", $sampled(row_pick));

  // Check each queued entry's masks against its fields
  // The pickers choose by the masks, while the command register decodes its masks from the
  // fields of the pick.
  for (genvar entry = 0; entry < QDEPTH; entry++) begin : g_entry_masks
    logic [RANK_W+BG_W-1:0] group;
    assign group = {entry_rank[entry], entry_bg[entry]};

    a_entry_masks :
    assert property (@(posedge clk) disable iff (!rst_n)
        queued[entry] |-> entry_bank_hot[entry] == NUM_BANKS_TOTAL'(1) << {group, entry_bank[entry]}
        && entry_group_hot[entry] == NUM_GROUPS'(1) << group
        && entry_rank_hot[entry] == NUM_RANKS'(1) << entry_rank[entry])
    else $error("masks of entry %0d differ from its rank, bank group and bank", entry);
  end

  // Keep the run bit and parking state of the cycle that loaded the command register
  // The register holds its command through a replay freeze, so that command is judged by the
  // cycle that chose it, however the run bit changed while it waited.
  logic chosen_enable_q;
  logic chosen_parking_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chosen_enable_q  <= 1'b0;
      chosen_parking_q <= 1'b0;
    end else if (!freeze) begin
      chosen_enable_q  <= enable;
      chosen_parking_q <= parking;
    end
  end

  // Check the run bit, which the command list does not need
  // A stopping block still issues the refresh and refresh-management commands that are forced.
  assert property (@(posedge clk) disable iff (!rst_n)
      (col_valid || (row_valid && !$past(injected))) |-> chosen_enable_q
      || (chosen_parking_q && row_maint && !col_valid))
  else $error("command issued while disabled");

  // Check column spacing
  assert property (@(posedge clk) disable iff (!rst_n) col_valid |=> !col_valid)
  else $error("column commands in consecutive cycles");

  assert property (@(posedge clk) disable iff (!rst_n) col_valid && $past(
      col_valid, 2
  ) |-> col_cmd.kind == $past(
      col_cmd.kind, 2
  ) && col_cmd.rank == $past(
      col_cmd.rank, 2
  ) && col_cmd.bg != $past(
      col_cmd.bg, 2
  ))
  else $error("column two cycles after another outside the short same-direction case");

  // Check the commands of one cycle against each other
  assert property (@(posedge clk) disable iff (!rst_n)
      col_valid && row_valid |-> !(row_pre && row_bank == col_bank)
      && !(row_rank_maint && row_cmd.rank == col_cmd.rank)
      && !(row_index_maint && row_cmd.rank == col_cmd.rank && row_cmd.bank == col_cmd.bank)
      && !(row_act && row_bank == col_bank))
  else $error("row command meets the column command of its cycle");

  // Check activates against the blind cycles; an activate may follow a precharge of
  // another bank, or another activate of its rank by the whole lookahead in another bank group
  for (genvar back = 1; back <= TIMING_LOOKAHEAD; back++) begin : g_blind
    assert property (@(posedge clk) disable iff (!rst_n) row_act && $past(
        row_valid, back
    ) |-> $past(
        row_cmd.rank, back
    ) != row_cmd.rank || $past(
        row_cmd.kind, back
    ) == CMD_PRE && $past(
        row_bank, back
    ) != row_bank || $past(
        row_cmd.kind, back
    ) == CMD_PRESB && $past(
        row_cmd.bank, back
    ) != row_cmd.bank || back == TIMING_LOOKAHEAD && $past(
        row_cmd.kind, back
    ) == CMD_ACT && $past(
        row_cmd.bg, back
    ) != row_cmd.bg)
    else $error("activate inside the blind window of a command to its rank");

    assert property (@(posedge clk) disable iff (!rst_n) row_act && $past(
        row_presb, back
    ) |-> !($past(
        row_cmd.rank, back
    ) == row_cmd.rank && $past(
        row_cmd.bank, back
    ) == row_cmd.bank))
    else $error("activate inside the blind window of a same-bank precharge");

    assert property (@(posedge clk) disable iff (!rst_n) row_pre |-> !($past(
        col_valid, back
    ) && $past(
        col_bank, back
    ) == row_bank) && !($past(
        row_valid, back
    ) && $past(
        row_cmd.rank, back
    ) == row_cmd.rank && ($past(
        row_all_bank, back
    ) || $past(
        row_bank, back
    ) == row_bank)))
    else $error("precharge inside the blind window of a command to its bank");

    assert property (@(posedge clk) disable iff (!rst_n) col_valid |-> !($past(
        row_pre, back
    ) && $past(
        row_bank, back
    ) == col_bank) && !($past(
        row_all_bank, back
    ) && $past(
        row_cmd.rank, back
    ) == col_cmd.rank) && !($past(
        row_presb, back
    ) && $past(
        row_cmd.rank, back
    ) == col_cmd.rank && $past(
        row_cmd.bank, back
    ) == col_cmd.bank))
    else $error("column command right after a precharge of its bank");

    assert property (@(posedge clk) disable iff (!rst_n) row_maint |-> !($past(
        col_valid, back
    ) && $past(
        col_cmd.rank, back
    ) == row_cmd.rank) && !($past(
        row_valid, back
    ) && $past(
        row_cmd.rank, back
    ) == row_cmd.rank))
    else $error("refresh or rank precharge inside the blind window of a command to its rank");
  end

  // Follow the bank state from the issued commands
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      logic [NUM_BANKS_TOTAL-1:0] open;
      open = open_q;
      if (col_valid && col_cmd.ap) begin
        open[col_bank] = 1'b0;
      end
      if (row_valid) begin
        for (int bank = 0; bank < NUM_BANKS_TOTAL; bank++) begin
          logic same_rank;
          same_rank = (bank >> (BG_W + BANK_W)) == int'(row_cmd.rank);
          if ((row_pre && bank == int'(row_bank)) || (row_all_bank && same_rank)
              || (row_presb && same_rank && BANK_W'(bank) == row_cmd.bank)) begin
            open[bank] = 1'b0;
          end
        end
        if (row_act) begin
          open[row_bank] = 1'b1;
        end
      end
      open_q <= open;
    end
  end

  // Check row commands against the bank state
  assert property (@(posedge clk) disable iff (!rst_n) row_pre |-> open_q[row_bank])
  else $error("precharge of a closed bank");

  assert property (@(posedge clk) disable iff (!rst_n) row_act |-> !open_q[row_bank])
  else $error("activate of an open bank");

  assert property (@(posedge clk) disable iff (!rst_n) col_valid |-> open_q[col_bank])
  else $error("column command to a closed bank");

  // Keep activates of one bank group four cycles apart
  // The row picker's bank rules are sampled three cycles before issue, and the activation
  // counters and limiters that they read must already hold the earlier activate.
  for (genvar back = 1; back <= TIMING_LOOKAHEAD + 1; back++) begin : g_group
    assert property (@(posedge clk) disable iff (!rst_n) row_act && $past(
        row_act, back
    ) |-> !($past(
        row_cmd.rank, back
    ) == row_cmd.rank && $past(
        row_cmd.bg, back
    ) == row_cmd.bg))
    else $error("activate within %0d cycles of an activate of its bank group", back);
  end

endmodule

bind mdc_sched mdc_sched_sva u_sched_sva (
    .clk(clk),
    .rst_n(rst_n),
    .enable(cfg.enable),
    .parking(power.parking),
    .freeze(freeze_q),
    .col_valid(issue.col_valid),
    .col_cmd(col_cmd_q),
    .col_tag(col_tag_q),
    .row_valid(issue.row_valid),
    .row_cmd(row_cmd_q),
    .injected(inject_now),
    .inject_offered(power.inject_valid),
    .withdraw(withdraw),
    .col_loaded(col_valid_q),
    .row_loaded(row_valid_q),
    .col_banks(col_banks),
    .row_act_banks(row_act_banks),
    .row_pre_banks(row_pre_banks),
    .issued_pick(issued_pick),
    .col_pick_valid(col_pick_valid),
    .col_pick(col_pick),
    .row_pick_valid(row_pick_valid),
    .row_pick(row_pick),
    .queued(queue.queued),
    .entry_rank(queue.rank),
    .entry_bg(queue.bg),
    .entry_bank(queue.bank),
    .entry_bank_hot(queue.bank_hot),
    .entry_group_hot(queue.group_hot),
    .entry_rank_hot(queue.rank_hot)
);
