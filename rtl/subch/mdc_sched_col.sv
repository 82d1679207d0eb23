// Column command picker

module mdc_sched_col
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    mdc_qsched_if.sched queue,
    input logic [QDEPTH-1:0][NUM_BANKS_TOTAL-1:0] bank_hot,
    input logic [QDEPTH-1:0][NUM_RANKS*NUM_BG-1:0] group_hot,

    // Stage one inputs
    input logic write_mode,
    input logic [NUM_BANKS_TOTAL-1:0] bank_col_ok,
    input logic [QDEPTH-1:0] bank_released,
    input logic [NUM_BANKS_TOTAL-1:0] bank_auto_pre,
    input logic [NUM_RANKS*NUM_BG-1:0] last_group,
    input logic [QDEPTH-1:0] head,

    // Commands issued this cycle
    input logic issued_col,
    input logic [BANK_ID_W-1:0] issued_row_bank,
    input logic issued_row_pre,
    input logic issued_row_presb,
    input logic issued_row_all_bank,
    input logic run,

    // Maintenance command that stage two may load beside the pick
    input logic [RANK_W-1:0] maint_rank,
    input logic [BANK_W-1:0] maint_index,
    input logic maint_all_bank,
    output logic maint_met,

    output logic pick_valid,
    output logic [QDEPTH-1:0] pick,
    output logic pick_auto_pre,
    output logic pick_conflict
);

  typedef enum logic [1:0] {
    CLASS_STARVED,
    CLASS_URGENT,
    CLASS_OTHER_GROUP,
    CLASS_ANY
  } col_class_e;

  localparam int NUM_CLASSES = 4;

  logic [NUM_CLASSES-1:0][QDEPTH-1:0] class_free;
  logic [NUM_CLASSES-1:0][QDEPTH-1:0] class_held;
  logic [NUM_CLASSES-1:0][QDEPTH-1:0] class_q;
  logic [QDEPTH-1:0] auto_pre_d;
  logic [QDEPTH-1:0] auto_pre_q;
  logic [QDEPTH-1:0][BANK_ID_W-1:0] bank_id_q;
  logic merge_free_q;
  logic head_rmw;
  logic [QDEPTH-1:0] conflict;
  logic [QDEPTH-1:0] maint_covered;
  logic [NUM_CLASSES-1:0][QDEPTH-1:0] oldest;
  logic [NUM_CLASSES-1:0] class_any;

  // Take a read-modify-write read only while a merge line is free now and next cycle
  // Stage one sees the next cycle's merge state, so stage two needs no merge drop and the
  // merge state stays off the age matrices.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_free_q <= 1'b0;
    end else begin
      merge_free_q <= queue.merge_free_next;
    end
  end

  // Keep the merge lines for a head that is a read-modify-write read
  // A younger read-modify-write read would otherwise take the line that the head waits for.
  assign head_rmw = (head & queue.rmw_read) != '0;

  // Stage one: register eligibility and class of each entry
  // The classes are formed for both values of the next cycle's merge state, which arrives
  // late, and it selects between them at the register. Without a free line the head yields
  // and gives its bank back.
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      logic pending;
      logic ready;
      logic eligible_free;
      logic eligible_held;
      pending = write_mode ? queue.col_write[entry] : queue.col_read[entry];
      ready = pending && queue.hazard_clear[entry] && queue.row_hit[entry];
      eligible_free = ready && (bank_hot[entry] & bank_col_ok) != '0
          && (!queue.rmw_read[entry] || (merge_free_q && (!head_rmw || head[entry])));
      eligible_held = ready && ((bank_hot[entry] & bank_col_ok) != '0
          || (bank_released[entry] && head_rmw)) && !queue.rmw_read[entry];
      class_free[CLASS_STARVED][entry] = eligible_free && queue.starved[entry];
      class_free[CLASS_URGENT][entry] = eligible_free && queue.urgent[entry];
      class_free[CLASS_OTHER_GROUP][entry] = eligible_free && (group_hot[entry] & last_group) == '0;
      class_free[CLASS_ANY][entry] = eligible_free;
      class_held[CLASS_STARVED][entry] = eligible_held && queue.starved[entry];
      class_held[CLASS_URGENT][entry] = eligible_held && queue.urgent[entry];
      class_held[CLASS_OTHER_GROUP][entry] = eligible_held && (group_hot[entry] & last_group) == '0;
      class_held[CLASS_ANY][entry] = eligible_held;
      // Keep the row of a read-modify-write read for its write
      auto_pre_d[entry] = (bank_hot[entry] & bank_auto_pre) != '0 && !queue.rmw_read[entry];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_q <= '0;
      auto_pre_q <= '0;
      bank_id_q <= '0;
    end else begin
      class_q <= queue.merge_free_next ? class_free : class_held;
      auto_pre_q <= auto_pre_d;
      for (int entry = 0; entry < QDEPTH; entry++) begin
        bank_id_q[entry] <= {queue.rank[entry], queue.bg[entry], queue.bank[entry]};
      end
    end
  end

  // Stage two: find entries whose bank the command now issuing closes
  // These are not taken out before the age matrices. A winner among them cancels the pick.
  // The bank is compared with the row command's fields, as in the row picker.
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      logic same_rank;
      logic same_index;
      same_rank = bank_id_q[entry][BANK_ID_W-1-:RANK_W] == issued_row_bank[BANK_ID_W-1-:RANK_W];
      same_index = same_rank && bank_id_q[entry][BANK_W-1:0] == issued_row_bank[BANK_W-1:0];
      conflict[entry] = (issued_row_pre && bank_id_q[entry] == issued_row_bank)
          || (issued_row_presb && same_index) || (issued_row_all_bank && same_rank);
    end
  end

  // Stage two: find candidates in the banks of the maintenance command
  // Every class is a subset of the last, so a column command loaded now can only go to a bank
  // that holds one of these. The term comes from registers, beside the age matrices.
  always_comb begin
    for (int entry = 0; entry < QDEPTH; entry++) begin
      logic same_rank;
      same_rank = bank_id_q[entry][BANK_ID_W-1-:RANK_W] == maint_rank;
      maint_covered[entry] = same_rank
          && (maint_all_bank || bank_id_q[entry][BANK_W-1:0] == maint_index);
    end
    maint_met = (class_q[CLASS_ANY] & maint_covered) != '0 && !issued_col && run;
  end

  // Pick the oldest of each class in parallel
  for (genvar class_idx = 0; class_idx < NUM_CLASSES; class_idx++) begin : g_class
    mdc_sched_oldest u_oldest (
        .candidate(class_q[class_idx]),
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
    pick_valid = class_any != '0 && !issued_col && run;
    pick_auto_pre = (pick & auto_pre_q) != '0;
    pick_conflict = (pick & conflict) != '0;
  end

endmodule
