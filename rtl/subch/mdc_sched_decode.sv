// Bank, group and rank decode of one location

module mdc_sched_decode
  import mdc_pkg::*;
(
    input logic [RANK_W-1:0] rank,
    input logic [BG_W-1:0] bg,
    input logic [BANK_W-1:0] bank,

    // One-hot, indexed as the queue's bank summaries
    output logic [NUM_BANKS_TOTAL-1:0] bank_hot,
    output logic [NUM_RANKS*NUM_BG-1:0] group_hot,
    output logic [NUM_RANKS-1:0] rank_hot
);

  localparam int NUM_GROUPS = NUM_RANKS * NUM_BG;

  assign bank_hot = NUM_BANKS_TOTAL'(1) << {rank, bg, bank};
  assign group_hot = NUM_GROUPS'(1) << {rank, bg};
  assign rank_hot = NUM_RANKS'(1) << rank;

endmodule
