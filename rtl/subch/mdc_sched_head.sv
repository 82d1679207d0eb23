// Oldest starved entry and starved banks

module mdc_sched_head
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Only the entry state and the merge offer are used.
    /* verilator lint_off UNUSEDSIGNAL */
    mdc_qsched_if.sched queue,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [QDEPTH-1:0][NUM_BANKS_TOTAL-1:0] bank_hot,

    // Oldest waiting entry past the age cap
    output logic [QDEPTH-1:0] head,
    output logic [QDEPTH-1:0] head_able,
    output logic head_write,
    output logic head_ready_line,
    output logic head_merge,
    output logic head_yield,
    output logic [NUM_BANKS_TOTAL-1:0] head_bank,
    // Head's bank while it holds a hit there or waits for it to open, and its bank group
    // while it waits for the activate
    output logic [NUM_BANKS_TOTAL-1:0] head_claim,
    output logic [NUM_BANKS_TOTAL-1:0] head_reserve,
    // Head's bank while it misses there, for the column picker
    output logic [NUM_BANKS_TOTAL-1:0] head_wants,

    // Banks holding a starved row hit, and banks wanted by a starved miss, this cycle
    output logic [NUM_BANKS_TOTAL-1:0] bank_starved_hit,
    output logic [NUM_BANKS_TOTAL-1:0] bank_starved_miss
);

  logic [QDEPTH-1:0] waiting;
  logic [QDEPTH-1:0] starved_waiting;
  logic [QDEPTH-1:0] oldest;
  logic oldest_any;
  logic [QDEPTH-1:0] head_q;
  logic [NUM_BANKS_TOTAL-1:0] head_bank_q;
  logic [NUM_BANKS_TOTAL-1:0] head_claim_q;
  logic [NUM_BANKS_TOTAL-1:0] head_reserve_q;
  logic head_any_q;
  logic head_rmw_q;
  logic merge_free_q;
  logic head_valid;
  logic head_ready_early;
  logic head_rmw;

  assign waiting = queue.col_read | queue.col_write;
  assign starved_waiting = waiting & queue.starved;

  // Find the oldest starved entry
  mdc_sched_oldest u_oldest (
      .candidate(starved_waiting),
      .older(queue.older),
      .oldest(oldest),
      .any(oldest_any)
  );

  // Summarize starved hits and misses per bank
  always_comb begin
    bank_starved_hit  = '0;
    bank_starved_miss = '0;
    for (int entry = 0; entry < QDEPTH; entry++) begin
      if (starved_waiting[entry] && queue.row_hit[entry]) begin
        bank_starved_hit = bank_starved_hit | bank_hot[entry];
      end
      if (starved_waiting[entry] && !queue.row_hit[entry]) begin
        bank_starved_miss = bank_starved_miss | bank_hot[entry];
      end
    end
  end

  // Register the head together with its bank and claim
  // The claim is taken with the merge state of the next cycle, so the row picker's class
  // stage reads it as a flop. While the head waits for its activate, the other banks of its
  // group are not activated either, because each such activate would push the head's one
  // back by the group's spacing. A head that is issuing its column keeps its claim one cycle
  // longer, which only holds the other entries back. The queue's per-entry open flag follows
  // the entry's bank, so it stands for that bank's bit of bank_is_open and needs no reduction
  // after the select.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q <= '0;
      head_bank_q <= '0;
      head_claim_q <= '0;
      head_reserve_q <= '0;
      head_any_q <= 1'b0;
      head_rmw_q <= 1'b0;
    end else begin
      logic [NUM_BANKS_TOTAL-1:0] bank;
      logic [NUM_RANKS*NUM_BG-1:0] group;
      logic [NUM_BANKS_TOTAL-1:0] group_banks;
      logic hit;
      logic rmw;
      logic closed;
      logic ready;
      bank = '0;
      group = '0;
      hit = 1'b0;
      rmw = 1'b0;
      closed = 1'b0;
      for (int entry = 0; entry < QDEPTH; entry++) begin
        if (oldest[entry]) begin
          bank = bank | bank_hot[entry];
          group = group | queue.group_hot[entry];
          hit = hit | queue.row_hit[entry];
          rmw = rmw | queue.rmw_read[entry];
          closed = closed | !queue.bank_open[entry];
        end
      end
      for (int index = 0; index < NUM_BANKS_TOTAL; index++) begin
        group_banks[index] = group[index/NUM_BANK];
      end
      ready = !rmw || queue.merge_free_next;
      head_q <= oldest_any ? oldest : '0;
      head_any_q <= oldest_any;
      head_rmw_q <= rmw;
      head_bank_q <= bank;
      head_claim_q <= (hit || closed) && ready ? bank : '0;
      head_reserve_q <= !hit && closed && ready ? group_banks : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_free_q <= 1'b0;
    end else begin
      merge_free_q <= queue.merge_free_next;
    end
  end

  // Read the head's state as it stands now
  // A read-modify-write read that finds no free merge line gives up the head's rights, because
  // the line it waits for is freed only by a younger write.
  assign head = head_q & waiting;
  assign head_able = head & (merge_free_q ? '1 : ~queue.rmw_read);
  assign head_valid = head != '0;
  assign head_write = (head & queue.col_write) != '0;
  assign head_rmw = (head & queue.rmw_read) != '0;
  assign head_ready_early = head_valid && (!head_rmw || merge_free_q);
  // Cycle-exact merge state, the column picker's own test, so the rights end as a line is taken
  assign head_yield = head_rmw && !queue.merge_free_next;
  assign head_ready_line = head_ready_early;
  assign head_merge = head_rmw;
  assign head_bank = head_bank_q;
  assign head_claim = head_claim_q;

  // Keep columns off the row that the head must close
  // The head's validity and kind are taken from the flops, so the column picker's bank rules
  // wait for no queue flag of its entry. A head that has just issued its column only keeps
  // columns off a bank in which it missed, and an entry keeps its kind while it waits, so
  // the head entry that the row picker lets close its bank always finds this bit set.
  assign head_wants = head_any_q && (!head_rmw_q || merge_free_q)
      && (head_q & queue.row_hit) == '0 ? head_bank_q : '0;
  assign head_reserve = head_reserve_q;

endmodule
