// Port FIFO proof top

module mdc_port_fifo_formal #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             choose,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop
);

  logic [WIDTH-1:0] pop_data;
  logic empty;
  logic full;

  mdc_port_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .full     (full)
  );

  mdc_port_fifo_props #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_props (
      .clk      (clk),
      .rst_n    (rst_n),
      .choose   (choose),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .full     (full)
  );

endmodule
