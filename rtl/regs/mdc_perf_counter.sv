// Performance counter with a split carry

module mdc_perf_counter
  import mdc_pkg::*;
#(
    parameter int INC_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic count,
    input logic [INC_W-1:0] inc,
    input logic clear,
    input logic snapshot,
    output logic [PERF_W-1:0] snap
);

  localparam int HIGH_W = PERF_W - PERF_LOW_W;

  logic [PERF_LOW_W-1:0] low_q;
  logic [HIGH_W-1:0] high_q;
  logic carry_q;
  logic [PERF_LOW_W:0] low_sum;

  assign low_sum = {1'b0, low_q} + (count ? (PERF_LOW_W + 1)'(inc) : '0);

  // Add to the low half and carry into the high half a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      low_q   <= '0;
      high_q  <= '0;
      carry_q <= 1'b0;
    end else begin
      {carry_q, low_q} <= low_sum;
      high_q <= high_q + HIGH_W'(carry_q);
    end
  end

  // Copy the value with the carry still in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap <= '0;
    end else if (snapshot) begin
      snap <= {high_q + HIGH_W'(carry_q), low_q};
    end
  end

endmodule
