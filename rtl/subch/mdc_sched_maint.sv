// Refresh and maintenance command choice

module mdc_sched_maint
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic same_bank,
    mdc_timing_if.sched timing,
    mdc_refresh_if.sched refresh,
    mdc_qsched_if.sched queue,
    input logic [NUM_RANKS-1:0] rank_hold,
    input logic parking,

    // Command register
    input logic row_valid,
    // Only the kind and rank are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input dfi_cmd_t row_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_RANKS-1:0] issued_ranks,

    // Oldest starved entry's bank and bank group, set while it waits for its activate
    input logic [NUM_BANKS_TOTAL-1:0] head_claim,
    input logic [NUM_BANKS_TOTAL-1:0] head_reserve,

    // Banks to close for a forced refresh or a blocked refresh-management request
    output logic [NUM_RANKS-1:0] drain,
    output logic [NUM_RANKS-1:0][NUM_BANK-1:0] index_drain,
    output logic drain_any,

    // Maintenance command for the row slot, chosen a cycle ahead
    output logic maint_valid_q,
    output logic maint_urgent_q,
    output dfi_cmd_t maint_cmd_q,
    output logic [NUM_BANKS_TOTAL-1:0] maint_banks_q,
    output logic [NUM_RANKS-1:0] maint_rank_hot_q
);

  localparam int REFRESH_HOLD = 4;

  // All-bank refresh and refresh management per rank
  logic [NUM_RANKS-1:0][REFRESH_HOLD-1:0] refreshed_q;
  logic [NUM_RANKS-1:0] refresh_wanted;
  logic [NUM_RANKS-1:0] refresh_owed;
  logic [NUM_RANKS-1:0] manage_wanted;
  logic [NUM_RANKS-1:0] manage_blocked;
  logic [NUM_RANKS-1:0] blocked_hits_q;
  logic [NUM_RANKS-1:0][NUM_BANK-1:0] index_blocked_hits_q;

  // Same-bank refresh per rank and bank index
  logic [NUM_RANKS-1:0][NUM_BANK-1:0] index_idle_q;
  logic [NUM_RANKS-1:0][NUM_BANK-1:0] index_blocked;
  logic [NUM_RANKS-1:0][NUM_BANK-1:0] index_owed;
  logic [NUM_RANKS-1:0][NUM_BANK-1:0] index_manage;
  logic [NUM_RANKS-1:0][NUM_BANK-1:0] index_wanted;

  // Chosen command
  logic maint_valid_d;
  logic maint_urgent_d;
  dfi_cmd_t maint_cmd_d;
  logic [NUM_BANKS_TOTAL-1:0] maint_banks_d;

  // Stage one: all-bank refresh and refresh-management candidates per rank
  // Requests are ignored for a few cycles after a refresh, because the refresh manager
  // lowers them only after it has seen the command. Refresh management of a rank is
  // issued as RFMAB when the rank is idle, or forced once a bank of it is blocked.
  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      refresh_owed[rank] = refresh.ref_force[rank]
          || ((refresh.ref_due[rank] || refresh.ref_pullin[rank]) && queue.rank_idle[rank]);
      manage_blocked[rank] = !same_bank && refresh.rank_act_block[rank]
          && !(run && blocked_hits_q[rank]);
      manage_wanted[rank] = manage_blocked[rank]
          || (!same_bank && refresh.rfm_req[rank] != '0 && queue.rank_idle[rank]);
      refresh_wanted[rank] = refreshed_q[rank] == '0
          && (refresh_owed[rank] || manage_wanted[rank]) && !rank_hold[rank];
    end
  end

  // Stage one: same-bank candidates per rank and bank index
  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int index = 0; index < NUM_BANK; index++) begin
        logic request_any;
        request_any = 1'b0;
        for (int group = 0; group < NUM_BG; group++) begin
          request_any = request_any || refresh.rfm_req[rank][group*NUM_BANK+index];
        end
        index_blocked[rank][index] = same_bank && refresh.index_act_block[rank][index]
            && !(run && index_blocked_hits_q[rank][index]);
        index_owed[rank][index] = refresh.sb_force[rank][index]
            || (refresh.sb_pullin[rank][index] && index_idle_q[rank][index]);
        index_manage[rank][index] = index_blocked[rank][index]
            || (same_bank && request_any && index_idle_q[rank][index]);
        index_wanted[rank][index] = refreshed_q[rank] == '0
            && (index_owed[rank][index] || index_manage[rank][index]) && !rank_hold[rank];
      end
    end
  end

  // Find blocked banks whose open row still has queued hits
  // The rank or bank index is closed for refresh management only after those hits, because
  // the activate that reached the block threshold would otherwise lose its row every time.
  // A stopping block serves no hits, so it closes the rank at once. The hits are not waited
  // for while the oldest starved entry waits to activate a blocked bank there, because they
  // can be held behind that entry (a read-modify-write head keeps the merge lines from
  // younger reads), and neither side would then move until a forced refresh.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocked_hits_q <= '0;
      index_blocked_hits_q <= '0;
    end else begin
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        logic [BANKS_PER_RANK-1:0] hits;
        logic [BANKS_PER_RANK-1:0] head_blocked;
        hits = refresh.bank_act_block[rank]
            & (queue.bank_read_hits[rank*BANKS_PER_RANK+:BANKS_PER_RANK]
            | queue.bank_write_hits[rank*BANKS_PER_RANK+:BANKS_PER_RANK]);
        head_blocked = refresh.bank_act_block[rank]
            & head_claim[rank*BANKS_PER_RANK+:BANKS_PER_RANK]
            & head_reserve[rank*BANKS_PER_RANK+:BANKS_PER_RANK];
        blocked_hits_q[rank] <= hits != '0 && head_blocked == '0;
        for (int index = 0; index < NUM_BANK; index++) begin
          logic index_hits;
          logic index_head;
          index_hits = 1'b0;
          index_head = 1'b0;
          for (int group = 0; group < NUM_BG; group++) begin
            index_hits = index_hits || hits[group*NUM_BANK+index];
            index_head = index_head || head_blocked[group*NUM_BANK+index];
          end
          index_blocked_hits_q[rank][index] <= index_hits && !index_head;
        end
      end
    end
  end

  // Find bank indexes without queued requests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_idle_q <= '1;
    end else begin
      logic [NUM_RANKS-1:0][NUM_BANK-1:0] busy;
      busy = '0;
      for (int entry = 0; entry < QDEPTH; entry++) begin
        for (int rank = 0; rank < NUM_RANKS; rank++) begin
          for (int index = 0; index < NUM_BANK; index++) begin
            if ((queue.col_read[entry] || queue.col_write[entry])
                && queue.rank[entry] == RANK_W'(rank) && queue.bank[entry] == BANK_W'(index)) begin
              busy[rank][index] = 1'b1;
            end
          end
        end
      end
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        for (int index = 0; index < NUM_BANK; index++) begin
          if (queue.new_valid && queue.new_rank == RANK_W'(rank)
              && queue.new_bank == BANK_W'(index)) begin
            busy[rank][index] = 1'b1;
          end
        end
      end
      index_idle_q <= ~busy;
    end
  end

  // Note refreshes issued to each rank
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refreshed_q <= '0;
    end else begin
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        refreshed_q[rank] <= {
          refreshed_q[rank][REFRESH_HOLD-2:0],
          row_valid && (row_cmd.kind == CMD_REFAB || row_cmd.kind == CMD_RFMAB
              || row_cmd.kind == CMD_REFSB || row_cmd.kind == CMD_RFMSB)
              && int'(row_cmd.rank) == rank
        };
      end
    end
  end

  // Stop column commands and activates to the banks that a forced refresh or a blocked
  // refresh-management request must close. The requests are flops of the refresh manager,
  // so they are used without a further stage.
  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      drain[rank] = refresh.ref_force[rank] || manage_blocked[rank];
      for (int index = 0; index < NUM_BANK; index++) begin
        index_drain[rank][index] = refresh.sb_force[rank][index] || index_blocked[rank][index];
      end
    end
    drain_any = drain != '0 || index_drain != '0;
  end

  // Stage one: choose one maintenance command, forced refresh first, then blocked
  // refresh management, then the rest. The issue stage only checks its rank.
  always_comb begin
    logic found_forced;
    logic found_blocked;
    logic found_any;
    dfi_cmd_t forced_cmd;
    dfi_cmd_t blocked_cmd;
    dfi_cmd_t any_cmd;
    logic [NUM_BANKS_TOTAL-1:0] forced_banks;
    logic [NUM_BANKS_TOTAL-1:0] blocked_banks;
    logic [NUM_BANKS_TOTAL-1:0] any_banks;
    found_forced = 1'b0;
    found_blocked = 1'b0;
    found_any = 1'b0;
    forced_cmd = '0;
    blocked_cmd = '0;
    any_cmd = '0;
    forced_banks = '0;
    blocked_banks = '0;
    any_banks = '0;
    for (int rank = NUM_RANKS - 1; rank >= 0; rank--) begin
      for (int slot = NUM_BANK; slot >= 0; slot--) begin
        logic ready;
        logic forced;
        logic blocked;
        logic [BANKS_PER_RANK-1:0] members;
        dfi_cmd_t cmd;
        cmd = '0;
        cmd.rank = RANK_W'(rank);
        members = '0;
        if (slot == NUM_BANK) begin
          // All-bank candidate of the rank
          logic any_open;
          logic all_pre_ok;
          // Wait for every bank, because a bank closed by auto-precharge may still be recovering
          any_open = queue.bank_is_open[rank*BANKS_PER_RANK+:BANKS_PER_RANK] != '0;
          all_pre_ok = timing.bank_pre_ok[rank] == '1;
          ready = refresh_wanted[rank] && (any_open ? all_pre_ok : timing.rank_ref_ok[rank]);
          cmd.kind = any_open ? CMD_PREAB : refresh_owed[rank] ? CMD_REFAB : CMD_RFMAB;
          forced = refresh.ref_force[rank];
          blocked = manage_blocked[rank];
          members = '1;
        end else begin
          // Same-bank candidate of one bank index
          logic any_open;
          logic all_pre_ok;
          logic all_act_ok;
          any_open = 1'b0;
          all_pre_ok = 1'b1;
          all_act_ok = 1'b1;
          for (int group = 0; group < NUM_BG; group++) begin
            members[group*NUM_BANK+slot] = 1'b1;
            any_open = any_open || queue.bank_is_open[rank*BANKS_PER_RANK+group*NUM_BANK+slot];
            all_pre_ok = all_pre_ok && timing.bank_pre_ok[rank][group*NUM_BANK+slot];
            all_act_ok = all_act_ok && timing.bank_act_ok[rank][group*NUM_BANK+slot];
          end
          ready = index_wanted[rank][slot]
              && (any_open ? all_pre_ok : all_act_ok && timing.rank_refsb_ok[rank]);
          cmd.kind = any_open ? CMD_PRESB : index_owed[rank][slot] ? CMD_REFSB : CMD_RFMSB;
          cmd.bank = BANK_W'(slot);
          forced = refresh.sb_force[rank][slot];
          blocked = index_blocked[rank][slot];
        end
        // A stopping block still serves forced refreshes and blocked refresh management
        ready = ready && !issued_ranks[rank] && (run || (parking && (forced || blocked)));
        if (ready && forced) begin
          found_forced = 1'b1;
          forced_cmd = cmd;
          forced_banks = NUM_BANKS_TOTAL'(members) << (rank * BANKS_PER_RANK);
        end
        if (ready && blocked) begin
          found_blocked = 1'b1;
          blocked_cmd = cmd;
          blocked_banks = NUM_BANKS_TOTAL'(members) << (rank * BANKS_PER_RANK);
        end
        if (ready) begin
          found_any = 1'b1;
          any_cmd = cmd;
          any_banks = NUM_BANKS_TOTAL'(members) << (rank * BANKS_PER_RANK);
        end
      end
    end
    maint_valid_d = found_any;
    maint_urgent_d = found_forced || found_blocked;
    maint_cmd_d = found_forced ? forced_cmd : found_blocked ? blocked_cmd : any_cmd;
    maint_banks_d = found_forced ? forced_banks : found_blocked ? blocked_banks : any_banks;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      maint_valid_q <= 1'b0;
      maint_urgent_q <= 1'b0;
      maint_cmd_q <= '0;
      maint_banks_q <= '0;
      maint_rank_hot_q <= '0;
    end else begin
      maint_valid_q <= maint_valid_d;
      maint_urgent_q <= maint_urgent_d;
      maint_cmd_q <= maint_cmd_d;
      maint_banks_q <= maint_banks_d;
      maint_rank_hot_q <= maint_valid_d ? NUM_RANKS'(1) << maint_cmd_d.rank : '0;
    end
  end

endmodule
