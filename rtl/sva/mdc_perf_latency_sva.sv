// Read latency counter checker

module mdc_perf_latency_sva
  import mdc_pkg::*;
#(
    parameter int OUTSTANDING_W = 7,
    parameter int FIFO_DEPTH = 64
) (
    input logic clk,
    input logic rst_n,
    input logic ar_fire,
    input logic first_fire,
    input logic [OUTSTANDING_W-1:0] outstanding
);

  // Every first beat belongs to an accepted burst
  a_no_underflow :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1)
      first_fire |-> outstanding != '0 || ar_fire)
  else $error("first R beat without an outstanding read burst");

  // The stamp queue holds every outstanding burst
  a_stamp_room :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1) int'(outstanding) <= FIFO_DEPTH)
  else $error("%0d read bursts outstanding, more than the stamp queue holds", outstanding);

endmodule

bind mdc_perf_latency mdc_perf_latency_sva #(
    .OUTSTANDING_W(OUTSTANDING_W),
    .FIFO_DEPTH(FIFO_DEPTH)
) u_latency_sva (
    .clk(clk),
    .rst_n(rst_n),
    .ar_fire(ar_fire),
    .first_fire(first_fire),
    .outstanding(outstanding_q)
);
