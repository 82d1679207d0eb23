// Port FIFO with a registered head

module mdc_port_fifo_head #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic [WIDTH-1:0] push_data,
    input logic pop,
    output logic [WIDTH-1:0] pop_data,
    output logic empty,
    output logic full
);

  localparam int COUNT_W = $clog2(DEPTH) + 1;

  logic head_valid_q;
  logic [WIDTH-1:0] head_q;
  logic [COUNT_W-1:0] count_q;
  logic to_head;
  logic rest_push;
  logic rest_pop;
  logic [WIDTH-1:0] rest_data;
  logic rest_empty;
  logic rest_full;

  assign empty = !head_valid_q;
  assign full = (count_q == COUNT_W'(DEPTH));
  assign pop_data = head_q;

  // Steer a push past the rest when the head is free or leaving with nothing behind it
  assign to_head = push && (!head_valid_q || (pop && rest_empty));
  assign rest_push = push && !to_head;
  assign rest_pop = pop && !rest_empty;

  mdc_port_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_rest (
      .clk(clk),
      .rst_n(rst_n),
      .push(rest_push),
      .push_data(push_data),
      .pop(rest_pop),
      .pop_data(rest_data),
      .empty(rest_empty),
      .full(rest_full)
  );

  // Refill the head
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      count_q <= '0;
    end else begin
      if (pop) begin
        head_valid_q <= !rest_empty || push;
      end else if (push) begin
        head_valid_q <= 1'b1;
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (to_head) begin
      head_q <= push_data;
    end else if (rest_pop) begin
      head_q <= rest_data;
    end
  end

endmodule
