// Port FIFO checks in the simulator

module mdc_port_fifo_check #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic [WIDTH-1:0] pop_data,
    input logic             empty,
    input logic             full
);

  logic [7:0] lfsr_q;

  // Tag pushes picked by an LFSR
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr_q <= 8'h5a;
    end else if (push) begin
      lfsr_q <= {lfsr_q[6:0], lfsr_q[7] ^ lfsr_q[5] ^ lfsr_q[4] ^ lfsr_q[3]};
    end
  end

  mdc_port_fifo_props #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_props (
      .clk      (clk),
      .rst_n    (rst_n),
      .choose   (lfsr_q[0]),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .full     (full)
  );

endmodule

bind mdc_port_fifo mdc_port_fifo_check #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_check (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .pop_data (pop_data),
    .empty    (empty),
    .full     (full)
);
