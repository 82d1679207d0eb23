// Starved-bank summary checks

module mdc_sched_head_sva
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [QDEPTH-1:0] starved_waiting,
    input logic [QDEPTH-1:0] row_hit,
    input logic [QDEPTH-1:0][NUM_BANKS_TOTAL-1:0] bank_hot,
    input logic [NUM_BANKS_TOTAL-1:0] bank_starved_hit,
    input logic [NUM_BANKS_TOTAL-1:0] bank_starved_miss,
    input logic [NUM_BANKS_TOTAL-1:0] head_bank
);

  logic [NUM_BANKS_TOTAL-1:0] hits;
  logic [NUM_BANKS_TOTAL-1:0] misses;

  // Gather the starved entries per bank
  always_comb begin
    hits = '0;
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

  // Summaries are the entries of the cycle before, from the first cycle after reset on
  // The first cycle compares against the reset state, which holds no starved entry.
  a_starved_hit_summary :
  assert property (@(posedge clk) disable iff (!rst_n) bank_starved_hit == $past(hits));

  a_starved_miss_summary :
  assert property (@(posedge clk) disable iff (!rst_n) bank_starved_miss == $past(misses));

  // The scheduler gives back the head's bank by its single bit
  a_head_bank_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(head_bank));

endmodule

bind mdc_sched_head mdc_sched_head_sva u_sched_head_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .starved_waiting  (starved_waiting),
    .row_hit          (queue.row_hit),
    .bank_hot         (bank_hot),
    .bank_starved_hit (bank_starved_hit),
    .bank_starved_miss(bank_starved_miss),
    .head_bank        (head_bank)
);
