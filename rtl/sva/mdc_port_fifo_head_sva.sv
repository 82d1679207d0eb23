// Registered-head FIFO checks

module mdc_port_fifo_head_sva #(
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic empty,
    input logic full,
    input logic head_valid,
    input logic [$clog2(DEPTH):0] count,
    input logic rest_empty,
    input logic rest_full
);

  // Never overflow or underflow
  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full || pop);

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty);

  // Keep the head and the rest consistent with the count
  head_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid == (count != '0));

  rest_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) !rest_empty |-> head_valid);

  rest_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) !rest_full);

endmodule

bind mdc_port_fifo_head mdc_port_fifo_head_sva #(
    .DEPTH(DEPTH)
) u_mdc_port_fifo_head_sva (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .pop(pop),
    .empty(empty),
    .full(full),
    .head_valid(head_valid_q),
    .count(count_q),
    .rest_empty(rest_empty),
    .rest_full(rest_full)
);
