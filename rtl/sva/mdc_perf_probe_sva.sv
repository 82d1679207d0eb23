// Performance event checker

module mdc_perf_probe_sva (
    input logic clk,
    input logic rst_n,
    input logic rd,
    input logic wr,
    input logic row_hit,
    input logic row_miss
);

  // Every column command is a hit or a miss
  a_hit_or_miss :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      (row_hit || row_miss) == (rd || wr) && !(row_hit && row_miss))
  else $error("column command counted as hit %0d and miss %0d", row_hit, row_miss);

endmodule

bind mdc_perf_probe mdc_perf_probe_sva u_probe_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rd(events.rd),
    .wr(events.wr),
    .row_hit(events.row_hit),
    .row_miss(events.row_miss)
);
