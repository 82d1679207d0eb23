// AXI line address of every queue entry of one sub-channel

module mdc_err_mgr_addr
  import mdc_pkg::*;
(
    input logic clk,
    input logic write_valid,
    input logic [QIDX_W-1:0] write_qidx,
    input logic [LINE_ADDR_W-1:0] write_line_addr,
    input logic [QIDX_W-1:0] read_qidx,
    output logic [LINE_ADDR_W-1:0] read_line_addr
);

  // Hold one address per entry in flops
  // The array is 2,176 bits, under the size that goes to a RAM macro, and it
  // is written at admission while it is read at a verdict in the same cycle.
  logic [QDEPTH-1:0][LINE_ADDR_W-1:0] line_addr_q;

  always_ff @(posedge clk) begin
    if (write_valid) begin
      line_addr_q[write_qidx] <= write_line_addr;
    end
  end

  assign read_line_addr = line_addr_q[read_qidx];

endmodule
