// Performance event checker

module mdc_perf_probe_sva
  import mdc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input subch_events_t events
);

  // Every column command is a hit or a miss
  a_hit_or_miss :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (events.row_hit || events.row_miss) == (events.rd || events.wr)
      && !(events.row_hit && events.row_miss))
  else $error("column command counted as hit %0d and miss %0d", events.row_hit, events.row_miss);

endmodule

bind mdc_perf_probe mdc_perf_probe_sva u_probe_sva (
    .clk(clk),
    .rst_n(rst_n),
    .events(events)
);
