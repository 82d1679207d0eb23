// Assertion gate

module mdc_sva_gate (
    input logic clk,
    input logic rst_in_n,
    input logic rst_sync_n
);

  logic input_seen;
  logic armed;

  // Hold every assertion off until the block's registers have seen a reset
  // From a random initial state the synchronized reset and the checkers' own registers start at
  // random values, so checks before the first reset would judge state that nothing has cleared.
  initial begin
    input_seen = 1'b0;
    armed = 1'b0;
    $assertoff;
  end

  // Turn them on at the first edge with the synchronized reset low after the input was low
  always @(posedge clk) begin
    if (!armed) begin
      if (input_seen && rst_sync_n === 1'b0) begin
        armed <= 1'b1;
        $asserton;
      end
      if (rst_in_n === 1'b0) input_seen <= 1'b1;
    end
  end

endmodule

bind mdc_top mdc_sva_gate u_sva_gate (
    .clk       (clk),
    .rst_in_n  (rst_n),
    .rst_sync_n(rst_sync_n)
);
