// Activate and precharge picker

module mdc_sched_row
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mdc_qsched_if.sched queue,
    input logic [QDEPTH-1:0][NUM_BANKS_TOTAL-1:0] bank_hot,
    input logic [QDEPTH-1:0][NUM_RANKS-1:0] rank_hot,
    input logic write_mode,
    input logic [NUM_RANKS-1:0] act_spaced_ok,

    // Bank rules sampled in the cycle before
    input logic [NUM_BANKS_TOTAL-1:0] bank_open_q,
    input logic [NUM_BANKS_TOTAL-1:0] rule_head_q,
    input logic [NUM_BANKS_TOTAL-1:0] rule_starved_q,
    input logic [NUM_BANKS_TOTAL-1:0] rule_free_q,

    // Oldest starved entry, registered with the rules
    input logic [QDEPTH-1:0] head_able,
    input logic head_yield,
    input logic [NUM_BANKS_TOTAL-1:0] head_bank,
    input logic [NUM_BANKS_TOTAL-1:0] head_claim,
    input logic [NUM_BANKS_TOTAL-1:0] head_reserve,

    // Refresh drains and power holds as they stand now
    input logic [NUM_RANKS-1:0] drain,
    input logic [NUM_RANKS-1:0][NUM_BANK-1:0] index_drain,
    input logic [NUM_RANKS-1:0] rank_hold,

    // Command now issuing, decoded
    input logic [NUM_RANKS-1:0] issued_act_ranks,
    input logic [NUM_RANKS-1:0] issued_all_bank_ranks,
    input logic [NUM_RANKS-1:0] issued_sb_ranks,
    input logic [NUM_RANKS*NUM_BG-1:0] issued_act_groups,
    input logic [NUM_BANKS_TOTAL-1:0] issued_act_banks,
    input logic [NUM_BANKS_TOTAL-1:0] issued_pre_banks,
    input logic [NUM_BANKS_TOTAL-1:0] issued_banks,
    input logic [QDEPTH-1:0] issued_pick,
    input logic [BANK_ID_W-1:0] issued_row_bank,
    input logic issued_row_pre,
    input logic issued_row_presb,
    input logic issued_col,
    input logic [BANK_ID_W-1:0] issued_col_bank,

    // Closed banks that a line in admission may activate, and the head's one if it yields
    output logic [NUM_BANKS_TOTAL-1:0] bank_new_ok,
    output logic [NUM_BANKS_TOTAL-1:0] bank_new_released,

    output logic pick_valid,
    output logic [QDEPTH-1:0] pick,
    output logic pick_act,
    output logic pick_conflict
);

  localparam int BANK_IN_RANK_W = BG_W + BANK_W;
  localparam int GROUP_W = RANK_W + BG_W;

  typedef enum logic [1:0] {
    CLASS_STARVED,
    CLASS_URGENT,
    CLASS_DIRECTION,
    CLASS_ANY
  } row_class_e;

  localparam int NUM_CLASSES = 4;

  logic [NUM_BANKS_TOTAL-1:0] blind;
  logic [NUM_BANKS_TOTAL-1:0] hits_kept;
  logic [NUM_BANKS_TOTAL-1:0] stopped;
  logic [NUM_BANKS_TOTAL-1:0] taken;
  logic [NUM_BANKS_TOTAL-1:0] head_ok;
  logic [NUM_BANKS_TOTAL-1:0] starved_ok;
  logic [NUM_BANKS_TOTAL-1:0] free_ok;
  logic [NUM_BANKS_TOTAL-1:0] starved_free;
  logic [NUM_BANKS_TOTAL-1:0] free;
  logic release_row;
  logic release_row_starved;
  logic [NUM_CLASSES-1:0][QDEPTH-1:0] class_d;
  logic [NUM_CLASSES-1:0][QDEPTH-1:0] class_released;
  logic [NUM_CLASSES-1:0][QDEPTH-1:0] class_q;
  logic [QDEPTH-1:0] act_q;
  logic [QDEPTH-1:0][NUM_RANKS-1:0] rank_q;
  logic [QDEPTH-1:0][BANK_ID_W-1:0] bank_id_q;
  logic [QDEPTH-1:0] keep;
  logic [QDEPTH-1:0] conflict;
  logic [NUM_CLASSES-1:0][QDEPTH-1:0] oldest;
  logic [NUM_CLASSES-1:0] class_any;

  // Class stage: withhold banks that meet the command now issuing
  // The rules were sampled a cycle ago, so they already exclude that cycle's command. This
  // one is two cycles ahead of the pick, where an activate in another bank group of the rank
  // is allowed by the same spaced test as in the bank stage.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS_TOTAL; bank++) begin
      logic [RANK_W-1:0] rank;
      logic [GROUP_W-1:0] group;
      logic act_blocked;
      logic pre_blocked;
      rank = RANK_W'(bank >> BANK_IN_RANK_W);
      group = GROUP_W'(bank >> BANK_W);
      act_blocked = (issued_act_ranks[rank] && (!act_spaced_ok[rank] || issued_sb_ranks[rank]
          || issued_act_groups[group])) || issued_all_bank_ranks[rank] || issued_pre_banks[bank];
      pre_blocked = issued_banks[bank] || issued_all_bank_ranks[rank] || issued_act_banks[bank];
      blind[bank] = bank_open_q[bank] ? pre_blocked : act_blocked;
    end
  end

  // Class stage: stop activates for a drain and every row command for a power hold
  // Both are flops that can rise after the rules were sampled. Reading them here keeps the
  // last row command after their rise in the cycle after it, as in the bank stage's own cycle.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS_TOTAL; bank++) begin
      logic [RANK_W-1:0] rank;
      logic [BANK_W-1:0] index;
      rank = RANK_W'(bank >> BANK_IN_RANK_W);
      index = BANK_W'(bank);
      stopped[bank] = rank_hold[rank]
          || (!bank_open_q[bank] && (drain[rank] || index_drain[rank][index]));
    end
  end

  // Class stage: keep open the rows that the column picker may serve in this cycle
  // Its stage one decides now for the cycle of this pick, with these summaries, and a hit or
  // a batch turn may have appeared since the rules were sampled. The head's own precharge is
  // kept from the column picker by the head's bank instead.
  assign hits_kept = bank_open_q & (write_mode ? queue.bank_write_hits : queue.bank_read_hits)
      & ~(write_mode ? queue.bank_force_write : queue.bank_force_read);

  // Class stage: apply the head's claim and reserved group to every other entry
  assign taken = head_claim | (head_reserve & ~bank_open_q);
  assign head_ok = rule_head_q & ~blind & ~stopped;
  assign starved_free = rule_starved_q & ~blind & ~hits_kept & ~stopped;
  assign free = rule_free_q & ~blind & ~hits_kept & ~stopped;
  assign starved_ok = starved_free & ~taken;
  assign free_ok = free & ~taken;

  // Give the head's bank back to the entries in it when the head yields
  // The head yields when it is a read-modify-write read and no merge line is free next cycle,
  // which is known late, so the release is joined per entry after the bank reductions.
  assign release_row = (head_bank & free) != '0;
  assign release_row_starved = (head_bank & starved_free) != '0;

  assign bank_new_ok = free_ok & ~bank_open_q;
  assign bank_new_released = free & ~bank_open_q & head_bank;

  // Class stage: register eligibility and class of each entry
  // The classes are formed apart for the entry's own rules and for the head's released bank,
  // and the late head_yield only joins the second set at the register.
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      logic same_direction;
      logic in_head_bank;
      logic waiting;
      logic bank_ok;
      logic released;
      logic eligible;
      logic eligible_released;
      // Entries of the other direction may only open closed banks, to avoid row thrashing.
      // The head may also close its bank in either batch.
      same_direction = write_mode ? queue.col_write[entry] : queue.col_read[entry];
      in_head_bank = (bank_hot[entry] & head_bank) != '0;
      waiting = (queue.col_read[entry] || queue.col_write[entry]) && !queue.row_hit[entry]
          && (same_direction || !queue.bank_open[entry] || head_able[entry]);
      if (head_able[entry]) begin
        bank_ok  = (bank_hot[entry] & head_ok) != '0;
        released = 1'b0;
      end else if (queue.starved[entry]) begin
        bank_ok  = (bank_hot[entry] & starved_ok) != '0;
        released = in_head_bank && release_row_starved;
      end else begin
        bank_ok  = (bank_hot[entry] & free_ok) != '0;
        released = in_head_bank && release_row;
      end
      eligible = waiting && bank_ok;
      eligible_released = waiting && released;
      class_d[CLASS_STARVED][entry] = eligible && queue.starved[entry];
      class_d[CLASS_URGENT][entry] = eligible && same_direction && queue.urgent[entry];
      class_d[CLASS_DIRECTION][entry] = eligible && same_direction;
      class_d[CLASS_ANY][entry] = eligible;
      class_released[CLASS_STARVED][entry] = eligible_released && queue.starved[entry];
      class_released[CLASS_URGENT][entry] = eligible_released && same_direction
          && queue.urgent[entry];
      class_released[CLASS_DIRECTION][entry] = eligible_released && same_direction;
      class_released[CLASS_ANY][entry] = eligible_released;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_q <= '0;
      act_q   <= '0;
      rank_q  <= '0;
      bank_id_q <= '0;
    end else begin
      class_q <= class_d | (head_yield ? class_released : '0);
      act_q   <= ~queue.bank_open;
      rank_q  <= rank_hot;
      for (int entry = 0; entry < QDEPTH; entry++) begin
        bank_id_q[entry] <= {queue.rank[entry], queue.bg[entry], queue.bank[entry]};
      end
    end
  end

  // Pick stage: leave out entries that meet the command now issuing by its rank
  // The entry whose own command is issuing is left out too. These terms come from registers
  // and the class stage's copy of each entry's rank, so they are ready before the age inputs.
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      keep[entry] = (rank_q[entry] & issued_all_bank_ranks) == '0
          && !(act_q[entry] && (rank_q[entry] & issued_act_ranks) != '0) && !issued_pick[entry];
    end
  end

  // Pick stage: find entries whose bank is precharged or takes a column command now
  // These are not taken out before the age matrices. A winner among them cancels the pick.
  // The bank is compared with the command register's fields, which reach every entry with
  // less wire than the one-hot masks. An entry keeps its bank while it has a class bit.
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      logic same_index;
      same_index = bank_id_q[entry][BANK_ID_W-1-:RANK_W] == issued_row_bank[BANK_ID_W-1-:RANK_W]
          && bank_id_q[entry][BANK_W-1:0] == issued_row_bank[BANK_W-1:0];
      conflict[entry] = (issued_row_pre && bank_id_q[entry] == issued_row_bank)
          || (issued_row_presb && same_index) || (issued_col && bank_id_q[entry] == issued_col_bank);
    end
  end

  // Pick the oldest of each class in parallel
  for (genvar class_idx = 0; class_idx < NUM_CLASSES; class_idx++) begin : g_class
    mdc_sched_oldest u_oldest (
        .candidate(class_q[class_idx] & keep),
        .older(queue.older),
        .oldest(oldest[class_idx]),
        .any(class_any[class_idx])
    );
  end

  // Take the best class
  always_comb begin
    pick = '0;
    for (int class_idx = NUM_CLASSES - 1; class_idx >= 0; class_idx--) begin
      if (class_any[class_idx]) begin
        pick = oldest[class_idx];
      end
    end
    pick_valid = class_any != '0;
    pick_act = (pick & act_q) != '0;
    pick_conflict = (pick & conflict) != '0;
  end

endmodule
