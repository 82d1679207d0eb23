// Reset synchronizer

module mdc_reset_sync (
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_out_n
);

  logic [1:0] stage_q;

  // Sample the raw reset twice
  always_ff @(posedge clk) begin
    stage_q <= {stage_q[0], rst_in_n};
  end

  // Assert after one edge, release after two
  assign rst_out_n = stage_q[0] & stage_q[1];

endmodule
