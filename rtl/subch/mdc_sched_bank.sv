// Per-bank command rules

module mdc_sched_bank
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic auto_precharge,
    input logic write_mode,
    input logic rd_s_short,
    input logic wr_s_short,
    mdc_timing_if.sched timing,
    // Only the activate blocks are read.
    /* verilator lint_off UNUSEDSIGNAL */
    mdc_refresh_if.sched refresh,
    // Only the bank summaries, entry banks and the admitted bank are read.
    mdc_qsched_if.sched queue,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_RANKS-1:0] rank_hold,
    input logic [NUM_RANKS-1:0] drain,
    input logic [NUM_RANKS-1:0][NUM_BANK-1:0] index_drain,

    // Oldest starved entry and the starved banks of this cycle
    input logic [NUM_BANKS_TOTAL-1:0] head_wants,
    input logic [NUM_BANKS_TOTAL-1:0] bank_starved_hit,
    input logic [NUM_BANKS_TOTAL-1:0] bank_starved_miss,

    // Command now issuing, decoded
    input logic col_valid,
    input cmd_kind_e col_kind,
    input logic [NUM_RANKS-1:0] col_rank_hot,
    input logic [NUM_RANKS*NUM_BG-1:0] last_group,
    input logic [NUM_BANKS_TOTAL-1:0] issued_banks,
    input logic [NUM_BANKS_TOTAL-1:0] issued_closing_banks,
    input logic [NUM_RANKS-1:0] issued_act_ranks,
    input logic [NUM_RANKS-1:0] issued_all_bank_ranks,
    input logic [NUM_RANKS-1:0] issued_sb_ranks,
    input logic [NUM_RANKS*NUM_BG-1:0] issued_act_groups,
    input logic [NUM_BANKS_TOTAL-1:0] issued_act_banks,
    input logic [NUM_BANKS_TOTAL-1:0] issued_pre_banks,

    // Column rules of this cycle
    output logic [NUM_BANKS_TOTAL-1:0] bank_col_ok,
    output logic [NUM_BANKS_TOTAL-1:0] bank_col_free,
    output logic [NUM_BANKS_TOTAL-1:0] bank_auto_pre,

    // Row rules sampled in this cycle, for a command three cycles later
    output logic [NUM_BANKS_TOTAL-1:0] bank_open_q,
    output logic [NUM_BANKS_TOTAL-1:0] rule_head_q,
    output logic [NUM_BANKS_TOTAL-1:0] rule_starved_q,
    output logic [NUM_BANKS_TOTAL-1:0] rule_free_q,
    output logic [NUM_BANKS_TOTAL-1:0] rule_idle_q
);

  localparam int BANK_IN_RANK_W = BG_W + BANK_W;

  logic [NUM_BANKS_TOTAL-1:0] rule_head;
  logic [NUM_BANKS_TOTAL-1:0] rule_starved;
  logic [NUM_BANKS_TOTAL-1:0] rule_free;
  logic [NUM_BANKS_TOTAL-1:0] rule_idle;
  logic [NUM_BANKS_TOTAL-1:0] bank_queued;
  logic [NUM_BANKS_TOTAL-1:0] new_bank_hot;

  // Find the banks that a queued entry or the line in admission targets
  assign new_bank_hot = queue.new_valid ?
      NUM_BANKS_TOTAL'(1) << {queue.new_rank, queue.new_bg, queue.new_bank} : '0;

  always_comb begin
    bank_queued = new_bank_hot;
    for (int entry = 0; entry < QDEPTH; entry++) begin
      bank_queued = bank_queued | (queue.queued[entry] ? queue.bank_hot[entry] : '0);
    end
  end

  // Combine timing, blind-cycle, refresh and starved limits per bank
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS_TOTAL; bank++) begin
      int rank;
      int group;
      int in_rank;
      logic [BANK_W-1:0] index;
      logic timing_col;
      logic timing_act;
      logic col_spaced;
      logic col_blocked;
      logic act_blocked;
      logic pre_blocked;
      logic act_ok;
      logic pre_base;
      logic pre_free;
      logic force_pre;
      logic starved_block;
      rank = bank >> BANK_IN_RANK_W;
      in_rank = bank & (BANKS_PER_RANK - 1);
      group = in_rank >> BANK_W;
      index = BANK_W'(bank);
      timing_col = write_mode ?
          timing.bank_wr_ok[rank][in_rank] && timing.bg_wr_ok[rank][group] && timing.rank_wr_ok[rank]
          : timing.bank_rd_ok[rank][in_rank] && timing.bg_rd_ok[rank][group]
          && timing.rank_rd_ok[rank];
      timing_act = timing.bank_act_ok[rank][in_rank] && timing.bg_act_ok[rank][group]
          && timing.rank_act_ok[rank] && !refresh.bank_act_block[rank][in_rank]
          && !refresh.bg_act_block[rank][group];

      // Allow a column two cycles after another only in the same direction and rank, other group,
      // and only while tCCD_S fits in those two cycles
      col_spaced = col_kind == (write_mode ? CMD_WR : CMD_RD) && col_rank_hot[rank]
          && !last_group[rank*NUM_BG+group] && (write_mode ? wr_s_short : rd_s_short);
      col_blocked = (col_valid && !col_spaced) || issued_closing_banks[bank];
      // An activate issuing now is not yet in the timing counters. Another may follow it only
      // in another bank group, where the timing engine has checked tRRD_S and the
      // four-activate window for the pair.
      act_blocked = (issued_act_ranks[rank] && (!timing.rank_act_spaced_ok[rank]
          || issued_sb_ranks[rank] || issued_act_groups[rank*NUM_BG+group]))
          || issued_all_bank_ranks[rank] || issued_pre_banks[bank];
      pre_blocked = issued_banks[bank] || issued_all_bank_ranks[rank] || issued_act_banks[bank];

      force_pre = write_mode ? queue.bank_force_write[bank] : queue.bank_force_read[bank];
      bank_col_free[bank] = run && timing_col && !col_blocked && !drain[rank]
          && !index_drain[rank][index] && !force_pre && !rank_hold[rank];
      bank_col_ok[bank] = bank_col_free[bank] && !(head_wants[bank] && queue.bank_is_open[bank]);
      act_ok = run && timing_act && !act_blocked && !drain[rank] && !index_drain[rank][index]
          && !rank_hold[rank];
      pre_base = run && timing.bank_pre_ok[rank][in_rank] && !pre_blocked && !rank_hold[rank];
      // Hits of the current direction keep a row open, so a batch is never held by the other
      pre_free = pre_base
          && (!(write_mode ? queue.bank_write_hits[bank] : queue.bank_read_hits[bank])
          || force_pre);

      // Row commands by the class of the entry, before the head's claim
      // A row holding a starved hit is closed only for a starved entry, and a closed bank that
      // a starved miss waits for is opened only for a starved entry.
      starved_block = queue.bank_is_open[bank] ? bank_starved_hit[bank] : bank_starved_miss[bank];
      rule_head[bank] = queue.bank_is_open[bank] ? pre_base : act_ok;
      rule_starved[bank] = queue.bank_is_open[bank] ? pre_free : act_ok;
      rule_free[bank] = rule_starved[bank] && !starved_block;

      // Close a row that no queued entry needs, unless a refresh drain closes it anyway
      rule_idle[bank] = auto_precharge && queue.bank_is_open[bank] && !bank_queued[bank]
          && pre_base && !drain[rank] && !index_drain[rank][index];

      // The implicit precharge must also meet tRAS and the write recovery of the bank
      bank_auto_pre[bank] = auto_precharge && !queue.bank_hit_shared[bank]
          && timing.bank_pre_ok[rank][in_rank];
    end
  end

  // Register the row rules
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_open_q <= '0;
      rule_head_q <= '0;
      rule_starved_q <= '0;
      rule_free_q <= '0;
      rule_idle_q <= '0;
    end else begin
      bank_open_q <= queue.bank_is_open;
      rule_head_q <= rule_head;
      rule_starved_q <= rule_starved;
      rule_free_q <= rule_free;
      rule_idle_q <= rule_idle;
    end
  end

endmodule
