// Starved-bank rule checks

module mdc_sched_head_sva
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [QDEPTH-1:0] starved_waiting,
    input logic [QDEPTH-1:0] row_hit,
    input logic [QDEPTH-1:0][NUM_BANKS_TOTAL-1:0] bank_hot,
    input logic [NUM_BANKS_TOTAL-1:0] bank_open_q,
    input logic [NUM_BANKS_TOTAL-1:0] rule_starved_q,
    input logic [NUM_BANKS_TOTAL-1:0] rule_free_q,
    input logic [NUM_BANKS_TOTAL-1:0] head_bank,
    input logic [NUM_BANKS_TOTAL-1:0] head_claim,
    input logic [QDEPTH-1:0] waiting,
    input logic [QDEPTH-1:0] entry_bank_open,
    input logic [NUM_BANKS_TOTAL-1:0] bank_is_open
);

  logic [NUM_BANKS_TOTAL-1:0] hits;
  logic [NUM_BANKS_TOTAL-1:0] misses;

  // Gather the starved entries per bank
  always_comb begin
    hits   = '0;
    misses = '0;
    for (int entry = 0; entry < QDEPTH; entry++) begin
      if (starved_waiting[entry] && row_hit[entry]) begin
        hits = hits | bank_hot[entry];
      end
      if (starved_waiting[entry] && !row_hit[entry]) begin
        misses = misses | bank_hot[entry];
      end
    end
  end

  // Rules of entries that are not starved leave out the starved banks of the sampled cycle
  // The first cycle compares against the reset state, which holds no starved entry.
  a_starved_hit_rule :
  assert property (@(posedge clk) disable iff (!rst_n) (rule_free_q & bank_open_q & $past(
      hits
  )) == '0);

  a_starved_miss_rule :
  assert property (@(posedge clk) disable iff (!rst_n) (rule_free_q & ~bank_open_q & $past(
      misses
  )) == '0);

  a_free_within_starved :
  assert property (@(posedge clk) disable iff (!rst_n) (rule_free_q & ~rule_starved_q) == '0);

  // The scheduler gives back the head's bank by its single bit
  a_head_bank_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(head_bank));

  a_head_claim_in_bank :
  assert property (@(posedge clk) disable iff (!rst_n) (head_claim & ~head_bank) == '0);

  // The head's claim reads the queue's per-entry open flag in place of its bank's bit
  for (genvar entry = 0; entry < QDEPTH; entry++) begin : g_entry
    a_entry_open_follows_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        waiting[entry] |-> entry_bank_open[entry] == ((bank_hot[entry] & bank_is_open) != '0));
  end

endmodule

bind mdc_sched mdc_sched_head_sva u_sched_head_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .starved_waiting((queue.col_read | queue.col_write) & queue.starved),
    .row_hit        (queue.row_hit),
    .bank_hot       (bank_hot),
    .bank_open_q    (bank_open_q),
    .rule_starved_q (rule_starved_q),
    .rule_free_q    (rule_free_q),
    .head_bank      (head_bank),
    .head_claim     (head_claim),
    .waiting        (queue.col_read | queue.col_write),
    .entry_bank_open(queue.bank_open),
    .bank_is_open   (queue.bank_is_open)
);
