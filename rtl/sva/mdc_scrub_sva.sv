// Patrol scrubber checks

module mdc_scrub_sva
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic active,
    input logic valid,
    input logic grant,
    input line_kind_e kind,
    input dram_loc_t loc,
    input logic starved,
    input logic [SCRUB_CREDIT_W-1:0] credit,
    input logic two_ranks,
    input logic past_last
);

  // Offer only with a credit, and hold the line until it is taken
  a_offer_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> credit != '0 && active);

  a_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !grant |=> loc == $past(loc));

  // Offer only scrub reads inside the populated DRAM
  a_offer_kind :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> kind == LINE_SCRUB);

  a_offer_rank :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !two_ranks |-> loc.rank == '0);

  // Take at most one credit per line
  a_grant_takes_credit :
  assert property (@(posedge clk) disable iff (!rst_n) valid && grant && active && $stable(
      active
  ) |=> credit <= $past(
      credit
  ));

  // Restart at row 0 after a line past a lowered LAST
  a_restart_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) valid && grant && past_last |=> loc.row == '0
      && loc.bg == '0 && loc.col == '0 && loc.bank == '0 && loc.rank == '0);

  // Observe a promoted line
  c_promoted :
  cover property (@(posedge clk) disable iff (!rst_n) valid && grant && starved);

endmodule

bind mdc_scrub mdc_scrub_sva u_scrub_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .active   (active),
    .valid    (scrub.valid),
    .grant    (scrub.grant),
    .kind     (scrub.line.kind),
    .loc      (scrub.line.loc),
    .starved  (scrub.line.starved),
    .credit   (credit_q),
    .two_ranks(two_ranks),
    .past_last(past_last)
);
