// Sub-channel command scheduler

module mdc_sched
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // The admission and refresh fields are used elsewhere.
    /* verilator lint_off UNUSEDSIGNAL */
    input sched_cfg_t cfg,
    // Only the column-to-column gaps of other bank groups are read.
    input timing_cyc_t tcyc,
    /* verilator lint_on UNUSEDSIGNAL */
    mdc_timing_if.sched timing,
    mdc_refresh_if.sched refresh,
    mdc_issue_if.src issue,
    mdc_qsched_if.sched queue,
    mdc_power_if.sched power,

    // The replay unit's freeze and its ALERT gate (raised in the cycle after an ALERT), each a
    // cycle ahead
    input logic freeze_next,
    input logic alert_next
);

  localparam int NUM_GROUPS = NUM_RANKS * NUM_BG;

  // Entry locations
  logic [QDEPTH-1:0][NUM_BANKS_TOTAL-1:0] bank_hot;
  logic [QDEPTH-1:0][NUM_GROUPS-1:0] group_hot;
  logic [QDEPTH-1:0][NUM_RANKS-1:0] rank_hot;
  logic [NUM_BANKS_TOTAL-1:0] new_bank_hot;

  // Copies of the replay unit's freeze and ALERT gate
  logic freeze_q;
  logic alert_q;

  // Command register
  logic thaw_q;
  logic thaw_row_q;
  logic inject_held_q;
  dfi_cmd_t inject_held_cmd_q;
  logic inject_wait;
  logic withdraw;
  logic inject_now;
  dfi_cmd_t inject_cmd_now;
  logic row_take;
  logic col_valid_q;
  dfi_cmd_t col_cmd_q;
  col_tag_t col_tag_q;
  logic row_valid_q;
  logic row_inject_q;
  dfi_cmd_t row_cmd_q;
  logic col_shown_q;
  logic row_shown_q;

  // Decoded copies of the command register
  // The masks are loaded whole with the command and gated by its registered kind, so that the
  // late kind of a pick is not in series with the 64-bit mask registers.
  logic [NUM_RANKS-1:0] col_rank_hot_q;
  logic [NUM_BANKS_TOTAL-1:0] col_bank_mask_q;
  logic [NUM_BANKS_TOTAL-1:0] row_bank_mask_q;
  logic row_act_q;
  logic row_pre_q;
  logic row_presb_q;
  logic row_all_bank_q;
  logic row_close_all_q;
  logic [BANK_ID_W-1:0] col_bank_id;
  logic [BANK_ID_W-1:0] row_bank_id;
  logic [NUM_RANKS-1:0] col_ranks_q;
  logic [NUM_RANKS-1:0] row_ranks_q;
  logic [NUM_RANKS-1:0] row_act_ranks_q;
  logic [NUM_RANKS-1:0] row_all_bank_ranks_q;
  logic [NUM_RANKS-1:0] row_sb_ranks_q;
  logic row_picked_q;
  logic [QDEPTH-1:0] row_pick_q;
  logic [QDEPTH-1:0] issued_pick;
  logic [NUM_BANKS_TOTAL-1:0] col_banks;
  logic [NUM_BANKS_TOTAL-1:0] row_act_banks;
  logic [NUM_BANKS_TOTAL-1:0] row_pre_banks;
  logic [NUM_BANKS_TOTAL-1:0] row_closing_banks;
  logic [NUM_GROUPS-1:0] row_act_groups;
  logic [NUM_GROUPS-1:0] last_group_q;

  // Column rules of this cycle and row rules of the cycle before
  logic run;
  logic write_mode;
  logic rd_s_short_q;
  logic wr_s_short_q;
  logic [NUM_BANKS_TOTAL-1:0] bank_col_ok;
  logic [NUM_BANKS_TOTAL-1:0] bank_col_free;
  logic [NUM_BANKS_TOTAL-1:0] bank_auto_pre;
  logic [NUM_BANKS_TOTAL-1:0] bank_open_q;
  logic [NUM_BANKS_TOTAL-1:0] rule_head_q;
  logic [NUM_BANKS_TOTAL-1:0] rule_starved_q;
  logic [NUM_BANKS_TOTAL-1:0] rule_free_q;
  logic [NUM_BANKS_TOTAL-1:0] rule_idle_q;
  logic [NUM_BANKS_TOTAL-1:0] bank_new_ok;
  logic [NUM_BANKS_TOTAL-1:0] bank_new_released;

  // Oldest starved entry
  logic [QDEPTH-1:0] head;
  logic [QDEPTH-1:0] head_able;
  logic head_write;
  logic head_ready_line;
  logic head_merge;
  logic head_yield;
  logic [NUM_BANKS_TOTAL-1:0] head_bank;
  logic [NUM_BANKS_TOTAL-1:0] head_claim;
  logic [NUM_BANKS_TOTAL-1:0] head_reserve;
  logic [NUM_BANKS_TOTAL-1:0] head_wants;
  logic [NUM_BANKS_TOTAL-1:0] bank_starved_hit;
  logic [NUM_BANKS_TOTAL-1:0] bank_starved_miss;

  // Head's bank given back to the column picker when the head yields late
  logic release_col;
  logic [QDEPTH-1:0] col_released;

  // Refresh drains
  logic same_bank;
  logic [NUM_RANKS-1:0] drain;
  logic [NUM_RANKS-1:0][NUM_BANK-1:0] index_drain;
  logic drain_any;

  // Maintenance command for the row slot
  logic maint_valid_q;
  logic maint_urgent_q;
  dfi_cmd_t maint_cmd_q;
  logic [NUM_BANKS_TOTAL-1:0] maint_banks_q;
  logic [NUM_RANKS-1:0] maint_rank_hot_q;
  logic maint_all_bank;
  logic maint_col_met;

  // Admitted line as an early activate
  logic new_act_q;
  logic [NUM_BANKS_TOTAL-1:0] new_bank_hot_q;
  logic [RANK_W-1:0] new_rank_q;
  logic [BG_W-1:0] new_bg_q;
  logic [BANK_W-1:0] new_bank_q;
  logic [ROW_W-1:0] new_row_q;

  // Idle bank to close
  logic [NUM_BANKS_TOTAL-1:0] new_admit_hot;
  logic [NUM_BANKS_TOTAL-1:0] idle_blocked;
  logic [NUM_BANKS_TOTAL-1:0] idle_candidates;
  logic [NUM_BANKS_TOTAL-1:0] idle_lowest;
  logic [BANK_ID_W-1:0] idle_id;
  logic idle_valid_q;
  logic [NUM_BANKS_TOTAL-1:0] idle_bank_hot_q;
  logic [RANK_W-1:0] idle_rank_q;
  logic [BG_W-1:0] idle_bg_q;
  logic [BANK_W-1:0] idle_bank_q;
  logic idle_retry;
  logic idle_ok;

  // Command now issuing
  logic [NUM_BANKS_TOTAL-1:0] issued_closing_banks;
  logic [NUM_RANKS-1:0] issued_act_ranks;
  logic [NUM_RANKS-1:0] issued_all_bank_ranks;
  logic [NUM_BANKS_TOTAL-1:0] issued_banks;
  logic [NUM_RANKS-1:0] issued_ranks;

  // Picks
  logic col_pick_valid;
  logic [QDEPTH-1:0] col_pick;
  logic col_pick_auto_pre;
  logic col_pick_conflict;
  logic row_pick_conflict;
  logic row_from_pick;
  logic row_issue;
  logic col_issue;
  logic row_pick_valid;
  logic [QDEPTH-1:0] row_pick;
  logic row_pick_act;

  // Next command register
  logic col_valid_d;
  dfi_cmd_t col_cmd_d;
  col_tag_t col_tag_d;
  logic row_valid_d;
  dfi_cmd_t row_cmd_d;
  logic [NUM_BANKS_TOTAL-1:0] col_bank_hot_d;
  logic [NUM_GROUPS-1:0] col_group_hot_d;
  logic [NUM_RANKS-1:0] col_rank_hot_d;
  logic [NUM_BANKS_TOTAL-1:0] row_bank_hot_d;
  logic [NUM_RANKS-1:0] row_rank_hot_d;

  assign run = cfg.enable;
  assign same_bank = cfg.refresh_same_bank;

  // Take the entry locations from the queue, and decode the admitted line's bank
  assign bank_hot = queue.bank_hot;
  assign group_hot = queue.group_hot;
  assign rank_hot = queue.rank_hot;
  assign new_bank_hot = NUM_BANKS_TOTAL'(1) << {queue.new_rank, queue.new_bg, queue.new_bank};

  // Find the oldest starved entry and the banks that starved entries hold or want
  mdc_sched_head u_head (
      .clk(clk),
      .rst_n(rst_n),
      .queue(queue),
      .bank_hot(bank_hot),
      .head(head),
      .head_able(head_able),
      .head_write(head_write),
      .head_ready_line(head_ready_line),
      .head_merge(head_merge),
      .head_yield(head_yield),
      .head_bank(head_bank),
      .head_claim(head_claim),
      .head_reserve(head_reserve),
      .head_wants(head_wants),
      .bank_starved_hit(bank_starved_hit),
      .bank_starved_miss(bank_starved_miss)
  );

  // Gate the bank masks by their kinds
  always_comb begin
    col_banks = col_valid_q ? col_bank_mask_q : '0;
    row_act_banks = row_act_q ? row_bank_mask_q : '0;
    row_pre_banks = row_pre_q || row_presb_q ? row_bank_mask_q : '0;
    row_closing_banks = row_pre_q || row_presb_q || row_all_bank_q ? row_bank_mask_q : '0;
    issued_pick = row_picked_q ? row_pick_q : '0;
  end

  // Combine the decoded command register
  assign col_bank_id = {col_cmd_q.rank, col_cmd_q.bg, col_cmd_q.bank};
  assign row_bank_id = {row_cmd_q.rank, row_cmd_q.bg, row_cmd_q.bank};

  always_comb begin
    issued_act_ranks = row_act_ranks_q;
    issued_all_bank_ranks = row_all_bank_ranks_q;
    issued_ranks = row_ranks_q | col_ranks_q;
    issued_banks = col_banks | row_pre_banks;
    issued_closing_banks = row_closing_banks;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      row_act_groups[group] = row_act_banks[group*NUM_BANK+:NUM_BANK] != '0;
    end
  end

  // Note whether tCCD_S fits in two cycles, for each direction
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_s_short_q <= 1'b0;
      wr_s_short_q <= 1'b0;
    end else begin
      rd_s_short_q <= tcyc.rd_to_rd_s <= TCYC_W'(TIMING_LOOKAHEAD);
      wr_s_short_q <= tcyc.wr_to_wr_s <= TCYC_W'(TIMING_LOOKAHEAD);
    end
  end

  // Rule each bank for column commands now and row commands three cycles on
  // Give the head its bank: its open row is kept from every other entry, and its bank is
  // closed for it and then opened only for it. Without this a starved entry can lose its row
  // or its activate to other starved entries for as long as any remain.
  mdc_sched_bank u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .auto_precharge(cfg.auto_precharge),
      .write_mode(write_mode),
      .rd_s_short(rd_s_short_q),
      .wr_s_short(wr_s_short_q),
      .timing(timing),
      .refresh(refresh),
      .queue(queue),
      .rank_hold(power.rank_hold),
      .drain(drain),
      .index_drain(index_drain),
      .head_wants(head_wants),
      .bank_starved_hit(bank_starved_hit),
      .bank_starved_miss(bank_starved_miss),
      .col_valid(col_valid_q),
      .col_kind(col_cmd_q.kind),
      .col_rank_hot(col_rank_hot_q),
      .last_group(last_group_q),
      .issued_banks(issued_banks),
      .issued_closing_banks(issued_closing_banks),
      .issued_act_ranks(issued_act_ranks),
      .issued_all_bank_ranks(issued_all_bank_ranks),
      .issued_sb_ranks(row_sb_ranks_q),
      .issued_act_groups(row_act_groups),
      .issued_act_banks(row_act_banks),
      .issued_pre_banks(row_pre_banks),
      .bank_col_ok(bank_col_ok),
      .bank_col_free(bank_col_free),
      .bank_auto_pre(bank_auto_pre),
      .bank_open_q(bank_open_q),
      .rule_head_q(rule_head_q),
      .rule_starved_q(rule_starved_q),
      .rule_free_q(rule_free_q),
      .rule_idle_q(rule_idle_q)
  );

  // Choose refresh and refresh-management commands a cycle ahead
  mdc_sched_maint u_maint (
      .clk(clk),
      .rst_n(rst_n),
      .run(run),
      .same_bank(same_bank),
      .timing(timing),
      .refresh(refresh),
      .queue(queue),
      .rank_hold(power.rank_hold),
      .parking(power.parking),
      .row_valid(row_valid_q),
      .row_cmd(row_cmd_q),
      .issued_ranks(issued_ranks),
      .head_claim(head_claim),
      .head_reserve(head_reserve),
      .drain(drain),
      .index_drain(index_drain),
      .drain_any(drain_any),
      .maint_valid_q(maint_valid_q),
      .maint_urgent_q(maint_urgent_q),
      .maint_cmd_q(maint_cmd_q),
      .maint_banks_q(maint_banks_q),
      .maint_rank_hot_q(maint_rank_hot_q)
  );

  // Find the entries that get the head's bank back if the head yields
  // The head yields when it is a read-modify-write read and no merge line is free next cycle,
  // which is known late. Its bank is then ruled as if there were no head, and because the head
  // holds one bank, the release is joined per entry after the picker's bank reduction. The
  // column picker joins the yield itself at its class register.
  assign release_col = (head_bank & bank_col_free) != '0;

  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      col_released[entry] = (bank_hot[entry] & head_bank) != '0 && release_col;
    end
  end

  // Request an early activate for the line in admission
  // The class-stage bank rules already exclude the commands of this cycle and the one before.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      new_act_q <= 1'b0;
      new_bank_hot_q <= '0;
      new_rank_q <= '0;
      new_bg_q <= '0;
      new_bank_q <= '0;
      new_row_q <= '0;
    end else begin
      new_act_q <= queue.new_valid && (new_bank_hot & queue.bank_is_open) == '0
          && ((new_bank_hot & bank_new_ok) != '0
          || ((new_bank_hot & bank_new_released) != '0 && head_yield));
      new_bank_hot_q <= new_bank_hot;
      new_rank_q <= queue.new_rank;
      new_bg_q <= queue.new_bg;
      new_bank_q <= queue.new_bank;
      new_row_q <= queue.new_row;
    end
  end

  // Pick one idle bank to close
  // The bank rules were sampled a cycle ago, so the banks that the command now
  // issuing closes, the line entering the queue now and the bank picked in the
  // cycle before are taken out here. That bank is picked again when its load is
  // dropped by the thaw or a maintenance command, which the registers tell early.
  assign idle_retry = thaw_row_q || (maint_valid_q && maint_rank_hot_q[idle_rank_q]);
  assign new_admit_hot = queue.new_valid ? new_bank_hot : '0;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS_TOTAL; bank++) begin
      idle_blocked[bank] = issued_all_bank_ranks[bank>>(BG_W+BANK_W)];
    end
    idle_candidates = rule_idle_q & queue.bank_is_open & ~new_admit_hot & ~idle_blocked
        & ~col_banks & ~row_closing_banks & ~(idle_retry ? '0 : idle_bank_hot_q);
    idle_lowest = idle_candidates & ~(idle_candidates - NUM_BANKS_TOTAL'(1));
    idle_id = '0;
    for (int bank = 0; bank < NUM_BANKS_TOTAL; bank++) begin
      if (idle_lowest[bank]) begin
        idle_id = idle_id | BANK_ID_W'(bank);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_valid_q <= 1'b0;
      idle_bank_hot_q <= '0;
      idle_rank_q <= '0;
      idle_bg_q <= '0;
      idle_bank_q <= '0;
    end else begin
      idle_valid_q <= idle_candidates != '0;
      idle_bank_hot_q <= idle_lowest;
      {idle_rank_q, idle_bg_q, idle_bank_q} <= idle_id;
    end
  end

  // Check the idle bank again in the cycle of its load
  // A line entering the queue in this cycle, a command now issuing to the bank or
  // its rank, and a maintenance or power command of its rank each drop the close.
  assign idle_ok = idle_valid_q && !thaw_row_q && (idle_bank_hot_q & queue.bank_is_open) != '0
      && (idle_bank_hot_q & (new_admit_hot | col_banks | row_closing_banks)) == '0
      && !issued_all_bank_ranks[idle_rank_q] && !power.rank_hold[idle_rank_q]
      && !(maint_valid_q && maint_rank_hot_q[idle_rank_q]);

  // Column and row pickers
  assign maint_all_bank = maint_cmd_q.kind inside {CMD_PREAB, CMD_REFAB, CMD_RFMAB};

  mdc_sched_col u_col (
      .clk(clk),
      .rst_n(rst_n),
      .queue(queue),
      .bank_hot(bank_hot),
      .group_hot(group_hot),
      .write_mode(write_mode),
      .bank_col_ok(bank_col_ok),
      .bank_released(col_released),
      .bank_auto_pre(bank_auto_pre),
      .last_group(last_group_q),
      .head(head),
      .issued_col(col_valid_q),
      .issued_row_bank(row_bank_id),
      .issued_row_pre(row_pre_q),
      .issued_row_presb(row_presb_q),
      .issued_row_all_bank(row_close_all_q),
      .run(run),
      .maint_rank(maint_cmd_q.rank),
      .maint_index(maint_cmd_q.bank),
      .maint_all_bank(maint_all_bank),
      .maint_met(maint_col_met),
      .pick_valid(col_pick_valid),
      .pick(col_pick),
      .pick_auto_pre(col_pick_auto_pre),
      .pick_conflict(col_pick_conflict)
  );

  mdc_sched_row u_row (
      .clk(clk),
      .rst_n(rst_n),
      .queue(queue),
      .bank_hot(bank_hot),
      .rank_hot(rank_hot),
      .write_mode(write_mode),
      .act_spaced_ok(timing.rank_act_spaced_ok),
      .bank_open_q(bank_open_q),
      .rule_head_q(rule_head_q),
      .rule_starved_q(rule_starved_q),
      .rule_free_q(rule_free_q),
      .head_able(head_able),
      .head_yield(head_yield),
      .head_bank(head_bank),
      .head_claim(head_claim),
      .head_reserve(head_reserve),
      .drain(drain),
      .index_drain(index_drain),
      .rank_hold(power.rank_hold),
      .issued_act_ranks(issued_act_ranks),
      .issued_all_bank_ranks(issued_all_bank_ranks),
      .issued_sb_ranks(row_sb_ranks_q),
      .issued_act_groups(row_act_groups),
      .issued_act_banks(row_act_banks),
      .issued_pre_banks(row_pre_banks),
      .issued_banks(issued_banks),
      .issued_pick(issued_pick),
      .issued_row_bank(row_bank_id),
      .issued_row_pre(row_pre_q),
      .issued_row_presb(row_presb_q),
      .issued_col(col_valid_q),
      .issued_col_bank(col_bank_id),
      .bank_new_ok(bank_new_ok),
      .bank_new_released(bank_new_released),
      .pick_valid(row_pick_valid),
      .pick(row_pick),
      .pick_act(row_pick_act),
      .pick_conflict(row_pick_conflict)
  );

  // Stage two: mux the column command fields
  always_comb begin
    logic [$bits(tag_kind_e)-1:0] tag_bits;
    tag_kind_e tag_kind;
    col_cmd_d = '0;
    col_tag_d = '0;
    tag_bits = '0;
    // Select the bank number of the pick and decode its masks, as the row slot does
    for (int entry = 0; entry < QDEPTH; entry++) begin
      if (col_pick[entry]) begin
        tag_bits = tag_bits | queue.tag_kind[entry];
        col_cmd_d.rank = col_cmd_d.rank | queue.rank[entry];
        col_cmd_d.bg = col_cmd_d.bg | queue.bg[entry];
        col_cmd_d.bank = col_cmd_d.bank | queue.bank[entry];
        col_cmd_d.row = col_cmd_d.row | queue.row[entry];
        col_cmd_d.col = col_cmd_d.col | (DFI_COL_W'(queue.col[entry]) << COL_SHIFT);
        col_tag_d.qidx = col_tag_d.qidx | QIDX_W'(entry);
        col_tag_d.port = col_tag_d.port | queue.port[entry];
        col_tag_d.slot = col_tag_d.slot | queue.slot[entry];
        col_tag_d.merge = col_tag_d.merge | queue.merge[entry];
        col_tag_d.merge_idx = col_tag_d.merge_idx | queue.merge_idx[entry];
        col_tag_d.retry = col_tag_d.retry | queue.retry[entry];
      end
    end
    col_bank_hot_d = NUM_BANKS_TOTAL'(1) << {col_cmd_d.rank, col_cmd_d.bg, col_cmd_d.bank};
    col_group_hot_d = NUM_GROUPS'(1) << {col_cmd_d.rank, col_cmd_d.bg};
    col_rank_hot_d = NUM_RANKS'(1) << col_cmd_d.rank;
    tag_kind = tag_kind_e'(tag_bits);
    col_cmd_d.kind = tag_kind == TAG_WRITE ? CMD_WR : CMD_RD;
    col_cmd_d.ap = col_pick_auto_pre;
    col_tag_d.kind = tag_kind;
    if (tag_kind == TAG_RMW_READ) begin
      col_tag_d.merge = 1'b1;
      col_tag_d.merge_idx = queue.merge_free_idx;
    end
    col_valid_d = col_pick_valid;
  end

  // Stage two: choose the row command
  always_comb begin
    logic maint_ok;
    row_cmd_d = '0;
    row_valid_d = 1'b0;
    row_from_pick = 1'b0;
    row_bank_hot_d = '0;
    row_rank_hot_d = '0;
    // Hold the maintenance command while a column candidate could be loaded to one of its
    // banks. The choice a cycle ahead cannot see that column command, which would reach the
    // DRAM in the same cycle, ahead of a close inside tRTP or write recovery.
    maint_ok = maint_valid_q && (maint_rank_hot_q & issued_ranks) == '0 && !maint_col_met;
    if (maint_ok && maint_urgent_q) begin
      row_valid_d = 1'b1;
      row_cmd_d = maint_cmd_q;
      row_bank_hot_d = maint_banks_q;
      row_rank_hot_d = maint_rank_hot_q;
    end else if (row_pick_valid && !thaw_row_q) begin
      row_valid_d = 1'b1;
      row_from_pick = 1'b1;
      row_cmd_d.kind = row_pick_act ? CMD_ACT : CMD_PRE;
      // Select only the bank number and row of the pick, and decode the masks from the number.
      // Each pick bit then drives a few dozen gates rather than the entry's whole bank mask.
      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (row_pick[entry]) begin
          row_cmd_d.rank = row_cmd_d.rank | queue.rank[entry];
          row_cmd_d.bg   = row_cmd_d.bg | queue.bg[entry];
          row_cmd_d.bank = row_cmd_d.bank | queue.bank[entry];
          row_cmd_d.row  = row_cmd_d.row | queue.row[entry];
        end
      end
      row_bank_hot_d = NUM_BANKS_TOTAL'(1) << {row_cmd_d.rank, row_cmd_d.bg, row_cmd_d.bank};
      row_rank_hot_d = NUM_RANKS'(1) << row_cmd_d.rank;
      if (!row_pick_act) begin
        row_cmd_d.row = '0;
      end
    end else if (new_act_q && !thaw_row_q && !issued_act_ranks[new_rank_q]
                 && !issued_all_bank_ranks[new_rank_q] && (new_bank_hot_q & issued_banks) == '0) begin
      row_valid_d = 1'b1;
      row_cmd_d.kind = CMD_ACT;
      row_bank_hot_d = new_bank_hot_q;
      row_rank_hot_d = NUM_RANKS'(1) << new_rank_q;
      row_cmd_d.rank = new_rank_q;
      row_cmd_d.bg = new_bg_q;
      row_cmd_d.bank = new_bank_q;
      row_cmd_d.row = new_row_q;
    end else if (maint_ok) begin
      row_valid_d = 1'b1;
      row_cmd_d = maint_cmd_q;
      row_bank_hot_d = maint_banks_q;
      row_rank_hot_d = maint_rank_hot_q;
    end else if (idle_ok) begin
      row_valid_d = 1'b1;
      row_cmd_d.kind = CMD_PRE;
      row_cmd_d.rank = idle_rank_q;
      row_cmd_d.bg = idle_bg_q;
      row_cmd_d.bank = idle_bank_q;
      row_bank_hot_d = idle_bank_hot_q;
      row_rank_hot_d = NUM_RANKS'(1) << idle_rank_q;
    end
    row_valid_d = row_valid_d && (run || (power.parking && maint_ok && maint_urgent_q));

    // Give the row slot to power and mode-register commands first
    if (inject_now) begin
      row_valid_d = 1'b1;
      row_from_pick = 1'b0;
      row_cmd_d = inject_cmd_now;
      row_bank_hot_d = '0;
      row_rank_hot_d = NUM_RANKS'(1) << inject_cmd_now.rank;
    end
  end

  // Hold power commands through a replay
  // The power engine does not wait for its command, so one that arrives in the
  // cycle after an ALERT, in the freeze or in the thaw cycle is kept and loaded
  // in the cycle after the thaw. A power command issued in the cycle after the
  // ALERT is withdrawn the same way rather than discarded and replayed, because
  // its copy would issue inside the freeze window.
  assign inject_wait = freeze_q || thaw_q || alert_q;
  assign withdraw = alert_q && row_valid_q && row_inject_q;
  assign inject_now = (power.inject_valid || inject_held_q) && !inject_wait;
  assign inject_cmd_now = inject_held_q ? inject_held_cmd_q : power.inject_cmd;
  assign power.inject_held = inject_held_q || withdraw;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_held_q <= 1'b0;
      inject_held_cmd_q <= '0;
    end else if (withdraw) begin
      inject_held_q <= 1'b1;
      inject_held_cmd_q <= row_cmd_q;
    end else if (inject_wait) begin
      if (power.inject_valid) begin
        inject_held_q <= 1'b1;
        inject_held_cmd_q <= power.inject_cmd;
      end
    end else begin
      inject_held_q <= 1'b0;
    end
  end

  // Copy the freeze and the ALERT gate
  // Both gate the command register and its valids, which the queue reads deep into its bank
  // state, so they come from registers of this unit, loaded from the replay unit's next values.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freeze_q <= 1'b0;
      alert_q  <= 1'b0;
    end else begin
      freeze_q <= freeze_next;
      alert_q  <= alert_next;
    end
  end

  // Drop the picks of the first cycle after a freeze, and the queued row commands of the second
  // Stage one ran on frozen readiness during the freeze, and the counters
  // assume that picks take the pipeline's own cycles, so those picks could
  // issue a cycle early in frozen time. Row picks and early activates of the
  // second cycle still come from bank rules sampled in the freeze.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      thaw_q <= 1'b0;
      thaw_row_q <= 1'b0;
    end else begin
      thaw_q <= freeze_q;
      thaw_row_q <= thaw_q;
    end
  end

  assign row_take = row_valid_d && !thaw_q;
  assign row_issue = row_take && !(row_from_pick && row_pick_conflict);
  assign col_issue = col_valid_d && !thaw_q && !col_pick_conflict;

  // Load the command register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      col_valid_q <= 1'b0;
      col_cmd_q <= '0;
      col_tag_q <= '0;
      row_valid_q <= 1'b0;
      row_inject_q <= 1'b0;
      row_cmd_q <= '0;
      last_group_q <= '0;
      col_rank_hot_q <= '0;
    end else if (!freeze_q) begin
      col_valid_q <= col_issue;
      row_valid_q <= row_issue;
      row_inject_q <= row_take && inject_now;
      if (col_valid_d && !thaw_q) begin
        col_cmd_q <= col_cmd_d;
        col_tag_q <= col_tag_d;
      end
      if (col_issue) begin
        last_group_q <= col_group_hot_d;
        col_rank_hot_q <= col_rank_hot_d;
      end
      if (row_valid_d) begin
        row_cmd_q <= row_cmd_d;
      end
    end
  end

  // Decode the next command into rank masks and kinds, and keep its bank masks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      col_ranks_q <= '0;
      row_ranks_q <= '0;
      row_act_ranks_q <= '0;
      row_all_bank_ranks_q <= '0;
      row_sb_ranks_q <= '0;
      col_bank_mask_q <= '0;
      row_bank_mask_q <= '0;
      row_act_q <= 1'b0;
      row_pre_q <= 1'b0;
      row_presb_q <= 1'b0;
      row_all_bank_q <= 1'b0;
      row_close_all_q <= 1'b0;
      row_picked_q <= 1'b0;
      row_pick_q <= '0;
    end else if (!freeze_q) begin
      logic row_act;
      logic row_same_bank;
      logic row_all_bank;
      row_act = row_issue && row_cmd_d.kind == CMD_ACT;
      row_same_bank = row_issue && (row_cmd_d.kind == CMD_REFSB || row_cmd_d.kind == CMD_RFMSB);
      row_all_bank = row_issue && (row_cmd_d.kind == CMD_PREAB || row_cmd_d.kind == CMD_REFAB
          || row_cmd_d.kind == CMD_RFMAB);
      col_ranks_q <= col_issue ? col_rank_hot_d : '0;
      row_ranks_q <= row_issue ? row_rank_hot_d : '0;
      // A same-bank refresh holds off activates of its rank like an activate does
      row_act_ranks_q <= row_act || row_same_bank ? row_rank_hot_d : '0;
      row_sb_ranks_q <= row_same_bank ? row_rank_hot_d : '0;
      row_all_bank_ranks_q <= row_all_bank ? row_rank_hot_d : '0;
      col_bank_mask_q <= col_bank_hot_d;
      row_bank_mask_q <= row_bank_hot_d;
      row_act_q <= row_act;
      row_pre_q <= row_issue && row_cmd_d.kind == CMD_PRE;
      row_presb_q <= row_issue && row_cmd_d.kind == CMD_PRESB;
      row_all_bank_q <= row_all_bank;
      // The power unit's all-bank precharge names no bank in the masks
      row_close_all_q <= row_all_bank && !inject_now;
      row_picked_q <= row_issue && row_from_pick;
      row_pick_q <= row_pick;
    end
  end

  // Hold the next command while frozen and issue it after the freeze
  // Picks made during the freeze are dropped, and the masks above keep
  // describing the held command, so stage one stays conservative. The valids
  // leave from registers of their own, loaded with the command register, its
  // freeze and its withdrawal after an ALERT.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      col_shown_q <= 1'b0;
      row_shown_q <= 1'b0;
    end else begin
      logic col_loaded;
      logic row_loaded;
      logic row_injected;
      col_loaded = freeze_q ? col_valid_q : col_issue;
      row_loaded = freeze_q ? row_valid_q : row_issue;
      row_injected = freeze_q ? row_inject_q : row_take && inject_now;
      col_shown_q <= col_loaded && !freeze_next;
      row_shown_q <= row_loaded && !freeze_next && !(alert_next && row_injected);
    end
  end

  assign issue.col_valid = col_shown_q;
  assign issue.col_cmd   = col_cmd_q;
  assign issue.col_tag   = col_tag_q;
  assign issue.row_valid = row_shown_q;
  assign issue.row_cmd   = row_cmd_q;

  // Switch between read and write batches
  mdc_sched_batch u_batch (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .queue(queue),
      .head_ready_line(head_ready_line),
      .head_merge(head_merge),
      .head_write(head_write),
      .drain_any(drain_any),
      .issued_col(issue.col_valid),
      .write_mode(write_mode)
  );

endmodule
